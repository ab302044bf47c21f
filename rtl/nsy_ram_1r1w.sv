module nsy_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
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
    nsy_ram_1r1w_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // flop array, a read of the address being written returns old data
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

endmodule
