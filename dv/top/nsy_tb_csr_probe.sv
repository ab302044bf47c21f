`include "nsy_csr_cmp_sizes.svh"

// the inputs and outputs of nsy_csr inside nsy_top, for the register model in the testbench
module nsy_tb_csr_probe
  import nsy_pkg::*;
(
    input nsy_cfg_t csr_all_cfg,
    input ain_sts_t ain_sup_sts,
    input ddc_sts_t ddc_sup_sts,
    input pol_sts_t pol_sup_sts,
    input tr_sts_t tr_sup_sts,
    input eq_sts_t eq_sup_sts,
    input cfe_sts_t cfe_sup_sts,
    input cpe_sts_t cpe_sup_sts,
    input fsy_sts_t fsy_sup_sts,
    input llr_sts_t llr_sup_sts,
    input sup_sts_t sup_csr_sts,
    input eq_tap_rsp_t eq_csr_tap,
    input logic eq_csr_flush
);

  logic [`NSY_CSR_CMP_SOURCES-1:0][63:0] cmp_sources  /*verilator public_flat_rd*/;
  logic [`NSY_CSR_CMP_TARGETS-1:0][63:0] cmp_targets  /*verilator public_flat_rd*/;

`include "nsy_csr_cmp_fields.svh"

  // nsy_eq side of the tap window
  logic probe_eq_load_pending  /*verilator public_flat_rd*/;
  logic [EQ_TAP_W-1:0] probe_eq_data_re  /*verilator public_flat_rd*/;
  logic [EQ_TAP_W-1:0] probe_eq_data_im  /*verilator public_flat_rd*/;
  logic probe_eq_flush  /*verilator public_flat_rd*/;

  assign probe_eq_load_pending = eq_csr_tap.load_pending;
  assign probe_eq_data_re      = eq_csr_tap.data_re;
  assign probe_eq_data_im      = eq_csr_tap.data_im;
  assign probe_eq_flush        = eq_csr_flush;

endmodule

bind nsy_top nsy_tb_csr_probe u_tb_csr_probe (.*);
