`include "nsy_csr_cmp_sizes.svh"

// status structs come from random bits, one-bit sources from flags, and every
// field the register map reads or drives is brought out by name
module nsy_csr_cmp_wrap
  import nsy_pkg::*;
#(
    parameter int unsigned NOISE_W = 4096
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic     [  APB_ADDR_W-1:0]                 paddr,
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic     [  APB_DATA_W-1:0]                 pwdata,
    input  logic     [APB_DATA_W/8-1:0]                 pstrb,
    input  logic     [             2:0]                 pprot,
    output logic     [  APB_DATA_W-1:0]                 prdata,
    output logic                                        pready,
    output logic                                        pslverr,
    output logic                                        irq,
    input  logic     [     NOISE_W-1:0]                 sts_noise,
    input  logic     [`NSY_CSR_CMP_SOURCES-1:0]         cmp_flags,
    input  logic     [                   4:0]         tap_valid,
    output logic     [4:0][1:0][15:0][1:0][15:0]      cmp_taps,
    output logic     [`NSY_CSR_CMP_SOURCES-1:0][63:0]   cmp_sources,
    output logic     [`NSY_CSR_CMP_TARGETS-1:0][63:0]   cmp_targets,
    input  logic                                        eq_flush,
    input  logic                                        eq_load_pending,
    input  logic     [        EQ_TAP_W-1:0]             eq_data_re,
    input  logic     [        EQ_TAP_W-1:0]             eq_data_im,
    output logic                                        tap_snap,
    output logic                                        tap_load,
    output logic     [                 1:0]             tap_write,
    output logic     [  EQ_TAP_INDEX_W-1:0]             tap_index,
    output logic     [        EQ_TAP_W-1:0]             tap_data_re,
    output logic     [        EQ_TAP_W-1:0]             tap_data_im
);

  localparam int unsigned AIN_AT = 0;
  localparam int unsigned DDC_AT = AIN_AT + $bits(ain_sts_t);
  localparam int unsigned POL_AT = DDC_AT + $bits(ddc_sts_t);
  localparam int unsigned TR_AT = POL_AT + $bits(pol_sts_t);
  localparam int unsigned EQ_AT = TR_AT + $bits(tr_sts_t);
  localparam int unsigned CFE_AT = EQ_AT + $bits(eq_sts_t);
  localparam int unsigned CPE_AT = CFE_AT + $bits(cfe_sts_t);
  localparam int unsigned FSY_AT = CPE_AT + $bits(cpe_sts_t);
  // renumbered, the leading bit of fsy_sts_t, takes a bit past the others, so that the random
  // stimulus of every other field stays as it was before the bit was added
  localparam int unsigned FSY_W = $bits(fsy_sts_t) - 1;
  localparam int unsigned LLR_AT = FSY_AT + FSY_W;
  localparam int unsigned SUP_AT = LLR_AT + $bits(llr_sts_t);
  localparam int unsigned AIN_TAP_AT = SUP_AT + $bits(sup_sts_t);
  localparam int unsigned DDC_TAP_AT = AIN_TAP_AT + $bits(smp_beat_t);
  localparam int unsigned POL_TAP_AT = DDC_TAP_AT + $bits(smp_beat_t);
  localparam int unsigned TR_TAP_AT = POL_TAP_AT + $bits(smp_beat_t);
  localparam int unsigned CPE_TAP_AT = TR_TAP_AT + $bits(t2_beat_t);
  localparam int unsigned RENUMBERED_AT = CPE_TAP_AT + $bits(sym_beat_t);
  localparam int unsigned NOISE_END = RENUMBERED_AT + 1;

  if (NOISE_END > NOISE_W) begin : g_noise_short
    $error("status structs need %0d random bits, NOISE_W is %0d", NOISE_END, NOISE_W);
  end

  nsy_cfg_t csr_all_cfg;
  ain_sts_t ain_sup_sts;
  ddc_sts_t ddc_sup_sts;
  pol_sts_t pol_sup_sts;
  tr_sts_t tr_sup_sts;
  eq_sts_t eq_sup_sts;
  cfe_sts_t cfe_sup_sts;
  cpe_sts_t cpe_sup_sts;
  fsy_sts_t fsy_sup_sts;
  llr_sts_t llr_sup_sts;
  sup_sts_t sup_csr_sts;
  smp_beat_t ain_csr_beat;
  smp_beat_t ddc_csr_beat;
  smp_beat_t pol_csr_beat;
  t2_beat_t tr_csr_beat;
  sym_beat_t cpe_csr_beat;
  eq_tap_req_t csr_eq_tap;
  eq_tap_rsp_t eq_csr_tap;

  always_comb begin
    eq_csr_tap = '0;
    eq_csr_tap.load_pending = eq_load_pending;
    eq_csr_tap.data_re = eq_data_re;
    eq_csr_tap.data_im = eq_data_im;
  end

  assign tap_snap = csr_eq_tap.snap;
  assign tap_load = csr_eq_tap.load;
  assign tap_write = csr_eq_tap.write;
  assign tap_index = csr_eq_tap.index;
  assign tap_data_re = csr_eq_tap.data_re;
  assign tap_data_im = csr_eq_tap.data_im;

  // capture taps and their sample arrays, sign-extended, for the model
  assign ain_csr_beat = sts_noise[AIN_TAP_AT+:$bits(smp_beat_t)];
  assign ddc_csr_beat = sts_noise[DDC_TAP_AT+:$bits(smp_beat_t)];
  assign pol_csr_beat = sts_noise[POL_TAP_AT+:$bits(smp_beat_t)];
  assign tr_csr_beat = sts_noise[TR_TAP_AT+:$bits(t2_beat_t)];
  assign cpe_csr_beat = sts_noise[CPE_TAP_AT+:$bits(sym_beat_t)];

  always_comb begin
    for (int sample = 0; sample < 16; sample++) begin
      cmp_taps[0][0][sample] = {16'(ain_csr_beat.x[sample].im), 16'(ain_csr_beat.x[sample].re)};
      cmp_taps[0][1][sample] = {16'(ain_csr_beat.y[sample].im), 16'(ain_csr_beat.y[sample].re)};
      cmp_taps[1][0][sample] = {16'(ddc_csr_beat.x[sample].im), 16'(ddc_csr_beat.x[sample].re)};
      cmp_taps[1][1][sample] = {16'(ddc_csr_beat.y[sample].im), 16'(ddc_csr_beat.y[sample].re)};
      cmp_taps[2][0][sample] = {16'(pol_csr_beat.x[sample].im), 16'(pol_csr_beat.x[sample].re)};
      cmp_taps[2][1][sample] = {16'(pol_csr_beat.y[sample].im), 16'(pol_csr_beat.y[sample].re)};
      cmp_taps[3][0][sample] = {16'(tr_csr_beat.x[sample].im), 16'(tr_csr_beat.x[sample].re)};
      cmp_taps[3][1][sample] = {16'(tr_csr_beat.y[sample].im), 16'(tr_csr_beat.y[sample].re)};
      cmp_taps[4][0][sample] = '0;
      cmp_taps[4][1][sample] = '0;
    end
    for (int sample = 0; sample < 8; sample++) begin
      cmp_taps[4][0][sample] = {16'(cpe_csr_beat.x[sample].im), 16'(cpe_csr_beat.x[sample].re)};
      cmp_taps[4][1][sample] = {16'(cpe_csr_beat.y[sample].im), 16'(cpe_csr_beat.y[sample].re)};
    end
  end

  always_comb begin
    ain_sup_sts = sts_noise[AIN_AT+:$bits(ain_sts_t)];
    ddc_sup_sts = sts_noise[DDC_AT+:$bits(ddc_sts_t)];
    pol_sup_sts = sts_noise[POL_AT+:$bits(pol_sts_t)];
    tr_sup_sts = sts_noise[TR_AT+:$bits(tr_sts_t)];
    eq_sup_sts = sts_noise[EQ_AT+:$bits(eq_sts_t)];
    cfe_sup_sts = sts_noise[CFE_AT+:$bits(cfe_sts_t)];
    cpe_sup_sts = sts_noise[CPE_AT+:$bits(cpe_sts_t)];
    fsy_sup_sts = {sts_noise[RENUMBERED_AT], sts_noise[FSY_AT+:FSY_W]};
    llr_sup_sts = sts_noise[LLR_AT+:$bits(llr_sts_t)];
    sup_csr_sts = sts_noise[SUP_AT+:$bits(sup_sts_t)];
`include "nsy_csr_cmp_drive.svh"
  end

  nsy_csr u_csr (
      .clk,
      .rst_n,
      .paddr,
      .psel,
      .penable,
      .pwrite,
      .pwdata,
      .pstrb,
      .pprot,
      .prdata,
      .pready,
      .pslverr,
      .irq,
      .csr_all_cfg,
      .ain_sup_sts,
      .ddc_sup_sts,
      .pol_sup_sts,
      .tr_sup_sts,
      .eq_sup_sts,
      .cfe_sup_sts,
      .cpe_sup_sts,
      .fsy_sup_sts,
      .llr_sup_sts,
      .sup_csr_sts,
      .ain_csr_valid(tap_valid[0]),
      .ain_csr_beat,
      .ddc_csr_valid(tap_valid[1]),
      .ddc_csr_beat,
      .pol_csr_valid(tap_valid[2]),
      .pol_csr_beat,
      .tr_csr_valid (tap_valid[3]),
      .tr_csr_beat,
      .cpe_csr_valid(tap_valid[4]),
      .cpe_csr_beat,
      .csr_eq_tap,
      .eq_csr_tap,
      .sup_csr_eq_flush(eq_flush)
  );

`include "nsy_csr_cmp_fields.svh"

endmodule
