module nsy_llr
  import nsy_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  mode_e                       csr_llr_mode,
    input  llr_cfg_t                    csr_llr_cfg,
    input  llr_ctl_t                    sup_llr_ctl,
    input  logic                        fsy_llr_valid,
    input  frm_beat_t                   fsy_llr_beat,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic      [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic      [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,
    output logic      [           15:0] llr_eq_snr,
    output llr_sts_t                    llr_sup_sts
);

  localparam int unsigned RAILS = 4 * SYM_PER_BEAT;
  localparam int unsigned SQ_W = 2 * SYM_W - 1;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned FIFO_PTR_W = 10;
  localparam int unsigned WORD_W = AXIS_DATA_W + FNUM_W + 9 + 3;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_ADDR_W = FIFO_PTR_W - 3;

  logic flush;
  logic beat_en;
  logic qpsk;
  logic dual;
  logic [1:0] bits_log2;

  // flush, unlock window, mode and configuration registered at the unit input, so that the flush
  // close still sees the fields of its first clock
  llr_ctl_t sup_llr_ctl_q;
  mode_e csr_llr_mode_q;
  llr_cfg_t csr_llr_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_llr_ctl_q  <= '0;
      csr_llr_mode_q <= MODE_SP_BPSK;
      csr_llr_cfg_q  <= '0;
    end else begin
      sup_llr_ctl_q  <= sup_llr_ctl;
      csr_llr_mode_q <= csr_llr_mode;
      csr_llr_cfg_q  <= csr_llr_cfg;
    end
  end

  assign flush = sup_llr_ctl_q.flush;
  assign beat_en = fsy_llr_valid && !flush;
  assign qpsk = (csr_llr_mode_q == MODE_SP_QPSK) || (csr_llr_mode_q == MODE_DP_QPSK);
  assign dual = (csr_llr_mode_q == MODE_DP_BPSK) || (csr_llr_mode_q == MODE_DP_QPSK);
  assign bits_log2 = 2'(qpsk) + 2'(dual);

  // l0 input register
  logic in_valid_l0_q;
  frm_beat_t in_beat_l0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_l0_q <= 1'b0;
    end else if (flush) begin
      in_valid_l0_q <= 1'b0;
    end else if (beat_en) begin
      in_valid_l0_q <= 1'b1;
    end
  end

  // a beat whose tag is inside the unlock window is taken as if all its erase bits were set
  always_ff @(posedge clk) begin
    if (beat_en) begin
      in_beat_l0_q <= fsy_llr_beat;
      in_beat_l0_q.sym.side.erase <= fsy_llr_beat.sym.side.erase | {SYM_PER_BEAT{tag_in_fade(
          sup_llr_ctl_q.unlock, fsy_llr_beat.sym.side.tag
      )}};
    end
  end

  // llr values and noise estimate
  logic calc_est_qualify_l1;
  logic [RAILS-1:0] calc_est_rail_on_l1;
  logic [RAILS-1:0][SYM_W-1:0] calc_est_abs_l1;
  logic [RAILS-1:0][SQ_W-1:0] calc_est_sq_l1;
  logic est_calc_valid;
  logic [GAIN_W-1:0] est_calc_gain;
  logic [SHIFT_W-1:0] est_calc_shift;
  logic [15:0] est_snr;
  logic calc_frame_valid_l2;
  frm_side_t calc_frame_side_l2;
  logic [SYM_PER_BEAT-1:0][3:0][LLR_W-1:0] calc_frame_llr_l2;
  logic [SYM_PER_BEAT-1:0] calc_frame_forced_l2;

  nsy_llr_calc u_calc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .beat_en             (beat_en),
      .qpsk                (qpsk),
      .dual                (dual),
      .in_valid_l0         (in_valid_l0_q),
      .in_beat_l0          (in_beat_l0_q),
      .est_calc_valid      (est_calc_valid),
      .est_calc_gain       (est_calc_gain),
      .est_calc_shift      (est_calc_shift),
      .calc_est_qualify_l1 (calc_est_qualify_l1),
      .calc_est_rail_on_l1 (calc_est_rail_on_l1),
      .calc_est_abs_l1     (calc_est_abs_l1),
      .calc_est_sq_l1      (calc_est_sq_l1),
      .calc_frame_valid_l2 (calc_frame_valid_l2),
      .calc_frame_side_l2  (calc_frame_side_l2),
      .calc_frame_llr_l2   (calc_frame_llr_l2),
      .calc_frame_forced_l2(calc_frame_forced_l2)
  );

  nsy_llr_est u_est (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .beat_en            (beat_en),
      .rails_log2         (bits_log2),
      .scale              (csr_llr_cfg_q.noise_shift),
      .calc_est_qualify_l1(calc_est_qualify_l1),
      .calc_est_rail_on_l1(calc_est_rail_on_l1),
      .calc_est_abs_l1    (calc_est_abs_l1),
      .calc_est_sq_l1     (calc_est_sq_l1),
      .est_calc_valid     (est_calc_valid),
      .est_calc_gain      (est_calc_gain),
      .est_calc_shift     (est_calc_shift),
      .est_snr            (est_snr)
  );

  // frame placement
  logic frame_place_valid_l3;
  logic frame_place_close_before_l3;
  logic frame_place_discard_before_l3;
  logic frame_place_start_l3;
  logic frame_place_close_after_l3;
  logic [6:0] frame_place_zeros_l3;
  logic [5:0] frame_place_count_l3;
  logic [FNUM_W-1:0] frame_place_fnum_l3;
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] frame_place_llr_l3;
  logic [LLR_PER_BEAT-1:0] frame_place_forced_l3;
  logic [5:0] frame_place_discard_l3;

  nsy_llr_frame u_frame (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .flush                        (flush),
      .beat_en                      (beat_en),
      .bits_log2                    (bits_log2),
      .pilots_on                    (csr_llr_cfg_q.pilots_on),
      .spacing                      (csr_llr_cfg_q.pilot_spacing),
      .frame_len                    (csr_llr_cfg_q.frame_len),
      .calc_frame_valid_l2          (calc_frame_valid_l2),
      .calc_frame_side_l2           (calc_frame_side_l2),
      .calc_frame_llr_l2            (calc_frame_llr_l2),
      .calc_frame_forced_l2         (calc_frame_forced_l2),
      .frame_place_valid_l3         (frame_place_valid_l3),
      .frame_place_close_before_l3  (frame_place_close_before_l3),
      .frame_place_discard_before_l3(frame_place_discard_before_l3),
      .frame_place_start_l3         (frame_place_start_l3),
      .frame_place_close_after_l3   (frame_place_close_after_l3),
      .frame_place_zeros_l3         (frame_place_zeros_l3),
      .frame_place_count_l3         (frame_place_count_l3),
      .frame_place_fnum_l3          (frame_place_fnum_l3),
      .frame_place_llr_l3           (frame_place_llr_l3),
      .frame_place_forced_l3        (frame_place_forced_l3),
      .frame_place_discard_l3       (frame_place_discard_l3)
  );

  // write buffer and fifo
  logic [FIFO_PTR_W-1:0] fifo_ring_rd_next;
  logic [BANKS-1:0] ring_fifo_wr_en;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] ring_fifo_wr_addr;
  logic [BANKS-1:0][WORD_W-1:0] ring_fifo_wr_data;
  logic [FIFO_PTR_W-1:0] ring_fifo_commit;
  logic [31:0] ring_drop_count;
  logic [31:0] ring_discard_count;
  logic [31:0] ring_cw_count;

  nsy_llr_ring u_ring (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .flush                        (flush),
      .beat_en                      (beat_en),
      .n_cw                         (csr_llr_cfg_q.n_cw),
      .frame_len                    (csr_llr_cfg_q.frame_len),
      .pilots_on                    (csr_llr_cfg_q.pilots_on),
      .pilot_spacing                (csr_llr_cfg_q.pilot_spacing),
      .bits_log2                    (bits_log2),
      .frame_place_valid_l3         (frame_place_valid_l3),
      .frame_place_close_before_l3  (frame_place_close_before_l3),
      .frame_place_discard_before_l3(frame_place_discard_before_l3),
      .frame_place_start_l3         (frame_place_start_l3),
      .frame_place_close_after_l3   (frame_place_close_after_l3),
      .frame_place_zeros_l3         (frame_place_zeros_l3),
      .frame_place_count_l3         (frame_place_count_l3),
      .frame_place_fnum_l3          (frame_place_fnum_l3),
      .frame_place_llr_l3           (frame_place_llr_l3),
      .frame_place_forced_l3        (frame_place_forced_l3),
      .frame_place_discard_l3       (frame_place_discard_l3),
      .fifo_ring_rd_next            (fifo_ring_rd_next),
      .ring_fifo_wr_en              (ring_fifo_wr_en),
      .ring_fifo_wr_addr            (ring_fifo_wr_addr),
      .ring_fifo_wr_data            (ring_fifo_wr_data),
      .ring_fifo_commit             (ring_fifo_commit),
      .ring_drop_count              (ring_drop_count),
      .ring_discard_count           (ring_discard_count),
      .ring_cw_count                (ring_cw_count)
  );

  nsy_llr_fifo u_fifo (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_fifo_wr_en  (ring_fifo_wr_en),
      .ring_fifo_wr_addr(ring_fifo_wr_addr),
      .ring_fifo_wr_data(ring_fifo_wr_data),
      .ring_fifo_commit (ring_fifo_commit),
      .fifo_ring_rd_next(fifo_ring_rd_next),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tlast     (m_axis_tlast)
  );

  // status
  assign llr_eq_snr = est_snr;
  assign llr_sup_sts.snr = est_snr;
  assign llr_sup_sts.drop_count = ring_drop_count;
  assign llr_sup_sts.discard_count = ring_discard_count;
  assign llr_sup_sts.cw_count = ring_cw_count;

  nsy_llr_count u_count (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .flush                     (flush),
      .beat_en                   (beat_en),
      .qpsk                      (qpsk),
      .frame_count_valid_l3      (frame_place_valid_l3),
      .frame_count_start_l3      (frame_place_start_l3),
      .frame_count_close_after_l3(frame_place_close_after_l3),
      .frame_count_zeros_l3      (frame_place_zeros_l3),
      .frame_count_placed_l3     (frame_place_count_l3),
      .frame_count_forced_l3     (frame_place_forced_l3),
      .count_sts_erased_frames   (llr_sup_sts.erased_frame_count),
      .count_sts_erased_symbols  (llr_sup_sts.erased_symbol_count)
  );

endmodule
