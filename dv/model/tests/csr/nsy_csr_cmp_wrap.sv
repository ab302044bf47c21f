`include "nsy_csr_cmp_sizes.svh"

// status structs come from random bits, one-bit sources from flags, and every
// field the register map reads or drives is brought out by name
module nsy_csr_cmp_wrap
  import nsy_pkg::*;
#(
    parameter int unsigned NOISE_W = 2048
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
    output logic     [`NSY_CSR_CMP_SOURCES-1:0][63:0]   cmp_sources,
    output logic     [`NSY_CSR_CMP_TARGETS-1:0][63:0]   cmp_targets
);

  localparam int unsigned AIN_AT = 0;
  localparam int unsigned DDC_AT = AIN_AT + $bits(ain_sts_t);
  localparam int unsigned POL_AT = DDC_AT + $bits(ddc_sts_t);
  localparam int unsigned TR_AT = POL_AT + $bits(pol_sts_t);
  localparam int unsigned EQ_AT = TR_AT + $bits(tr_sts_t);
  localparam int unsigned CFE_AT = EQ_AT + $bits(eq_sts_t);
  localparam int unsigned CPE_AT = CFE_AT + $bits(cfe_sts_t);
  localparam int unsigned FSY_AT = CPE_AT + $bits(cpe_sts_t);
  localparam int unsigned LLR_AT = FSY_AT + $bits(fsy_sts_t);
  localparam int unsigned SUP_AT = LLR_AT + $bits(llr_sts_t);
  localparam int unsigned NOISE_END = SUP_AT + $bits(sup_sts_t);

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

  always_comb begin
    ain_sup_sts = sts_noise[AIN_AT+:$bits(ain_sts_t)];
    ddc_sup_sts = sts_noise[DDC_AT+:$bits(ddc_sts_t)];
    pol_sup_sts = sts_noise[POL_AT+:$bits(pol_sts_t)];
    tr_sup_sts = sts_noise[TR_AT+:$bits(tr_sts_t)];
    eq_sup_sts = sts_noise[EQ_AT+:$bits(eq_sts_t)];
    cfe_sup_sts = sts_noise[CFE_AT+:$bits(cfe_sts_t)];
    cpe_sup_sts = sts_noise[CPE_AT+:$bits(cpe_sts_t)];
    fsy_sup_sts = sts_noise[FSY_AT+:$bits(fsy_sts_t)];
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
      .sup_csr_sts
  );

`include "nsy_csr_cmp_fields.svh"

endmodule
