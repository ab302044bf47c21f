module nsy_llr_fifo
  import nsy_pkg::*;
#(
    localparam int unsigned FIFO_PTR_W = 10,
    localparam int unsigned PAD_W = 9,
    localparam int unsigned WORD_W = AXIS_DATA_W + FNUM_W + PAD_W + 3,
    localparam int unsigned BANKS = 4,
    localparam int unsigned BANK_ADDR_W = FIFO_PTR_W - 3
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [      BANKS-1:0]                  ring_fifo_wr_en,
    input  logic [      BANKS-1:0][BANK_ADDR_W-1:0] ring_fifo_wr_addr,
    input  logic [      BANKS-1:0][     WORD_W-1:0] ring_fifo_wr_data,
    input  logic [ FIFO_PTR_W-1:0]                  ring_fifo_commit,
    output logic [ FIFO_PTR_W-1:0]                  fifo_ring_rd_next,
    output logic                                    m_axis_tvalid,
    input  logic                                    m_axis_tready,
    output logic [AXIS_DATA_W-1:0]                  m_axis_tdata,
    output logic [AXIS_USER_W-1:0]                  m_axis_tuser,
    output logic                                    m_axis_tlast
);

  localparam int unsigned DEPTH = LLR_FIFO_DEPTH / LLR_PER_BEAT;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned BUF = 3;

  typedef struct packed {
    logic [PAD_W-1:0] pad;
    logic [FNUM_W-1:0] fnum;
    logic erasure;
    logic last;
    logic cw_start;
    logic [AXIS_DATA_W-1:0] data;
  } word_t;

  logic [FIFO_PTR_W-1:0] rd_ptr_q;
  logic inflight_q;
  logic [1:0] buf_count_q;
  word_t [BUF-1:0] buf_q;
  logic issue;
  logic pop;
  logic load;
  logic [PAD_W-1:0] pad_left_q;
  word_t rd_word;

  // read issue, committed words only
  assign issue = (rd_ptr_q != ring_fifo_commit) && (2'(inflight_q) + buf_count_q < 2'(BUF));
  assign fifo_ring_rd_next = rd_ptr_q + FIFO_PTR_W'(issue);

  // word a in bank a mod 4, read one word per clock
  logic [BANKS-1:0][WORD_W-1:0] bank_rd_data;
  logic [1:0] rd_bank_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    nsy_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ring_fifo_wr_en[b]),
        .wr_addr(ring_fifo_wr_addr[b]),
        .wr_data(ring_fifo_wr_data[b]),
        .rd_en  (issue && (rd_ptr_q[1:0] == 2'(b))),
        .rd_addr(rd_ptr_q[FIFO_PTR_W-2:2]),
        .rd_data(bank_rd_data[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (issue) begin
      rd_bank_q <= rd_ptr_q[1:0];
    end
  end

  assign rd_word = bank_rd_data[rd_bank_q];

  // output stage with closing zero beats
  assign load = !m_axis_tvalid || m_axis_tready;
  assign pop = load && (pad_left_q == '0) && (buf_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      inflight_q <= 1'b0;
      buf_count_q <= '0;
      pad_left_q <= '0;
      m_axis_tvalid <= 1'b0;
      m_axis_tdata <= '0;
      m_axis_tuser <= '0;
      m_axis_tlast <= 1'b0;
    end else begin
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      inflight_q  <= issue;
      buf_count_q <= buf_count_q + 2'(inflight_q) - 2'(pop);
      if (load) begin
        if (pad_left_q != '0) begin
          m_axis_tvalid <= 1'b1;
          m_axis_tdata <= '0;
          m_axis_tuser[1:0] <= 2'b10;
          m_axis_tlast <= (pad_left_q == PAD_W'(1));
          pad_left_q <= pad_left_q - 1'b1;
        end else if (buf_count_q != '0) begin
          m_axis_tvalid <= 1'b1;
          m_axis_tdata <= buf_q[0].data;
          m_axis_tuser <= {buf_q[0].fnum, buf_q[0].erasure, buf_q[0].cw_start};
          m_axis_tlast <= buf_q[0].last && (buf_q[0].pad == '0);
          pad_left_q <= buf_q[0].last ? buf_q[0].pad : '0;
        end else begin
          m_axis_tvalid <= 1'b0;
        end
      end
    end
  end

  // read buffer
  always_ff @(posedge clk) begin
    logic [1:0] count;
    count = buf_count_q;
    if (pop) begin
      for (int k = 0; k < BUF - 1; k++) begin
        buf_q[k] <= buf_q[k+1];
      end
      count = count - 2'd1;
    end
    if (inflight_q) begin
      buf_q[count] <= rd_word;
    end
  end

endmodule
