module nsy_ram_sp_asap7 #(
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

  // fakeram7_2048x39 tiles
  localparam int unsigned TILE_DEPTH = 2048;
  localparam int unsigned TILE_WIDTH = 39;
  localparam int unsigned TILE_ADDR_W = 11;
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * TILE_WIDTH;

  logic [PAD_W-1:0] wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0] row_rdata;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] rd_row_q;
  logic [TILE_ADDR_W-1:0] tile_addr;

  assign wdata_pad = PAD_W'(wdata);
  assign tile_addr = TILE_ADDR_W'(addr);

  if (ROWS > 1) begin : g_row_sel
    assign row = ROW_W'(addr >> TILE_ADDR_W);
  end else begin : g_one_row
    assign row = '0;
  end

  // read row follows the macro's one-cycle latency
  always_ff @(posedge clk) begin
    if (en && !we) begin
      rd_row_q <= row;
    end
  end

  for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeram7_2048x39 u_tile (
          .clk    (clk),
          .ce_in  (en && (row == ROW_W'(tile_row))),
          .we_in  (we),
          .addr_in(tile_addr),
          .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
          .rd_out (row_rdata[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  assign rdata = WIDTH'(row_rdata[rd_row_q]);

endmodule
