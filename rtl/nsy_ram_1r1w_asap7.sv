module nsy_ram_1r1w_asap7 #(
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

  // fakeregfile_128x64 tiles
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_W = 7;
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * TILE_WIDTH;

  logic [PAD_W-1:0] wr_data_pad;
  logic [ROWS-1:0][PAD_W-1:0] row_rd_data;
  logic [ROW_W-1:0] rd_row_q;
  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] rd_row;
  logic [TILE_ADDR_W-1:0] wr_tile_addr;
  logic [TILE_ADDR_W-1:0] rd_tile_addr;

  assign wr_data_pad  = PAD_W'(wr_data);
  assign wr_tile_addr = TILE_ADDR_W'(wr_addr);
  assign rd_tile_addr = TILE_ADDR_W'(rd_addr);

  if (ROWS > 1) begin : g_row_sel
    assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
    assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  // read row follows the macro's one-cycle latency
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_tile (
          .rclk     (clk),
          .ren_in   (rd_en && (rd_row == ROW_W'(row))),
          .raddr_in (rd_tile_addr),
          .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
          .wclk     (clk),
          .wen_in   (wr_en && (wr_row == ROW_W'(row))),
          .waddr_in (wr_tile_addr),
          .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}})
      );
    end
  end

  assign rd_data = WIDTH'(row_rd_data[rd_row_q]);

endmodule
