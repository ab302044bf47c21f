`timescale 1ns / 10ps

// the nsy_csr netlist from X: every output known after reset, then one read of the ID register
module csr_netlist_reset_tb;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer errors = 0;

  `include "nsy_csr_ports.vh"

  nsy_csr dut (`NSY_CSR_PORTS);

  always #1.111 clk = ~clk;

  initial begin
    inputs_zero;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.5 outputs_known;

    // id read, setup and access clocks
    @(negedge clk);
    psel = 1'b1;
    paddr = `NSY_ID_OFFSET;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== `NSY_BLOCK_ID) begin
      $display("FAIL: ID read pready %b pslverr %b prdata %h", pready, pslverr, prdata);
      errors = errors + 1;
    end
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (2) @(posedge clk);
    #0.5 outputs_known;

    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
