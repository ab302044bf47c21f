// control structs are assembled by field name so the harness does not depend on their bit order
module nsy_ddc_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic      [       7:0] cfg_dec_log2,
    input  logic                   ctl_flush,
    input  logic                   ctl_freq_load,
    input  logic      [ NCO_W-1:0] ctl_freq,
    input  fade_t                  sup_ddc_fade,
    input  logic                   ain_ddc_valid,
    input  smp_beat_t              ain_ddc_beat,
    output logic                   ddc_pol_valid,
    output smp_beat_t              ddc_pol_beat,
    output logic                   sts_beat_valid,
    output logic      [DIDX_W-1:0] sts_beat_didx,
    output logic      [ TAG_W-1:0] sts_beat_tag,
    output logic      [      23:0] sts_beat_power,
    output logic      [ NCO_W-1:0] sts_freq
);

  ddc_cfg_t csr_ddc_cfg;
  ddc_ctl_t sup_ddc_ctl;
  ddc_sts_t ddc_sup_sts;

  always_comb begin
    csr_ddc_cfg = '0;
    csr_ddc_cfg.dec_log2 = cfg_dec_log2[DEC_LOG2_W-1:0];
  end

  always_comb begin
    sup_ddc_ctl = '0;
    sup_ddc_ctl.flush = ctl_flush;
    sup_ddc_ctl.freq_load = ctl_freq_load;
    sup_ddc_ctl.freq = ctl_freq;
  end

  assign sts_beat_valid = ddc_sup_sts.beat_valid;
  assign sts_beat_didx = ddc_sup_sts.beat_didx;
  assign sts_beat_tag = ddc_sup_sts.beat_tag;
  assign sts_beat_power = ddc_sup_sts.beat_power;
  assign sts_freq = ddc_sup_sts.freq;

  nsy_ddc u_ddc (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_ddc_cfg  (csr_ddc_cfg),
      .sup_ddc_ctl  (sup_ddc_ctl),
      .sup_ddc_fade (sup_ddc_fade),
      .ain_ddc_valid(ain_ddc_valid),
      .ain_ddc_beat (ain_ddc_beat),
      .ddc_pol_valid(ddc_pol_valid),
      .ddc_pol_beat (ddc_pol_beat),
      .ddc_sup_sts  (ddc_sup_sts)
  );

endmodule
