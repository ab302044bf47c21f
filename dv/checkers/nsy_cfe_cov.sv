module nsy_cfe_cov #(
    parameter int unsigned FREQ_W = 40,
    parameter int unsigned RATE_W = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     beat_en,
    input logic                     track,
    input logic signed [FREQ_W-1:0] freq,
    input logic signed [RATE_W-1:0] rate
);

  logic sign_q;
  logic seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_q <= 1'b0;
      seen_q <= 1'b0;
    end else if (beat_en) begin
      sign_q <= freq[FREQ_W-1];
      seen_q <= 1'b1;
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the cover points sample the asynchronous reset synchronously in disable iff

  // the tracked frequency passes through zero on a doppler ramp
  c_doppler_through_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_en && seen_q && track && rate != '0 && freq[FREQ_W-1] != sign_q);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_cfe nsy_cfe_cov #(
    .FREQ_W(FREQ_W),
    .RATE_W($bits(u_loop.rate_q))
) u_nsy_cfe_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .beat_en(beat_en),
    .track  (sup_cfe_ctl.track),
    .freq   (freq_q),
    .rate   (u_loop.rate_q)
);
