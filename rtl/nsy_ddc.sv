module nsy_ddc
  import nsy_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  ddc_cfg_t  csr_ddc_cfg,
    input  ddc_ctl_t  sup_ddc_ctl,
    input  fade_t     sup_ddc_fade,
    input  logic      ain_ddc_valid,
    input  smp_beat_t ain_ddc_beat,
    output logic      ddc_pol_valid,
    output smp_beat_t ddc_pol_beat,
    output ddc_sts_t  ddc_sup_sts
);

  localparam int unsigned DATA_W = 14;
  localparam int unsigned SIDE_W = TAG_W + 1;
  localparam int unsigned HB_STAGES = DEC_LOG2_MAX;

  typedef logic signed [DATA_W-1:0] data_t;

  logic beat_accept;
  logic [DEC_LOG2_W-1:0] dec_log2;
  logic [NCO_W-1:0] nco_freq;

  // stage 0 is the mixer, stage r the r-th halfband output
  logic stage_valid[HB_STAGES+1];
  logic stage_smp_valid[HB_STAGES+1];
  logic [SIDE_W-1:0] stage_side[HB_STAGES+1];
  data_t stage_re[HB_STAGES+1][STREAMS][SMP_PER_BEAT];
  data_t stage_im[HB_STAGES+1][STREAMS][SMP_PER_BEAT];

  logic gear_sts_valid;
  logic [DIDX_W-1:0] gear_sts_didx;
  logic [TAG_W-1:0] gear_sts_tag;
  logic [23:0] gear_sts_power;

  // configuration and flush registered at the unit input
  ddc_cfg_t csr_ddc_cfg_q;
  logic sup_ddc_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ddc_cfg_q   <= '0;
      sup_ddc_flush_q <= 1'b0;
    end else begin
      csr_ddc_cfg_q   <= csr_ddc_cfg;
      sup_ddc_flush_q <= sup_ddc_ctl.flush;
    end
  end

  assign beat_accept = ain_ddc_valid && !sup_ddc_flush_q;
  assign dec_log2 = (csr_ddc_cfg_q.dec_log2 > DEC_LOG2_W'(DEC_LOG2_MAX)) ? DEC_LOG2_W'(DEC_LOG2_MAX)
      : csr_ddc_cfg_q.dec_log2;

  // front nco and mixer
  nsy_ddc_mix #(
      .DATA_W(DATA_W),
      .SIDE_W(SIDE_W)
  ) u_mix (
      .clk              (clk),
      .rst_n            (rst_n),
      .ddc_mix_flush    (sup_ddc_flush_q),
      .ddc_mix_accept   (beat_accept),
      .sup_mix_freq_load(sup_ddc_ctl.freq_load),
      .sup_mix_freq     (sup_ddc_ctl.freq),
      .ain_mix_beat     (ain_ddc_beat),
      .mix_sts_freq     (nco_freq),
      .mix_hb_valid     (stage_valid[0]),
      .mix_hb_side      (stage_side[0]),
      .mix_hb_re        (stage_re[0]),
      .mix_hb_im        (stage_im[0])
  );

  assign stage_smp_valid[0] = 1'b1;

  // halfband chain, input widths 16, 8, 4, 2, 1 and 1
  for (genvar stage = 1; stage <= HB_STAGES; stage++) begin : g_hb
    localparam int unsigned IN_SMP = (stage <= 5) ? (SMP_PER_BEAT >> (stage - 1)) : 1;
    localparam int unsigned OUT_SMP = (IN_SMP > 1) ? IN_SMP / 2 : 1;

    data_t hb_in_re [STREAMS][ IN_SMP];
    data_t hb_in_im [STREAMS][ IN_SMP];
    data_t hb_out_re[STREAMS][OUT_SMP];
    data_t hb_out_im[STREAMS][OUT_SMP];

    always_comb begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        for (int smp = 0; smp < IN_SMP; smp++) begin
          hb_in_re[stream][smp] = stage_re[stage-1][stream][smp];
          hb_in_im[stream][smp] = stage_im[stage-1][stream][smp];
        end
      end
    end

    nsy_ddc_hb #(
        .IN_SMP(IN_SMP),
        .DATA_W(DATA_W),
        .SIDE_W(SIDE_W)
    ) u_hb (
        .clk             (clk),
        .rst_n           (rst_n),
        .ddc_hb_flush    (sup_ddc_flush_q),
        .ddc_hb_accept   (beat_accept),
        .ddc_hb_en       (DEC_LOG2_W'(stage) <= dec_log2),
        .in_hb_valid     (stage_valid[stage-1]),
        .in_hb_smp_valid (stage_smp_valid[stage-1]),
        .in_hb_side      (stage_side[stage-1]),
        .in_hb_re        (hb_in_re),
        .in_hb_im        (hb_in_im),
        .hb_out_valid    (stage_valid[stage]),
        .hb_out_smp_valid(stage_smp_valid[stage]),
        .hb_out_side     (stage_side[stage]),
        .hb_out_re       (hb_out_re),
        .hb_out_im       (hb_out_im)
    );

    // unused lanes of a narrow stage read as zero
    always_comb begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          stage_re[stage][stream][smp] = (smp < OUT_SMP) ? hb_out_re[stream][smp%OUT_SMP] : '0;
          stage_im[stage][stream][smp] = (smp < OUT_SMP) ? hb_out_im[stream][smp%OUT_SMP] : '0;
        end
      end
    end
  end

  // gearbox, output beat and beat log
  nsy_ddc_gear #(
      .DATA_W(DATA_W),
      .SIDE_W(SIDE_W)
  ) u_gear (
      .clk              (clk),
      .rst_n            (rst_n),
      .ddc_gear_flush   (sup_ddc_flush_q),
      .ddc_gear_accept  (beat_accept),
      .ddc_gear_dec_log2(dec_log2),
      .sup_gear_fade    (sup_ddc_fade),
      .hb_gear_valid    (stage_valid[dec_log2]),
      .hb_gear_smp_valid(stage_smp_valid[dec_log2]),
      .hb_gear_side     (stage_side[dec_log2]),
      .hb_gear_re       (stage_re[dec_log2]),
      .hb_gear_im       (stage_im[dec_log2]),
      .gear_pol_valid   (ddc_pol_valid),
      .gear_pol_beat    (ddc_pol_beat),
      .gear_sts_valid   (gear_sts_valid),
      .gear_sts_didx    (gear_sts_didx),
      .gear_sts_tag     (gear_sts_tag),
      .gear_sts_power   (gear_sts_power)
  );

  always_comb begin
    ddc_sup_sts = '0;
    ddc_sup_sts.beat_valid = gear_sts_valid;
    ddc_sup_sts.beat_didx = gear_sts_didx;
    ddc_sup_sts.beat_tag = gear_sts_tag;
    ddc_sup_sts.beat_power = gear_sts_power;
    ddc_sup_sts.freq = nco_freq;
  end

endmodule
