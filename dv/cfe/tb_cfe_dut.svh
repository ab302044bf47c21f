  localparam real TWO_PI = 6.283185307179586;
  localparam real AMPLITUDE = 256.0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // power-on reset falls at time 0, so that the asynchronous resets see an edge
  initial rst_n = 1'b0;
  mode_e mode;
  cfe_cfg_t cfg;
  cfe_ctl_t ctl;
  fade_t fade;
  logic in_valid;
  sym_beat_t in_beat;
  logic out_valid;
  sym_beat_t out_beat;
  cfe_eq_phase_t eq_phase;
  cfe_sts_t sts;

  nsy_cfe dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfe_mode    (mode),
      .csr_cfe_cfg     (cfg),
      .sup_cfe_ctl     (ctl),
      .sup_cfe_fade    (fade),
      .eq_cfe_valid    (in_valid),
      .eq_cfe_beat     (in_beat),
      .eq_cfe_exchange (1'b0),
      .eq_cfe_reload   (1'b0),
      .cfe_cpe_valid   (out_valid),
      .cfe_cpe_beat    (out_beat),
      .cfe_cpe_exchange(),
      .cfe_cpe_reload  (),
      .cfe_eq_phase    (eq_phase),
      .cfe_sup_sts     (sts)
  );

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit condition, input string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask
