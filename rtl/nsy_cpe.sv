module nsy_cpe
  import nsy_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  mode_e           csr_cpe_mode,
    // pilots_on and pilot_spacing are reserved for pilot-aided correction
    /* verilator lint_off UNUSEDSIGNAL */
    input  cpe_cfg_t        csr_cpe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpe_ctl_t        sup_cpe_ctl,
    input  fade_t           sup_cpe_fade,
    input  logic            cfe_cpe_valid,
    input  sym_beat_t       cfe_cpe_beat,
    input  fsy_cpe_amb_t    fsy_cpe_amb,
    // the frame timing is for pilot-aided correction, which is not built yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  fsy_cpe_timing_t fsy_cpe_timing,
    input  fsy_cpe_ref_t    fsy_cpe_ref,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            cpe_fsy_valid,
    output sym_beat_t       cpe_fsy_beat,
    output cpe_eq_phase_t   cpe_eq_phase,
    output cpe_sts_t        cpe_sup_sts
);

  localparam int unsigned LANES = STREAMS * SYM_PER_BEAT;
  localparam int unsigned SUM_W = 23;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned DELAY_DEPTH = 32;
  localparam int unsigned DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int unsigned BEAT_W = $bits(sym_beat_t);
  localparam int unsigned SYMBOL_AGE = 30;
  localparam int unsigned ANGLE_AGE = 27;
  localparam int unsigned OUT_AGE = 34;
  localparam int unsigned CAUSAL_AGE = 18;
  localparam int unsigned VV_AGE = 18;

  logic beat_en;
  logic flush;
  logic mode_qpsk;
  logic mode_dp;
  logic [COUNT_W-1:0] count_q;

  sym_beat_t beat_a0;
  logic signed [15:0] power_re[LANES];
  logic signed [15:0] power_im[LANES];
  logic signed [SUM_W-1:0] window_re[LANES];
  logic signed [SUM_W-1:0] window_im[LANES];
  logic signed [SUM_W-1:0] causal_re[STREAMS];
  logic signed [SUM_W-1:0] causal_im[STREAMS];
  logic [PHASE_W-1:0] window_angle[LANES];
  logic [PHASE_W-1:0] causal_angle[STREAMS];
  logic fade_q[1:ANGLE_AGE];

  logic [PHASE_W-1:0] unwrap_phase[LANES];
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PHASE_W-1:0] unwrap_last[STREAMS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAMS-1:0] unwrap_slip;

  logic [DELAY_ADDR_W-1:0] delay_addr_q;
  logic [BEAT_W-1:0] delay_row;
  sym_beat_t beat_a30;
  cplx_t [SYM_PER_BEAT-1:0] rot_x;
  cplx_t [SYM_PER_BEAT-1:0] rot_y;
  sym_side_t side_q[31:33];
  logic slip_q[32:33];

  logic [15:0] vv_q[VV_AGE:33];
  logic [SUM_W-1:0] vv_abs_re;
  logic [SUM_W-1:0] vv_abs_im;
  logic [SUM_W:0] vv_sum;

  logic [1:0] quadrant_q[STREAMS];
  logic resolved_q;
  logic pending_q;
  logic pending_skip_q;
  logic [STREAMS-1:0][1:0] pending_quadrant_q;
  logic amb_valid_q;
  logic amb_rise;
  logic handover;
  logic handover_skip;
  logic [STREAMS-1:0][1:0] handover_quadrant;
  logic [1:0] quadrant_next[STREAMS];
  logic resolved_next;
  logic out_step;
  logic eq_valid_q;
  logic [STREAMS-1:0][PHASE_W-1:0] eq_phase_q;

  function automatic logic age_valid(input logic [COUNT_W-1:0] count,
                                     input logic [COUNT_W-1:0] age);
    return count > age;
  endfunction

  function automatic cplx_t rotate_quadrant(input cplx_t value, input logic [1:0] quadrant);
    cplx_t result;
    case (quadrant)
      2'd0: result = value;
      2'd1: begin
        result.re = value.im;
        result.im = -value.re;
      end
      2'd2: begin
        result.re = -value.re;
        result.im = -value.im;
      end
      default: begin
        result.re = -value.im;
        result.im = value.re;
      end
    endcase
    return result;
  endfunction

  assign flush = sup_cpe_ctl.flush;
  assign beat_en = cfe_cpe_valid && !flush;
  assign mode_qpsk = (csr_cpe_mode == MODE_SP_QPSK) || (csr_cpe_mode == MODE_DP_QPSK);
  assign mode_dp = (csr_cpe_mode == MODE_DP_BPSK) || (csr_cpe_mode == MODE_DP_QPSK);

  // accepted beats since flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else if (beat_en && (count_q != '1)) begin
      count_q <= count_q + 1'b1;
    end
  end

  // input
  always_ff @(posedge clk) begin
    if (beat_en) begin
      beat_a0 <= cfe_cpe_beat;
      beat_a0.side.fade <= cfe_cpe_beat.side.fade || tag_in_fade(
          sup_cpe_fade, cfe_cpe_beat.side.tag
      );
    end
  end

  // m-th power
  for (genvar lane = 0; lane < LANES; lane++) begin : g_power
    nsy_mpower u_power (
        .clk(clk),
        .beat_en(beat_en),
        .mode_qpsk(mode_qpsk),
        .power_sym(lane < SYM_PER_BEAT ? beat_a0.x[lane%SYM_PER_BEAT] : beat_a0.y[lane%SYM_PER_BEAT]),
        .power_re(power_re[lane]),
        .power_im(power_im[lane])
    );
  end

  // window sums
  nsy_cpe_prefix u_prefix (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_en     (beat_en),
      .flush       (flush),
      .win_len     (csr_cpe_cfg.win_len),
      .power_re    (power_re),
      .power_im    (power_im),
      .power_valid (age_valid(count_q, COUNT_W'(5))),
      .prefix_valid(age_valid(count_q, COUNT_W'(6))),
      .window_re   (window_re),
      .window_im   (window_im),
      .causal_re   (causal_re),
      .causal_im   (causal_im)
  );

  // angles
  for (genvar lane = 0; lane < LANES; lane++) begin : g_cordic
    nsy_cpe_cordic #(
        .IN_W(SUM_W)
    ) u_cordic (
        .clk      (clk),
        .beat_en  (beat_en),
        .vec_re   (window_re[lane]),
        .vec_im   (window_im[lane]),
        .vec_angle(window_angle[lane])
    );
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_causal
    nsy_cpe_cordic #(
        .IN_W(SUM_W)
    ) u_cordic (
        .clk      (clk),
        .beat_en  (beat_en),
        .vec_re   (causal_re[stream]),
        .vec_im   (causal_im[stream]),
        .vec_angle(causal_angle[stream])
    );
  end

  // fade flags by age
  always_ff @(posedge clk) begin
    if (beat_en) begin
      fade_q[1] <= beat_a0.side.fade;
      for (int unsigned age = 2; age <= ANGLE_AGE; age++) fade_q[age] <= fade_q[age-1];
    end
  end

  // unwrap
  nsy_cpe_unwrap u_unwrap (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_en     (beat_en),
      .flush       (flush),
      .mode_qpsk   (mode_qpsk),
      .unwrap_angle(window_angle),
      .unwrap_valid(age_valid(count_q, COUNT_W'(ANGLE_AGE))),
      .unwrap_fade (fade_q[ANGLE_AGE]),
      .phase_valid (age_valid(count_q, COUNT_W'(29))),
      .unwrap_phase(unwrap_phase),
      .unwrap_last (unwrap_last),
      .unwrap_slip (unwrap_slip)
  );

  // symbol delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_addr_q <= '0;
    end else if (flush) begin
      delay_addr_q <= '0;
    end else if (beat_en) begin
      delay_addr_q <= delay_addr_q + 1'b1;
    end
  end

  nsy_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(BEAT_W)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (beat_en),
      .wr_addr(delay_addr_q - 1'b1),
      .wr_data(beat_a0),
      .rd_en  (beat_en),
      .rd_addr(delay_addr_q - DELAY_ADDR_W'(SYMBOL_AGE)),
      .rd_data(delay_row)
  );

  assign beat_a30 = sym_beat_t'(delay_row);

  // derotation
  for (genvar lane = 0; lane < SYM_PER_BEAT; lane++) begin : g_rot
    // rounded to the 10-bit table phase
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PHASE_W-1:0] round_x;
    logic [PHASE_W-1:0] round_y;
    /* verilator lint_on UNUSEDSIGNAL */

    assign round_x = unwrap_phase[lane] + 16'd32;
    assign round_y = unwrap_phase[SYM_PER_BEAT+lane] + 16'd32;

    nsy_rot u_rot_x (
        .clk      (clk),
        .beat_en  (beat_en),
        .rot_phase(round_x[PHASE_W-1:6]),
        .rot_sym  (beat_a30.x[lane]),
        .rot_out  (rot_x[lane])
    );

    nsy_rot u_rot_y (
        .clk      (clk),
        .beat_en  (beat_en),
        .rot_phase(round_y[PHASE_W-1:6]),
        .rot_sym  (beat_a30.y[lane]),
        .rot_out  (rot_y[lane])
    );
  end

  // sideband, slip and magnitude by age
  assign vv_abs_re = window_re[0][SUM_W-1] ? $unsigned(-window_re[0]) : $unsigned(window_re[0]);
  assign vv_abs_im = window_im[0][SUM_W-1] ? $unsigned(-window_im[0]) : $unsigned(window_im[0]);
  assign vv_sum = ({1'b0, vv_abs_re} + {1'b0, vv_abs_im}) >> 7;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      side_q[31]   <= beat_a30.side;
      side_q[32]   <= side_q[31];
      side_q[33]   <= side_q[32];
      slip_q[32]   <= unwrap_slip[0] || (mode_dp && unwrap_slip[1]);
      slip_q[33]   <= slip_q[32];
      vv_q[VV_AGE] <= (vv_sum > (SUM_W + 1)'(16'hffff)) ? 16'hffff : vv_sum[15:0];
      for (int unsigned age = VV_AGE + 1; age <= 33; age++) vv_q[age] <= vv_q[age-1];
    end
  end

  // ambiguity hand-over, the beat on the output when the pulse rises (or else the
  // next one formed) is skipped, so the correction starts with the second beat
  assign out_step = beat_en && age_valid(count_q, COUNT_W'(OUT_AGE - 1));
  assign amb_rise = fsy_cpe_amb.valid && !amb_valid_q;
  assign handover = amb_rise || pending_q;
  assign handover_skip = amb_rise ? !cpe_fsy_valid : pending_skip_q;
  assign handover_quadrant = amb_rise ? fsy_cpe_amb.quadrant : pending_quadrant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amb_valid_q <= 1'b0;
    end else begin
      amb_valid_q <= fsy_cpe_amb.valid;
    end
  end

  always_comb begin
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      quadrant_next[stream] = quadrant_q[stream];
    end
    resolved_next = resolved_q;
    if (side_q[33].fade) begin
      resolved_next = 1'b0;
    end else if (handover && !handover_skip) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_next[stream] = quadrant_q[stream] + handover_quadrant[stream];
      end
      resolved_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_q[stream] <= '0;
      end
      resolved_q <= 1'b0;
      pending_q <= 1'b0;
      pending_skip_q <= 1'b0;
      pending_quadrant_q <= '0;
    end else if (flush) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_q[stream] <= '0;
      end
      resolved_q <= 1'b0;
      pending_q <= 1'b0;
      pending_skip_q <= 1'b0;
      pending_quadrant_q <= '0;
    end else if (out_step) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_q[stream] <= quadrant_next[stream];
      end
      resolved_q <= resolved_next;
      pending_q <= handover && handover_skip && !side_q[33].fade;
      pending_skip_q <= 1'b0;
      pending_quadrant_q <= handover_quadrant;
    end else if (amb_rise) begin
      pending_q <= 1'b1;
      pending_skip_q <= !cpe_fsy_valid;
      pending_quadrant_q <= fsy_cpe_amb.quadrant;
    end
  end

  // final stage
  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int unsigned lane = 0; lane < SYM_PER_BEAT; lane++) begin
        cpe_fsy_beat.x[lane] <= rotate_quadrant(rot_x[lane], quadrant_next[0]);
        cpe_fsy_beat.y[lane] <= rotate_quadrant(rot_y[lane], quadrant_next[1]);
      end
      cpe_fsy_beat.side <= side_q[33];
      cpe_fsy_beat.side.erase <= side_q[33].erase | {SYM_PER_BEAT{!resolved_next}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpe_fsy_valid <= 1'b0;
      cpe_sup_sts   <= '0;
    end else if (flush) begin
      cpe_fsy_valid <= 1'b0;
      cpe_sup_sts   <= '0;
    end else begin
      cpe_fsy_valid <= out_step;
      if (out_step) begin
        cpe_sup_sts.vv_mag <= vv_q[33];
        cpe_sup_sts.slip <= slip_q[33];
        cpe_sup_sts.resolved <= resolved_next;
        cpe_sup_sts.slip_count <= cpe_sup_sts.slip_count + 16'(slip_q[33]);
      end
    end
  end

  // causal estimate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_q <= 1'b0;
    end else if (flush) begin
      eq_valid_q <= 1'b0;
    end else begin
      eq_valid_q <= beat_en && age_valid(count_q, COUNT_W'(CAUSAL_AGE - 1));
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_causal_phase
    logic signed [PHASE_W:0] angle_wide;

    assign angle_wide = mode_qpsk ? $signed(
        {~causal_angle[stream][PHASE_W-1], ~causal_angle[stream][PHASE_W-1], causal_angle[stream][PHASE_W-2:0]}
    ) : $signed(
        {causal_angle[stream][PHASE_W-1], causal_angle[stream]}
    );

    always_ff @(posedge clk) begin
      if (beat_en) begin
        eq_phase_q[stream] <= mode_qpsk ? $unsigned(PHASE_W'((angle_wide + 17'sd2) >>> 2)) :
            $unsigned(PHASE_W'((angle_wide + 17'sd1) >>> 1));
      end
    end
  end

  assign cpe_eq_phase.valid = eq_valid_q;
  assign cpe_eq_phase.phase = eq_phase_q;

endmodule
