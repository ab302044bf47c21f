// control structs are assembled by field name so the harness does not depend on their bit order
module nsy_ain_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic      [           7:0] cfg_deskew_0,
    input  logic      [           7:0] cfg_deskew_1,
    input  logic      [           7:0] cfg_deskew_2,
    input  logic      [           7:0] cfg_deskew_3,
    input  logic      [           7:0] cfg_dc_shift,
    input  logic      [          15:0] cfg_iq_gain_0,
    input  logic      [          15:0] cfg_iq_gain_1,
    input  logic      [          15:0] cfg_iq_phase_0,
    input  logic      [          15:0] cfg_iq_phase_1,
    input  logic                       cfg_agc_en,
    input  logic      [          15:0] cfg_agc_target,
    input  logic      [           7:0] cfg_agc_attack,
    input  logic      [           7:0] cfg_agc_decay,
    input  logic                       ctl_flush,
    input  logic                       ctl_hold,
    input  fade_t                      sup_ain_fade,
    input  logic                       adc_ain_valid,
    input  logic      [ADC_DATA_W-1:0] adc_ain_data,
    output logic                       ain_ddc_valid,
    output smp_beat_t                  ain_ddc_beat,
    output logic                       sts_power_valid,
    output logic      [     TAG_W-1:0] sts_power_tag,
    output logic      [          23:0] sts_power,
    output logic      [          15:0] sts_agc_gain,
    output logic                       sts_agc_locked
);

  ain_cfg_t csr_ain_cfg;
  ain_ctl_t sup_ain_ctl;
  ain_sts_t ain_sup_sts;

  always_comb begin
    csr_ain_cfg = '0;
    csr_ain_cfg.deskew[0] = cfg_deskew_0[5:0];
    csr_ain_cfg.deskew[1] = cfg_deskew_1[5:0];
    csr_ain_cfg.deskew[2] = cfg_deskew_2[5:0];
    csr_ain_cfg.deskew[3] = cfg_deskew_3[5:0];
    csr_ain_cfg.dc_shift = cfg_dc_shift[3:0];
    csr_ain_cfg.iq_gain[0] = cfg_iq_gain_0;
    csr_ain_cfg.iq_gain[1] = cfg_iq_gain_1;
    csr_ain_cfg.iq_phase[0] = cfg_iq_phase_0;
    csr_ain_cfg.iq_phase[1] = cfg_iq_phase_1;
    csr_ain_cfg.agc_en = cfg_agc_en;
    csr_ain_cfg.agc_target = cfg_agc_target;
    csr_ain_cfg.agc_attack = cfg_agc_attack[3:0];
    csr_ain_cfg.agc_decay = cfg_agc_decay[3:0];
  end

  always_comb begin
    sup_ain_ctl = '0;
    sup_ain_ctl.flush = ctl_flush;
    sup_ain_ctl.hold = ctl_hold;
  end

  assign sts_power_valid = ain_sup_sts.power_valid;
  assign sts_power_tag = ain_sup_sts.power_tag;
  assign sts_power = ain_sup_sts.power;
  assign sts_agc_gain = ain_sup_sts.agc_gain;
  assign sts_agc_locked = ain_sup_sts.agc_locked;

  nsy_ain u_ain (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_ain_cfg  (csr_ain_cfg),
      .sup_ain_ctl  (sup_ain_ctl),
      .sup_ain_fade (sup_ain_fade),
      .adc_ain_valid(adc_ain_valid),
      .adc_ain_data (adc_ain_data),
      .ain_ddc_valid(ain_ddc_valid),
      .ain_ddc_beat (ain_ddc_beat),
      .ain_sup_sts  (ain_sup_sts)
  );

endmodule
