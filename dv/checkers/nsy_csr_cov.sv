module nsy_csr_cov (
    input logic              clk,
    input logic              rst_n,
    input logic              apb_capture,
    input logic              pwrite,
    input logic              taps_strobe_full,
    input logic              apb_mapped,
    input logic              apb_error,
    input logic              cfg_hit,
    input logic              sts_hit,
    input logic              cmd_hit,
    input logic              irq_hit,
    input logic              ram_hit,
    input logic              taps_hit,
    input logic              capture_busy,
    input logic              taps_pending
);

  // verilator lint_off SYNCASYNCNET
  // the cover points sample the asynchronous reset synchronously in disable iff

  // every outcome of a register access, taken in the setup clock where it is decided
  c_read_cfg :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && !pwrite && cfg_hit);
  c_write_cfg :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && pwrite && cfg_hit);
  c_read_status :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && !pwrite && sts_hit);
  c_write_command :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && pwrite && cmd_hit);
  c_read_irq :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && !pwrite && irq_hit);
  c_write_irq :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && pwrite && irq_hit);
  c_read_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_capture && !pwrite && ram_hit && !capture_busy);
  c_read_taps :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && !pwrite && taps_hit);
  c_write_taps :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_capture && pwrite && taps_hit && !apb_error);

  c_error_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && !pwrite && !apb_mapped);
  c_error_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && pwrite && !apb_mapped);
  c_error_write_status :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && pwrite && sts_hit);
  c_error_read_command :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && !pwrite && cmd_hit);
  c_error_write_capture :
  cover property (@(posedge clk) disable iff (!rst_n) apb_capture && pwrite && ram_hit);
  c_error_read_capture_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_capture && !pwrite && ram_hit && capture_busy);
  c_error_taps_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_capture && pwrite && taps_hit && !taps_strobe_full);
  c_error_taps_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_capture && pwrite && taps_hit && taps_pending);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_csr nsy_csr_cov u_nsy_csr_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_capture (apb_capture),
    .pwrite      (pwrite),
    .taps_strobe_full(&pstrb[TAPS_STRB_W-1:0]),
    .apb_mapped  (apb_mapped),
    .apb_error   (apb_error),
    .cfg_hit     (|apb_cfg_hit),
    .sts_hit     (|apb_sts_hit),
    .cmd_hit     (apb_cmd_hit),
    .irq_hit     (apb_irq_hit),
    .ram_hit     (apb_ram_hit),
    .taps_hit    (apb_taps_hit),
    .capture_busy(capture_busy),
    .taps_pending(taps_pending)
);
