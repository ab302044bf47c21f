module nsy_cpe
  import nsy_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  mode_e           csr_cpe_mode,
    // pilot_spacing is not used, nsy_fsy places the pilots
    /* verilator lint_off UNUSEDSIGNAL */
    input  cpe_cfg_t        csr_cpe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpe_ctl_t        sup_cpe_ctl,
    input  fade_t           sup_cpe_fade,
    input  logic            cfe_cpe_valid,
    input  sym_beat_t       cfe_cpe_beat,
    input  logic            cfe_cpe_exchange,
    input  logic            cfe_cpe_reload,
    input  fsy_cpe_amb_t    fsy_cpe_amb,
    // the final stage takes pilots from fsy_cpe_ref, not from the frame timing
    /* verilator lint_off UNUSEDSIGNAL */
    input  fsy_cpe_timing_t fsy_cpe_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fsy_cpe_ref_t    fsy_cpe_ref,
    output logic            cpe_fsy_valid,
    output sym_beat_t       cpe_fsy_beat,
    output logic            cpe_fsy_exchange,
    output logic            cpe_fsy_reload,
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
  localparam int unsigned RELOAD_HOLD = 9;
  localparam int unsigned CAUSAL_AGE = 18;
  localparam int unsigned VV_AGE = 18;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned REPORT_AGE = 10;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned SUM_PILOT_W = PILOT_W + 2;

  logic beat_en;
  logic flush;
  logic mode_qpsk;
  logic mode_dp;
  logic [COUNT_W-1:0] count_q;
  logic exchange_in;
  logic [33:0] reload_q;
  logic reset_final;
  logic cross_in;
  logic cross_q[0:OUT_AGE-1];
  logic [HISTORY-1:0] cross_history_q;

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
  logic window_hold;
  logic hold_q[VV_AGE:ANGLE_AGE];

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
  cplx_t [SYM_PER_BEAT-1:0] turned_x;
  cplx_t [SYM_PER_BEAT-1:0] turned_y;
  sym_side_t side_q[31:33];
  logic slip_q[32:33];

  logic [15:0] vv_q[VV_AGE:33];
  logic signed [SUM_W-1:0] vv_re;
  logic signed [SUM_W-1:0] vv_im;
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
  logic [STREAMS-1:0][1:0] quadrant_history_q[HISTORY];
  logic anchored_q;
  logic anchored_next;
  logic [3:0] since_q;
  logic [3:0] since_next;
  logic clear_windows;
  logic decision_apply;
  logic [1:0] decision_rotation[STREAMS];
  logic turned;
  logic slip_next;
  fsy_cpe_ref_t ref_q;
  // the map boundary is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  fsy_cpe_ref_t ref_now;
  /* verilator lint_on UNUSEDSIGNAL */
  logic report_take;
  logic report_a_q;
  logic report_single_a_q;
  pilot_prod_t [STREAMS-1:0] report_prod_a_q;
  logic [STREAMS-1:0][1:0] report_turn_a_q;
  logic signed [PILOT_W-1:0] window_re_q[STREAMS][WINDOW-1];
  logic signed [PILOT_W-1:0] window_im_q[STREAMS][WINDOW-1];
  logic [2:0] window_count_q;
  logic decision_valid_q;
  logic decision_single_q;
  logic [1:0] sector_last_q[STREAMS];
  logic [1:0] sector_now[STREAMS];
  logic [STREAMS-1:0] confirmed;
  logic signed [SUM_PILOT_W-1:0] decision_re_q[STREAMS];
  logic signed [SUM_PILOT_W-1:0] decision_im_q[STREAMS];
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PHASE_W-1:0] phase_last_q[31:33][STREAMS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_step;
  logic [15:0] sts_vv_mag_q;
  logic sts_slip_q;
  logic sts_resolved_q;
  logic [15:0] sts_slip_count_q;
  logic eq_valid_q;
  logic [STREAMS-1:0][PHASE_W-1:0] eq_lane_q;
  logic eq_cross_q;
  logic [STREAMS-1:0][PHASE_W-1:0] eq_phase;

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

  // quadrant of a summed pilot product, ties stay in quadrant 0
  function automatic logic [1:0] sector(input logic signed [SUM_PILOT_W-1:0] value_re,
                                        input logic signed [SUM_PILOT_W-1:0] value_im,
                                        input logic qpsk);
    logic [SUM_PILOT_W:0] abs_re;
    logic [SUM_PILOT_W:0] abs_im;
    abs_re = value_re[SUM_PILOT_W-1] ? (SUM_PILOT_W + 1)'(-value_re) : (SUM_PILOT_W + 1)'(value_re);
    abs_im = value_im[SUM_PILOT_W-1] ? (SUM_PILOT_W + 1)'(-value_im) : (SUM_PILOT_W + 1)'(value_im);
    if (!qpsk) begin
      return value_re[SUM_PILOT_W-1] ? 2'd2 : 2'd0;
    end else if (!value_im[SUM_PILOT_W-1] && (abs_im > abs_re)) begin
      return 2'd1;
    end else if (value_re[SUM_PILOT_W-1] && (abs_re > abs_im)) begin
      return 2'd2;
    end else if (value_im[SUM_PILOT_W-1] && (abs_im > abs_re)) begin
      return 2'd3;
    end
    return 2'd0;
  endfunction

  function automatic logic signed [PILOT_W-1:0] negate_pilot(
      input logic signed [PILOT_W-1:0] value);
    return (value == {1'b1, {(PILOT_W - 1) {1'b0}}}) ? {1'b0, {(PILOT_W - 1) {1'b1}}} : -value;
  endfunction

  function automatic pilot_prod_t turn_product(input pilot_prod_t value, input logic [1:0] turn);
    pilot_prod_t result;
    result = value;
    case (turn)
      2'd0: result = value;
      2'd1: begin
        result.re = value.im;
        result.im = negate_pilot(value.re);
      end
      2'd2: begin
        result.re = negate_pilot(value.re);
        result.im = negate_pilot(value.im);
      end
      default: begin
        result.re = negate_pilot(value.im);
        result.im = value.re;
      end
    endcase
    return result;
  endfunction

  // configuration and flush registered at the unit input
  /* verilator lint_off UNUSEDSIGNAL */
  cpe_cfg_t csr_cpe_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sup_cpe_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_cpe_cfg_q   <= '0;
      sup_cpe_flush_q <= 1'b0;
    end else begin
      csr_cpe_cfg_q   <= csr_cpe_cfg;
      sup_cpe_flush_q <= sup_cpe_ctl.flush;
    end
  end

  assign flush = sup_cpe_flush_q;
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

  // crossing bit by age, lane 0 holds stream Y while it is set
  assign exchange_in = mode_dp && cfe_cpe_exchange;
  assign cross_in = cross_q[0] ^ exchange_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned age = 0; age < OUT_AGE; age++) cross_q[age] <= 1'b0;
    end else if (flush) begin
      for (int unsigned age = 0; age < OUT_AGE; age++) cross_q[age] <= 1'b0;
    end else if (beat_en) begin
      cross_q[0] <= cross_in;
      for (int unsigned age = 1; age < OUT_AGE; age++) cross_q[age] <= cross_q[age-1];
    end
  end

  // a reloaded Y row of nsy_eq takes the final stage back to unresolved as a fade does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_q <= '0;
    end else if (flush) begin
      reload_q <= '0;
    end else if (beat_en) begin
      reload_q <= {reload_q[32:0], mode_dp && cfe_cpe_reload};
    end
  end

  assign reset_final = side_q[33].fade || reload_q[33];

  // input, streams placed on their lanes
  always_ff @(posedge clk) begin
    if (beat_en) begin
      beat_a0.x <= cross_in ? cfe_cpe_beat.y : cfe_cpe_beat.x;
      beat_a0.y <= cross_in ? cfe_cpe_beat.x : cfe_cpe_beat.y;
      beat_a0.side <= cfe_cpe_beat.side;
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
      .win_len     (csr_cpe_cfg_q.win_len),
      .power_re    (power_re),
      .power_im    (power_im),
      .power_valid (age_valid(count_q, COUNT_W'(5))),
      .prefix_valid(age_valid(count_q, COUNT_W'(6))),
      .window_re   (window_re),
      .window_im   (window_im),
      .window_hold (window_hold),
      .causal_re   (causal_re),
      .causal_im   (causal_im)
  );

  // angles
  for (genvar lane = 0; lane < LANES; lane++) begin : g_cordic
    nsy_cordic #(
        .IN_W (SUM_W),
        .ANG_W(16),
        .ITER (14)
    ) u_cordic (
        .clk      (clk),
        .beat_en  (beat_en),
        .vec_re   (window_re[lane]),
        .vec_im   (window_im[lane]),
        .vec_angle(window_angle[lane])
    );
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_causal
    nsy_cordic #(
        .IN_W (SUM_W),
        .ANG_W(16),
        .ITER (14)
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

  // beats whose window straddles a change of win_len, held in the unwrap like a fade
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned age = VV_AGE; age <= ANGLE_AGE; age++) hold_q[age] <= 1'b0;
    end else if (flush) begin
      for (int unsigned age = VV_AGE; age <= ANGLE_AGE; age++) hold_q[age] <= 1'b0;
    end else if (beat_en) begin
      hold_q[VV_AGE] <= window_hold;
      for (int unsigned age = VV_AGE + 1; age <= ANGLE_AGE; age++) hold_q[age] <= hold_q[age-1];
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
      .unwrap_fade (fade_q[ANGLE_AGE] || hold_q[ANGLE_AGE]),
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
  assign vv_re = cross_q[VV_AGE-1] ? window_re[SYM_PER_BEAT] : window_re[0];
  assign vv_im = cross_q[VV_AGE-1] ? window_im[SYM_PER_BEAT] : window_im[0];
  assign vv_abs_re = vv_re[SUM_W-1] ? $unsigned(-vv_re) : $unsigned(vv_re);
  assign vv_abs_im = vv_im[SUM_W-1] ? $unsigned(-vv_im) : $unsigned(vv_im);
  assign vv_sum = ({1'b0, vv_abs_re} + {1'b0, vv_abs_im}) >> 7;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      side_q[31] <= beat_a30.side;
      phase_last_q[31][0] <= unwrap_phase[SYM_PER_BEAT-1];
      phase_last_q[31][1] <= unwrap_phase[LANES-1];
      phase_last_q[32] <= phase_last_q[31];
      phase_last_q[33] <= phase_last_q[32];
      side_q[32] <= side_q[31];
      side_q[33] <= side_q[32];
      slip_q[32] <= unwrap_slip[0] || (mode_dp && unwrap_slip[1]);
      slip_q[33] <= slip_q[32];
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

  // A hand-over is ignored on the 9 beats after a reload mark, because its quadrant was
  // measured on a preamble before the reload.
  logic [3:0] reload_age_q;
  logic reload_recent;
  logic handover_apply;

  assign reload_recent  = (reload_age_q < 4'(RELOAD_HOLD));
  assign handover_apply = handover && !handover_skip && !reload_recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_age_q <= 4'(RELOAD_HOLD);
    end else if (flush) begin
      reload_age_q <= 4'(RELOAD_HOLD);
    end else if (out_step) begin
      if (reload_q[33]) begin
        reload_age_q <= '0;
      end else if (reload_recent) begin
        reload_age_q <= reload_age_q + 4'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amb_valid_q <= 1'b0;
    end else begin
      amb_valid_q <= fsy_cpe_amb.valid;
    end
  end

  // pilot reports, read with the previous output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q <= '0;
    end else if (flush) begin
      ref_q <= '0;
    end else if (cpe_fsy_valid) begin
      ref_q <= fsy_cpe_ref;
    end
  end

  assign ref_now = cpe_fsy_valid ? fsy_cpe_ref : ref_q;

  // pilot decision of the window or single report registered two beats back
  // a window acts only when two evaluations in a row agree on a nonzero sector
  always_comb begin
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      sector_now[stream] = sector(decision_re_q[stream], decision_im_q[stream], mode_qpsk);
      confirmed[stream] = (sector_now[stream] != 2'd0) &&
          (sector_now[stream] == sector_last_q[stream]);
      decision_rotation[stream] = (decision_single_q || confirmed[stream]) ?
          sector_now[stream] : 2'd0;
    end
  end

  assign turned = |confirmed;
  assign decision_apply = decision_valid_q && (decision_single_q || turned);

  // ordered updates of the final stage for the beat being formed
  always_comb begin
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      quadrant_next[stream] = quadrant_q[stream];
    end
    resolved_next = resolved_q;
    anchored_next = anchored_q;
    clear_windows = 1'b0;
    if (reset_final) begin
      resolved_next = 1'b0;
      clear_windows = 1'b1;
    end else if (ref_now.realign && !handover_apply) begin
      resolved_next = 1'b0;
      clear_windows = 1'b1;
    end else if (handover_apply) begin
      // quadrants come per output stream of the beat they were measured on
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_next[stream] = quadrant_history_q[HISTORY-1][stream] +
            handover_quadrant[stream^int'(cross_history_q[HISTORY-1])];
      end
      resolved_next = 1'b1;
      clear_windows = 1'b1;
    end else if (decision_apply) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_next[stream] = quadrant_q[stream] + decision_rotation[stream];
      end
      resolved_next = 1'b1;
      clear_windows = 1'b1;
    end
    if (resolved_next) anchored_next = 1'b1;
    if (reset_final || ref_now.realign) begin
      since_next = 4'd0;
    end else begin
      since_next = (since_q == 4'(REPORT_AGE)) ? since_q : since_q + 4'd1;
    end
    slip_next = slip_q[33] ||
        (anchored_q && ((quadrant_next[0] != quadrant_q[0]) || (quadrant_next[1] != quadrant_q[1])));
  end

  // report taken with this beat, belongs to the beat formed REPORT_AGE beats back
  assign report_take = csr_cpe_cfg_q.pilots_on && ref_now.pilot && !side_q[33].fade &&
      (since_next == 4'(REPORT_AGE)) && ref_now.prod[0].present &&
      (!mode_dp || ref_now.prod[1].present);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_q[stream] <= '0;
      end
      resolved_q <= 1'b0;
      anchored_q <= 1'b0;
      since_q <= '0;
      pending_q <= 1'b0;
      pending_skip_q <= 1'b0;
      pending_quadrant_q <= '0;
      for (int unsigned age = 0; age < HISTORY; age++) quadrant_history_q[age] <= '0;
      cross_history_q <= '0;
    end else if (flush) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_q[stream] <= '0;
      end
      resolved_q <= 1'b0;
      anchored_q <= 1'b0;
      since_q <= '0;
      pending_q <= 1'b0;
      pending_skip_q <= 1'b0;
      pending_quadrant_q <= '0;
      for (int unsigned age = 0; age < HISTORY; age++) quadrant_history_q[age] <= '0;
      cross_history_q <= '0;
    end else if (out_step) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        quadrant_q[stream] <= quadrant_next[stream];
      end
      resolved_q <= resolved_next;
      anchored_q <= anchored_next;
      since_q <= since_next;
      pending_q <= handover && handover_skip && !reset_final;
      pending_skip_q <= 1'b0;
      pending_quadrant_q <= handover_quadrant;
      quadrant_history_q[0] <= {quadrant_next[1], quadrant_next[0]};
      for (int unsigned age = 1; age < HISTORY; age++) begin
        quadrant_history_q[age] <= quadrant_history_q[age-1];
      end
      cross_history_q <= {cross_history_q[HISTORY-2:0], cross_q[OUT_AGE-1]};
    end else if (amb_rise) begin
      pending_q <= 1'b1;
      pending_skip_q <= !cpe_fsy_valid;
      pending_quadrant_q <= fsy_cpe_amb.quadrant;
    end
  end

  // pilot stage a, the report with its rotation since the reported beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_a_q <= 1'b0;
      report_single_a_q <= 1'b0;
      report_prod_a_q <= '0;
      report_turn_a_q <= '0;
    end else if (flush) begin
      report_a_q <= 1'b0;
      report_single_a_q <= 1'b0;
      report_prod_a_q <= '0;
      report_turn_a_q <= '0;
    end else if (out_step) begin
      report_a_q <= report_take;
      report_single_a_q <= !resolved_next;
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        report_prod_a_q[stream] <= ref_now.prod[stream^int'(cross_history_q[REPORT_AGE-1])];
        report_turn_a_q[stream] <= quadrant_next[stream] - quadrant_history_q[REPORT_AGE-1][stream];
      end
    end
  end

  // pilot stage b, window of four products or a single one while unresolved
  logic signed [PILOT_W-1:0] turned_re[STREAMS];
  logic signed [PILOT_W-1:0] turned_im[STREAMS];

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_turn
    // the present bit of the compensated product is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    pilot_prod_t turned_prod;
    /* verilator lint_on UNUSEDSIGNAL */

    assign turned_prod = turn_product(report_prod_a_q[stream], report_turn_a_q[stream]);
    assign turned_re[stream] = turned_prod.re;
    assign turned_im[stream] = turned_prod.im;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      decision_valid_q <= 1'b0;
      decision_single_q <= 1'b0;
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        sector_last_q[stream] <= 2'd0;
        decision_re_q[stream] <= '0;
        decision_im_q[stream] <= '0;
        for (int unsigned entry = 0; entry < WINDOW - 1; entry++) begin
          window_re_q[stream][entry] <= '0;
          window_im_q[stream][entry] <= '0;
        end
      end
    end else if (flush) begin
      window_count_q <= '0;
      decision_valid_q <= 1'b0;
      decision_single_q <= 1'b0;
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        sector_last_q[stream] <= 2'd0;
        decision_re_q[stream] <= '0;
        decision_im_q[stream] <= '0;
        for (int unsigned entry = 0; entry < WINDOW - 1; entry++) begin
          window_re_q[stream][entry] <= '0;
          window_im_q[stream][entry] <= '0;
        end
      end
    end else if (out_step) begin
      decision_valid_q <= 1'b0;
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        if (clear_windows) begin
          sector_last_q[stream] <= 2'd0;
        end else if (decision_valid_q && !decision_single_q) begin
          sector_last_q[stream] <= sector_now[stream];
        end
      end
      if (clear_windows) begin
        window_count_q <= '0;
      end else if (report_a_q) begin
        for (int unsigned stream = 0; stream < STREAMS; stream++) begin
          decision_re_q[stream] <= report_single_a_q ? SUM_PILOT_W'(turned_re[stream]) :
              SUM_PILOT_W'(window_re_q[stream][0]) + SUM_PILOT_W'(window_re_q[stream][1]) +
              SUM_PILOT_W'(window_re_q[stream][2]) + SUM_PILOT_W'(turned_re[stream]);
          decision_im_q[stream] <= report_single_a_q ? SUM_PILOT_W'(turned_im[stream]) :
              SUM_PILOT_W'(window_im_q[stream][0]) + SUM_PILOT_W'(window_im_q[stream][1]) +
              SUM_PILOT_W'(window_im_q[stream][2]) + SUM_PILOT_W'(turned_im[stream]);
          window_re_q[stream][0] <= window_re_q[stream][1];
          window_re_q[stream][1] <= window_re_q[stream][2];
          window_re_q[stream][2] <= turned_re[stream];
          window_im_q[stream][0] <= window_im_q[stream][1];
          window_im_q[stream][1] <= window_im_q[stream][2];
          window_im_q[stream][2] <= turned_im[stream];
        end
        if (report_single_a_q) begin
          decision_valid_q  <= 1'b1;
          decision_single_q <= 1'b1;
        end else begin
          decision_valid_q  <= (window_count_q >= 3'(WINDOW - 1));
          decision_single_q <= 1'b0;
          if (window_count_q != 3'(WINDOW)) window_count_q <= window_count_q + 3'd1;
        end
      end
    end
  end

  // final stage, lanes back on the streams of the beat
  always_comb begin
    for (int unsigned lane = 0; lane < SYM_PER_BEAT; lane++) begin
      turned_x[lane] = rotate_quadrant(rot_x[lane], quadrant_next[0]);
      turned_y[lane] = rotate_quadrant(rot_y[lane], quadrant_next[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      cpe_fsy_beat.x <= cross_q[OUT_AGE-1] ? turned_y : turned_x;
      cpe_fsy_beat.y <= cross_q[OUT_AGE-1] ? turned_x : turned_y;
      cpe_fsy_beat.side <= side_q[33];
      cpe_fsy_beat.side.erase <= side_q[33].erase | {SYM_PER_BEAT{!resolved_next}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpe_fsy_valid <= 1'b0;
      cpe_fsy_exchange <= 1'b0;
      cpe_fsy_reload <= 1'b0;
      sts_vv_mag_q <= '0;
      sts_slip_q <= 1'b0;
      sts_resolved_q <= 1'b0;
    end else if (flush) begin
      cpe_fsy_valid <= 1'b0;
      cpe_fsy_exchange <= 1'b0;
      cpe_fsy_reload <= 1'b0;
      sts_vv_mag_q <= '0;
      sts_slip_q <= 1'b0;
      sts_resolved_q <= 1'b0;
    end else begin
      cpe_fsy_valid <= out_step;
      if (out_step) begin
        cpe_fsy_exchange <= mode_dp && (cross_q[OUT_AGE-1] != cross_history_q[0]);
        cpe_fsy_reload <= reload_q[33];
        sts_vv_mag_q <= vv_q[33];
        sts_slip_q <= slip_next;
        sts_resolved_q <= resolved_next;
      end
    end
  end

  // The slip count clears on the flush at the port, a clock ahead of the unit, because nsy_sup
  // takes it as zero after those clocks and would otherwise count it again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_slip_count_q <= '0;
    end else if (sup_cpe_ctl.flush) begin
      sts_slip_count_q <= '0;
    end else if (out_step) begin
      sts_slip_count_q <= sts_slip_count_q + 16'(slip_next);
    end
  end

  always_comb begin
    cpe_sup_sts.vv_mag = sts_vv_mag_q;
    cpe_sup_sts.slip = sts_slip_q;
    cpe_sup_sts.resolved = sts_resolved_q;
    cpe_sup_sts.slip_count = sts_slip_count_q;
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
        eq_lane_q[stream] <= mode_qpsk ? $unsigned(PHASE_W'((angle_wide + 17'sd2) >>> 2)) :
            $unsigned(PHASE_W'((angle_wide + 17'sd1) >>> 1));
      end
    end
  end

  // causal estimates in the stream order of nsy_eq for the estimated beat
  always_ff @(posedge clk) begin
    if (beat_en) begin
      eq_cross_q <= cross_q[CAUSAL_AGE-1];
    end
  end

  assign eq_phase[0] = eq_cross_q ? eq_lane_q[1] : eq_lane_q[0];
  assign eq_phase[1] = eq_cross_q ? eq_lane_q[0] : eq_lane_q[1];

  assign cpe_eq_phase.valid = eq_valid_q;
  assign cpe_eq_phase.phase = eq_phase;

endmodule
