module nsy_csr_chk
  import nsy_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the checker watches only some fields of each struct
    input logic                        clk,
    input logic                        rst_n,
    input logic     [  APB_ADDR_W-1:0] paddr,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic     [  APB_DATA_W-1:0] pwdata,
    input logic     [APB_DATA_W/8-1:0] pstrb,
    input logic     [  APB_DATA_W-1:0] prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq,
    input nsy_cfg_t                    csr_all_cfg,
    input eq_tap_req_t                 csr_eq_tap
    // verilator lint_on UNUSEDSIGNAL
);

  logic pending;
  logic taps_read;

  assign pending = psel && !(penable && pready);

  // no transfer accepted in reset, checked from the second reset clock because
  // the first may follow a reset that began without an edge
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready);

  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq);

  // master holds the transfer until it completes
  a_stable_request :
  assert property (@(posedge clk) disable iff (!rst_n) pending |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  // slave answers only in access clocks, with no wait state after a setup clock except
  // one for a read of the equalizer tap window
  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  assign taps_read = !pwrite && paddr[APB_ADDR_W-1:8] == 8'h10;

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && !taps_read |=> pready);

  a_taps_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && taps_read |=> !pready ##1 pready);

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_rdata_idle :
  assert property (@(posedge clk) !(psel && penable && pready && !pwrite) |-> prdata == '0);

  a_retune_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_all_cfg.retune |=> !csr_all_cfg.retune);

  // tap window requests, one clock each and one rail per write
  a_tap_snap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_eq_tap.snap |=> !csr_eq_tap.snap);

  a_tap_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_eq_tap.load |=> !csr_eq_tap.load);

  a_tap_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) |csr_eq_tap.write |=> csr_eq_tap.write == '0);

  a_tap_write_rail :
  assert property (@(posedge clk) disable iff (!rst_n) csr_eq_tap.write != 2'b11);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq, prdata}));

endmodule

bind nsy_csr nsy_csr_chk u_nsy_csr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .paddr      (paddr),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr),
    .irq        (irq),
    .csr_all_cfg(csr_all_cfg),
    .csr_eq_tap (csr_eq_tap)
);

module nsy_csr_capture_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       write,
    input logic       csr_capture_read,
    input logic       capture_csr_busy,
    input logic       capture_csr_done,
    input logic [1:0] capture_csr_state,
    input logic [2:0] csr_capture_tap,
    input logic       csr_capture_arm,
    input logic       sup_capture_flush,
    input logic       cpe_capture_valid,
    input logic       symbol_upper_q,
    input logic       tap_valid
);

  // one RAM port, never read and written in one clock
  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && csr_capture_read));

  a_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_capture_read |-> !capture_csr_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) capture_csr_done |=> !capture_csr_done);

  a_done_state :
  assert property (@(posedge clk) disable iff (!rst_n) capture_csr_done |-> capture_csr_state == 2'd3);

  // symbol rows close on the second beat of a pair
  a_symbol_row_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_capture_tap == 3'd4 && tap_valid
      |-> cpe_capture_valid && symbol_upper_q && !csr_capture_arm && !sup_capture_flush);

  a_symbol_pair_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_capture_tap == 3'd4 && csr_capture_arm |=> symbol_upper_q == $past(cpe_capture_valid));

  a_reserved_tap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_capture_tap > 3'd4 |-> !tap_valid);

endmodule

// the netlist of nsy_csr is flat, so the capture checker binds to the RTL only
`ifndef NSY_CSR_NETLIST
bind nsy_csr_capture nsy_csr_capture_chk u_nsy_csr_capture_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .write            (write),
    .csr_capture_read (csr_capture_read),
    .capture_csr_busy (capture_csr_busy),
    .capture_csr_done (capture_csr_done),
    .capture_csr_state(capture_csr_state),
    .csr_capture_tap  (csr_capture_tap),
    .csr_capture_arm  (csr_capture_arm),
    .sup_capture_flush(sup_capture_flush),
    .cpe_capture_valid(cpe_capture_valid),
    .symbol_upper_q   (symbol_upper_q),
    .tap_valid        (tap_valid)
);
`endif
