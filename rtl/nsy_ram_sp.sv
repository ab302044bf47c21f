module nsy_ram_sp #(
    parameter  int unsigned DEPTH  = 8192,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef NSY_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4097;
  localparam bit USE_MACRO = (DEPTH * WIDTH) >= MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // arrays of 4,096 bits or less stay in flops
  if (USE_MACRO) begin : g_macro
`ifdef NSY_ASAP7_MACROS
    nsy_ram_sp_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // flop array, write cycles leave rdata unchanged
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem_q[addr];
      end
    end
  end

endmodule
