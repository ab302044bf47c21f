module nsy_llr_chk
  import nsy_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [AXIS_DATA_W-1:0] m_axis_tdata,
    input logic [AXIS_USER_W-1:0] m_axis_tuser,
    input logic                   m_axis_tlast,
    input logic [            9:0] rd_ptr_q,
    input logic [            9:0] ring_fifo_commit,
    input logic [            1:0] buf_count_q
);

  logic in_codeword_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_codeword_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_codeword_q <= !m_axis_tlast;
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  // no transfer offered in reset
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // payload stable while stalled
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ));

  a_user_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tuser
  ));

  a_last_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tlast
  ));

  // codewords open with a start beat and the start beat only
  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> (m_axis_tuser[0] == !in_codeword_q));

  // the reader never passes the committed words
  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (10'(ring_fifo_commit - rd_ptr_q) <= 10'd512));

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buf_count_q <= 2'd3);

  // verilator lint_on SYNCASYNCNET

endmodule

module nsy_llr_ring_chk
  import nsy_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] head_q,
    input logic [3:0] fill_ptr_q,
    input logic       alloc_q,
    input logic [9:0] wr_ptr_q,
    input logic [9:0] fifo_ring_rd_next,
    input logic [9:0] ring_fifo_commit,
    input logic       act,
    input logic       overflow,
    input logic [3:0] complete,
    input logic [9:0] space_used,
    input logic [2:0] moves
);

  // edges since the array last lacked room for the complete buffer beats, up to 8
  logic       limited;
  logic [3:0] since_limited_q;

  assign limited = (complete > 4'(moves)) && (11'(space_used) + 11'(moves) >= 11'd512);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_limited_q <= 4'd8;
    end else if (limited) begin
      since_limited_q <= '0;
    end else if (since_limited_q < 4'd8) begin
      since_limited_q <= since_limited_q + 4'd1;
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  // write buffer never holds more than its 8 beats
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (4'(fill_ptr_q - head_q) + 4'(alloc_q) <= 4'd8));

  // array occupancy within its depth and commits behind the writer
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (10'(wr_ptr_q - fifo_ring_rd_next) <= 10'd512));

  a_commit_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (10'(wr_ptr_q - ring_fifo_commit) <= 10'd512));

  // the writer moves complete beats only, into free words only
  a_move_complete :
  assert property (@(posedge clk) disable iff (!rst_n) (4'(moves) <= complete) && (moves <= 3'd4));

  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n) (11'(space_used) + 11'(moves) <= 11'd512));

  // the buffer overflows only behind a full array
  a_overflow_behind_full :
  assert property (@(posedge clk) disable iff (!rst_n) act && overflow |-> since_limited_q < 4'd8);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_llr_fifo nsy_llr_chk u_nsy_llr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tlast    (m_axis_tlast),
    .rd_ptr_q        (rd_ptr_q),
    .ring_fifo_commit(ring_fifo_commit),
    .buf_count_q     (buf_count_q)
);

bind nsy_llr_ring nsy_llr_ring_chk u_nsy_llr_ring_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .head_q           (head_q),
    .fill_ptr_q       (fill_ptr_q),
    .alloc_q          (alloc_q),
    .wr_ptr_q         (wr_ptr_q),
    .fifo_ring_rd_next(fifo_ring_rd_next),
    .ring_fifo_commit (ring_fifo_commit),
    .act              (act),
    .overflow         (overflow),
    .complete         (complete),
    .space_used       (space_used),
    .moves            (moves)
);
