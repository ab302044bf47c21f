module nsy_ain
  import nsy_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  ain_cfg_t                   csr_ain_cfg,
    input  ain_ctl_t                   sup_ain_ctl,
    input  fade_t                      sup_ain_fade,
    input  logic                       adc_ain_valid,
    input  logic      [ADC_DATA_W-1:0] adc_ain_data,
    output logic                       ain_ddc_valid,
    output smp_beat_t                  ain_ddc_beat,
    output ain_sts_t                   ain_sup_sts
);

  localparam int unsigned LANE_SMP_W = SMP_PER_BEAT * ADC_W;
  localparam int unsigned SKEW_MAX = 32;
  localparam int unsigned HIST_SMP = 2 * SMP_PER_BEAT;
  localparam int unsigned SUM_W = ADC_W + 4;
  localparam int unsigned MEAN_W = 24;
  localparam int unsigned CORR_W = 12;
  localparam int unsigned IQ_PROD_W = 28;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_PROD_W = CORR_W + GAIN_W + 1;
  localparam int unsigned LANE_X_I = 0;
  localparam int unsigned LANE_X_Q = 1;
  localparam int unsigned LANE_Y_I = 2;
  localparam int unsigned LANE_Y_Q = 3;

  typedef logic signed [ADC_W-1:0] raw_t;
  typedef logic signed [CORR_W-1:0] corr_t;

  logic beat_accept;
  logic [TAG_W-1:0] tag_count_q;

  // pipeline valid and tag per stage
  logic [7:1] stage_valid_q;
  logic [TAG_W-1:0] stage_tag_q[7:1];

  raw_t raw_hist_q[ADC_LANES][HIST_SMP];
  raw_t deskew_smp_s1_q[ADC_LANES][SMP_PER_BEAT];
  raw_t deskew_smp_s2_q[ADC_LANES][SMP_PER_BEAT];
  logic signed [MEAN_W:0] mean_target_s2_q[ADC_LANES];

  logic signed [MEAN_W-1:0] dc_mean_q[ADC_LANES];
  logic dc_hold;
  logic signed [MEAN_W:0] mean_half_step;
  corr_t dc_smp_s3_q[ADC_LANES][SMP_PER_BEAT];

  corr_t iq_i_s4_q[STREAMS][SMP_PER_BEAT];
  logic signed [IQ_PROD_W-1:0] iq_gain_prod_s4_q[STREAMS][SMP_PER_BEAT];
  logic signed [IQ_PROD_W-1:0] iq_phase_prod_s4_q[STREAMS][SMP_PER_BEAT];
  corr_t iq_smp_s5_q[ADC_LANES][SMP_PER_BEAT];

  logic [GAIN_W-1:0] agc_gain;
  logic signed [GAIN_PROD_W-1:0] gain_prod_s6_q[ADC_LANES][SMP_PER_BEAT];

  logic signed [SMP_W-1:0] out_smp_s7_q[ADC_LANES][SMP_PER_BEAT];
  logic out_fade_s7_q;
  logic out_pulse_q;

  function automatic logic signed [CORR_W-1:0] sat_corr(input logic signed [IQ_PROD_W-14:0] value);
    if (value > $signed((IQ_PROD_W - 13)'(2 ** (CORR_W - 1) - 1))) begin
      return corr_t'(2 ** (CORR_W - 1) - 1);
    end else if (value < -$signed((IQ_PROD_W - 13)'(2 ** (CORR_W - 1) - 1))) begin
      return -corr_t'(2 ** (CORR_W - 1) - 1);
    end
    return value[CORR_W-1:0];
  endfunction

  function automatic logic signed [SMP_W-1:0] sat_out(input logic signed [GAIN_PROD_W-15:0] value);
    if (value > $signed((GAIN_PROD_W - 14)'(2 ** (SMP_W - 1) - 1))) begin
      return SMP_W'(2 ** (SMP_W - 1) - 1);
    end else if (value < -$signed((GAIN_PROD_W - 14)'(2 ** (SMP_W - 1) - 1))) begin
      return -SMP_W'(2 ** (SMP_W - 1) - 1);
    end
    return value[SMP_W-1:0];
  endfunction

  // configuration and flush registered at the unit input
  ain_cfg_t csr_ain_cfg_q;
  logic sup_ain_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ain_cfg_q   <= '0;
      sup_ain_flush_q <= 1'b1;
    end else begin
      csr_ain_cfg_q   <= csr_ain_cfg;
      sup_ain_flush_q <= sup_ain_ctl.flush;
    end
  end

  assign beat_accept = adc_ain_valid && !sup_ain_flush_q;

  // converter-beat tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count_q <= '0;
    end else if (sup_ain_flush_q) begin
      tag_count_q <= '0;
    end else if (beat_accept) begin
      tag_count_q <= tag_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (sup_ain_flush_q) begin
      stage_valid_q <= '0;
    end else if (beat_accept) begin
      stage_valid_q <= {stage_valid_q[6:1], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      stage_tag_q[1] <= tag_count_q;
      for (int stage = 2; stage <= 7; stage++) begin
        stage_tag_q[stage] <= stage_tag_q[stage-1];
      end
    end
  end

  // stage 1, deskew
  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_deskew
    raw_t lane_window[HIST_SMP + SMP_PER_BEAT];
    logic [5:0] lane_skew;

    assign lane_skew = (csr_ain_cfg_q.deskew[lane] > 6'(SKEW_MAX)) ? 6'(SKEW_MAX) : csr_ain_cfg_q.deskew[lane];

    always_comb begin
      for (int idx = 0; idx < HIST_SMP; idx++) begin
        lane_window[idx] = raw_hist_q[lane][idx];
      end
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        lane_window[HIST_SMP+smp] = adc_ain_data[lane*LANE_SMP_W+smp*ADC_W+:ADC_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int idx = 0; idx < HIST_SMP; idx++) begin
          raw_hist_q[lane][idx] <= '0;
        end
      end else if (sup_ain_flush_q) begin
        for (int idx = 0; idx < HIST_SMP; idx++) begin
          raw_hist_q[lane][idx] <= '0;
        end
      end else if (beat_accept) begin
        for (int idx = 0; idx < HIST_SMP; idx++) begin
          raw_hist_q[lane][idx] <= lane_window[idx+SMP_PER_BEAT];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_accept) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          deskew_smp_s1_q[lane][smp] <= lane_window[HIST_SMP+smp-int'(lane_skew)];
        end
      end
    end
  end

  // stage 2, lane beat sums scaled to the mean, with the rounding constant of the mean step
  assign mean_half_step = (csr_ain_cfg_q.dc_shift == 4'd0) ? '0 : (MEAN_W + 1)'(1) <<< (csr_ain_cfg_q.dc_shift - 4'd1);

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        logic signed [SUM_W-1:0] beat_sum;
        beat_sum = '0;
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          beat_sum = beat_sum + SUM_W'(deskew_smp_s1_q[lane][smp]);
        end
        mean_target_s2_q[lane] <= ((MEAN_W + 1)'(beat_sum) <<< 12) + mean_half_step;
        deskew_smp_s2_q[lane]  <= deskew_smp_s1_q[lane];
      end
    end
  end

  // stage 3, dc removal
  assign dc_hold = sup_ain_ctl.hold || tag_in_fade(sup_ain_fade, stage_tag_q[2]);

  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_dc
    logic signed [MEAN_W:0] mean_step;
    corr_t mean_round;

    assign mean_step = (mean_target_s2_q[lane] - (MEAN_W + 1)'(dc_mean_q[lane])) >>> csr_ain_cfg_q.dc_shift;
    assign mean_round = CORR_W'((dc_mean_q[lane] + MEAN_W'(1 << 13)) >>> 14);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dc_mean_q[lane] <= '0;
      end else if (sup_ain_flush_q) begin
        dc_mean_q[lane] <= '0;
      end else if (beat_accept && stage_valid_q[2] && !dc_hold) begin
        dc_mean_q[lane] <= MEAN_W'(dc_mean_q[lane] + mean_step);
      end
    end

    always_ff @(posedge clk) begin
      if (beat_accept) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          dc_smp_s3_q[lane][smp] <= (CORR_W'(deskew_smp_s2_q[lane][smp]) <<< 2) - mean_round;
        end
      end
    end
  end

  // stages 4 and 5, iq correction
  for (genvar pol = 0; pol < STREAMS; pol++) begin : g_iq
    logic signed [15:0] iq_gain;
    logic signed [15:0] iq_phase;

    assign iq_gain  = csr_ain_cfg_q.iq_gain[pol];
    assign iq_phase = csr_ain_cfg_q.iq_phase[pol];

    always_ff @(posedge clk) begin
      if (beat_accept) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          iq_i_s4_q[pol][smp] <= dc_smp_s3_q[2*pol][smp];
          iq_gain_prod_s4_q[pol][smp] <= IQ_PROD_W'(dc_smp_s3_q[2*pol+1][smp]) * IQ_PROD_W'(iq_gain);
          iq_phase_prod_s4_q[pol][smp] <= IQ_PROD_W'(dc_smp_s3_q[2*pol][smp]) * IQ_PROD_W'(iq_phase);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_accept) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          logic signed [IQ_PROD_W:0] iq_sum;
          iq_sum = (IQ_PROD_W + 1)'(iq_gain_prod_s4_q[pol][smp])
                 + (IQ_PROD_W + 1)'(iq_phase_prod_s4_q[pol][smp]) + (IQ_PROD_W + 1)'(1 << 13);
          iq_smp_s5_q[2*pol][smp]   <= iq_i_s4_q[pol][smp];
          iq_smp_s5_q[2*pol+1][smp] <= sat_corr((IQ_PROD_W - 13)'(iq_sum >>> 14));
        end
      end
    end
  end

  // stages 6 and 7, common gain
  always_ff @(posedge clk) begin
    if (beat_accept) begin
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          gain_prod_s6_q[lane][smp] <= GAIN_PROD_W'(iq_smp_s5_q[lane][smp]) *
              $signed({1'b0, agc_gain});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          logic signed [GAIN_PROD_W-1:0] gain_round;
          gain_round = gain_prod_s6_q[lane][smp] + GAIN_PROD_W'(1 << 13);
          out_smp_s7_q[lane][smp] <= sat_out((GAIN_PROD_W - 14)'(gain_round >>> 14));
        end
      end
      out_fade_s7_q <= tag_in_fade(sup_ain_fade, stage_tag_q[6]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pulse_q <= 1'b0;
    end else if (sup_ain_flush_q) begin
      out_pulse_q <= 1'b0;
    end else begin
      out_pulse_q <= beat_accept && stage_valid_q[6];
    end
  end

  // output beat
  assign ain_ddc_valid = out_pulse_q;

  always_comb begin
    ain_ddc_beat = '0;
    ain_ddc_beat.side.fade = out_fade_s7_q;
    ain_ddc_beat.side.marker = 1'b0;
    ain_ddc_beat.side.tag = stage_tag_q[7];
    ain_ddc_beat.side.didx = '0;
    for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
      ain_ddc_beat.x[smp].re = out_smp_s7_q[LANE_X_I][smp];
      ain_ddc_beat.x[smp].im = out_smp_s7_q[LANE_X_Q][smp];
      ain_ddc_beat.y[smp].re = out_smp_s7_q[LANE_Y_I][smp];
      ain_ddc_beat.y[smp].im = out_smp_s7_q[LANE_Y_Q][smp];
    end
  end

  // gain loop
  nsy_ain_agc u_agc (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_agc_en      (csr_ain_cfg_q.agc_en),
      .csr_agc_target  (csr_ain_cfg_q.agc_target),
      .csr_agc_attack  (csr_ain_cfg_q.agc_attack),
      .csr_agc_decay   (csr_ain_cfg_q.agc_decay),
      .sup_agc_flush   (sup_ain_flush_q),
      .sup_agc_hold    (sup_ain_ctl.hold),
      .sup_agc_fade    (sup_ain_fade),
      .ain_agc_accept  (beat_accept),
      .ain_agc_wr_valid(stage_valid_q[5]),
      .ain_agc_wr_tag  (stage_tag_q[5]),
      .ain_agc_valid   (stage_valid_q[7]),
      .ain_agc_tag     (stage_tag_q[7]),
      .ain_agc_smp     (out_smp_s7_q),
      .agc_ain_gain    (agc_gain),
      .agc_sup_sts     (ain_sup_sts)
  );

endmodule
