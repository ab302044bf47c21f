module nsy_ddc_mix
  import nsy_pkg::*;
  import nsy_sine_pkg::*;
#(
    parameter int unsigned DATA_W = 14,
    parameter int unsigned SIDE_W = TAG_W + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ddc_mix_flush,
    input  logic                     ddc_mix_accept,
    input  logic                     sup_mix_freq_load,
    input  logic        [ NCO_W-1:0] sup_mix_freq,
    input  smp_beat_t                ain_mix_beat,
    output logic        [ NCO_W-1:0] mix_sts_freq,
    output logic                     mix_hb_valid,
    output logic        [SIDE_W-1:0] mix_hb_side,
    output logic signed [DATA_W-1:0] mix_hb_re        [STREAMS][SMP_PER_BEAT],
    output logic signed [DATA_W-1:0] mix_hb_im        [STREAMS][SMP_PER_BEAT]
);

  localparam int unsigned PIDX_W = 10;
  localparam int unsigned QIDX_W = 9;
  localparam int unsigned TABLE_W = SINE_QUARTER_W + 1;
  localparam int unsigned PROD_W = SMP_W + TABLE_W - 1;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned MIX_SHIFT = 8;
  localparam int unsigned STAGES = 5;

  typedef logic signed [SMP_W-1:0] smp_t;

  logic [NCO_W-1:0] freq_q;
  logic [NCO_W-1:0] freq_mult_q[SMP_PER_BEAT];
  logic [NCO_W-1:0] phase_acc_q;
  logic freq_loaded_q;

  logic [STAGES:1] valid_q;
  logic [SIDE_W-1:0] side_q[STAGES:1];
  smp_t data_re_q[3:1][STREAMS][SMP_PER_BEAT];
  smp_t data_im_q[3:1][STREAMS][SMP_PER_BEAT];

  logic [NCO_W-1:0] phase_m1_q[SMP_PER_BEAT];
  logic [QIDX_W-1:0] sin_idx_m2_q[SMP_PER_BEAT];
  logic [QIDX_W-1:0] cos_idx_m2_q[SMP_PER_BEAT];
  logic [SMP_PER_BEAT-1:0] sin_neg_m2_q;
  logic [SMP_PER_BEAT-1:0] cos_neg_m2_q;
  logic signed [TABLE_W-1:0] sin_m3_q[SMP_PER_BEAT];
  logic signed [TABLE_W-1:0] cos_m3_q[SMP_PER_BEAT];

  // products per stream and sample: a*cos, b*sin, b*cos, a*sin
  logic signed [PROD_W-1:0] prod_m4_q[STREAMS][SMP_PER_BEAT][4];
  logic signed [DATA_W-1:0] mix_re_m5_q[STREAMS][SMP_PER_BEAT];
  logic signed [DATA_W-1:0] mix_im_m5_q[STREAMS][SMP_PER_BEAT];

  function automatic logic signed [DATA_W-1:0] sat_data(
      input logic signed [SUM_W-MIX_SHIFT-1:0] value);
    if (value > $signed((SUM_W - MIX_SHIFT)'(2 ** (DATA_W - 1) - 1))) begin
      return DATA_W'(2 ** (DATA_W - 1) - 1);
    end else if (value < -$signed((SUM_W - MIX_SHIFT)'(2 ** (DATA_W - 1) - 1))) begin
      return -DATA_W'(2 ** (DATA_W - 1) - 1);
    end
    return value[DATA_W-1:0];
  endfunction

  // frequency register and its multiples, kept by flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= '0;
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        freq_mult_q[smp] <= '0;
      end
    end else if (ddc_mix_accept && sup_mix_freq_load) begin
      freq_q <= sup_mix_freq;
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        freq_mult_q[smp] <= NCO_W'(sup_mix_freq * NCO_W'(smp));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_acc_q   <= '0;
      freq_loaded_q <= 1'b0;
    end else if (ddc_mix_flush) begin
      phase_acc_q   <= '0;
      freq_loaded_q <= 1'b0;
    end else if (ddc_mix_accept) begin
      phase_acc_q   <= phase_acc_q + (freq_q << 4);
      freq_loaded_q <= sup_mix_freq_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ddc_mix_flush) begin
      valid_q <= '0;
    end else if (ddc_mix_accept) begin
      valid_q <= {valid_q[STAGES-1:1], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (ddc_mix_accept) begin
      side_q[1] <= {freq_loaded_q, ain_mix_beat.side.tag};
      for (int stage = 2; stage <= STAGES; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        data_re_q[1][0][smp] <= ain_mix_beat.x[smp].re;
        data_im_q[1][0][smp] <= ain_mix_beat.x[smp].im;
        data_re_q[1][1][smp] <= ain_mix_beat.y[smp].re;
        data_im_q[1][1][smp] <= ain_mix_beat.y[smp].im;
      end
      for (int stage = 2; stage <= 3; stage++) begin
        data_re_q[stage] <= data_re_q[stage-1];
        data_im_q[stage] <= data_im_q[stage-1];
      end
    end
  end

  // m1, sample phases
  always_ff @(posedge clk) begin
    if (ddc_mix_accept) begin
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        phase_m1_q[smp] <= phase_acc_q + freq_mult_q[smp];
      end
    end
  end

  // m2, round to 10 bits and fold into the quarter wave
  always_ff @(posedge clk) begin
    if (ddc_mix_accept) begin
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        logic [PIDX_W-1:0] sin_phase;
        logic [PIDX_W-1:0] cos_phase;
        sin_phase = phase_m1_q[smp][NCO_W-1-:PIDX_W] + PIDX_W'(phase_m1_q[smp][NCO_W-PIDX_W-1]);
        cos_phase = sin_phase + PIDX_W'(256);
        sin_idx_m2_q[smp] <= sin_phase[8] ? QIDX_W'(256) - QIDX_W'(sin_phase[7:0]) : QIDX_W'(sin_phase[7:0]);
        cos_idx_m2_q[smp] <= cos_phase[8] ? QIDX_W'(256) - QIDX_W'(cos_phase[7:0]) : QIDX_W'(cos_phase[7:0]);
        sin_neg_m2_q[smp] <= sin_phase[9];
        cos_neg_m2_q[smp] <= cos_phase[9];
      end
    end
  end

  // m3, table and quadrant sign
  always_ff @(posedge clk) begin
    if (ddc_mix_accept) begin
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        logic signed [TABLE_W-1:0] sin_mag;
        logic signed [TABLE_W-1:0] cos_mag;
        sin_mag = TABLE_W'(SINE_QUARTER[sin_idx_m2_q[smp]]);
        cos_mag = TABLE_W'(SINE_QUARTER[cos_idx_m2_q[smp]]);
        sin_m3_q[smp] <= sin_neg_m2_q[smp] ? -sin_mag : sin_mag;
        cos_m3_q[smp] <= cos_neg_m2_q[smp] ? -cos_mag : cos_mag;
      end
    end
  end

  // m4, products
  always_ff @(posedge clk) begin
    if (ddc_mix_accept) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          prod_m4_q[stream][smp][0] <= PROD_W'(data_re_q[3][stream][smp]) * PROD_W'(cos_m3_q[smp]);
          prod_m4_q[stream][smp][1] <= PROD_W'(data_im_q[3][stream][smp]) * PROD_W'(sin_m3_q[smp]);
          prod_m4_q[stream][smp][2] <= PROD_W'(data_im_q[3][stream][smp]) * PROD_W'(cos_m3_q[smp]);
          prod_m4_q[stream][smp][3] <= PROD_W'(data_re_q[3][stream][smp]) * PROD_W'(sin_m3_q[smp]);
        end
      end
    end
  end

  // m5, rotation by e^(-j theta)
  always_ff @(posedge clk) begin
    if (ddc_mix_accept) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          logic signed [SUM_W-1:0] re_sum;
          logic signed [SUM_W-1:0] im_sum;
          re_sum = SUM_W'(prod_m4_q[stream][smp][0]) + SUM_W'(prod_m4_q[stream][smp][1])
                 + SUM_W'(1 << (MIX_SHIFT - 1));
          im_sum = SUM_W'(prod_m4_q[stream][smp][2]) - SUM_W'(prod_m4_q[stream][smp][3])
                 + SUM_W'(1 << (MIX_SHIFT - 1));
          mix_re_m5_q[stream][smp] <= sat_data((SUM_W - MIX_SHIFT)'(re_sum >>> MIX_SHIFT));
          mix_im_m5_q[stream][smp] <= sat_data((SUM_W - MIX_SHIFT)'(im_sum >>> MIX_SHIFT));
        end
      end
    end
  end

  assign mix_sts_freq = freq_q;
  assign mix_hb_valid = valid_q[STAGES];
  assign mix_hb_side = side_q[STAGES];
  assign mix_hb_re = mix_re_m5_q;
  assign mix_hb_im = mix_im_m5_q;

endmodule
