module nsy_tr_farrow
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    beat_en,
    input  logic signed [SMP_W-1:0] tap_m,
    input  logic signed [SMP_W-1:0] tap_0,
    input  logic signed [SMP_W-1:0] tap_1,
    input  logic signed [SMP_W-1:0] tap_2,
    input  logic        [ MU_W-1:0] mu,
    output logic signed [SMP_W-1:0] sample
);

  localparam int unsigned D_W = SMP_W + 4;
  localparam int unsigned A2_W = D_W + 1;
  localparam int unsigned A1_W = D_W + 2;
  localparam logic signed [15:0] SIXTH = 16'sd10923;
  localparam logic signed [SMP_W-1:0] SMP_MAX = SMP_W'((1 << (SMP_W - 1)) - 1);

  logic signed [D_W-1:0] d3_s1, d2_s1, d1_s1;
  logic signed [SMP_W-1:0] x0_s1, x0_s2, x0_s3, x0_s4, x0_s5, x0_s6, x0_s7;
  logic [MU_W-1:0] mu_s1, mu_s2, mu_s3, mu_s4, mu_s5;
  logic signed [D_W-1:0] d2_s2, d1_s2, d1_s3, d1_s4;
  logic signed [D_W+MU_W:0] m3_s2;
  logic signed [A2_W-1:0] a2_s3;
  logic signed [A2_W+MU_W:0] m2_s4;
  logic signed [A1_W-1:0] a1_s5;
  logic signed [A1_W+MU_W:0] m1_s6;
  logic signed [A1_W+16:0] m0_s7;

  logic signed [D_W+MU_W:0] m3_round;
  logic signed [A2_W+MU_W:0] m2_round;
  logic signed [A1_W+MU_W:0] m1_round;
  logic signed [A1_W+16:0] m0_round;
  logic signed [A1_W-1:0] h1_s6;
  logic signed [A1_W:0] y_wide;

  // polynomial coefficients, six times the Lagrange form
  always_ff @(posedge clk) begin
    if (beat_en) begin
      d3_s1 <= -D_W'(tap_m) + 3 * D_W'(tap_0) - 3 * D_W'(tap_1) + D_W'(tap_2);
      d2_s1 <= 3 * D_W'(tap_m) - 6 * D_W'(tap_0) + 3 * D_W'(tap_1);
      d1_s1 <= -2 * D_W'(tap_m) - 3 * D_W'(tap_0) + 6 * D_W'(tap_1) - D_W'(tap_2);
      x0_s1 <= tap_0;
      mu_s1 <= mu;
    end
  end

  // horner, cubic term
  always_ff @(posedge clk) begin
    if (beat_en) begin
      m3_s2 <= d3_s1 * $signed({1'b0, mu_s1});
      d2_s2 <= d2_s1;
      d1_s2 <= d1_s1;
      x0_s2 <= x0_s1;
      mu_s2 <= mu_s1;
    end
  end

  assign m3_round = m3_s2 + (D_W + MU_W + 1)'(1 << (MU_W - 1));

  always_ff @(posedge clk) begin
    if (beat_en) begin
      a2_s3 <= A2_W'(d2_s2) + A2_W'(m3_round >>> MU_W);
      d1_s3 <= d1_s2;
      x0_s3 <= x0_s2;
      mu_s3 <= mu_s2;
    end
  end

  // horner, square term
  always_ff @(posedge clk) begin
    if (beat_en) begin
      m2_s4 <= a2_s3 * $signed({1'b0, mu_s3});
      d1_s4 <= d1_s3;
      x0_s4 <= x0_s3;
      mu_s4 <= mu_s3;
    end
  end

  assign m2_round = m2_s4 + (A2_W + MU_W + 1)'(1 << (MU_W - 1));

  always_ff @(posedge clk) begin
    if (beat_en) begin
      a1_s5 <= A1_W'(d1_s4) + A1_W'(m2_round >>> MU_W);
      x0_s5 <= x0_s4;
      mu_s5 <= mu_s4;
    end
  end

  // horner, linear term
  always_ff @(posedge clk) begin
    if (beat_en) begin
      m1_s6 <= a1_s5 * $signed({1'b0, mu_s5});
      x0_s6 <= x0_s5;
    end
  end

  assign m1_round = m1_s6 + (A1_W + MU_W + 1)'(1 << (MU_W - 1));
  assign h1_s6 = A1_W'(m1_round >>> MU_W);

  // divide by six
  always_ff @(posedge clk) begin
    if (beat_en) begin
      m0_s7 <= h1_s6 * SIXTH;
      x0_s7 <= x0_s6;
    end
  end

  assign m0_round = m0_s7 + (A1_W + 17)'(1 << 15);
  assign y_wide   = (A1_W + 1)'(x0_s7) + (A1_W + 1)'(m0_round >>> 16);

  always_ff @(posedge clk) begin
    if (beat_en) begin
      if (y_wide > (A1_W + 1)'(SMP_MAX)) begin
        sample <= SMP_MAX;
      end else if (y_wide < -(A1_W + 1)'(SMP_MAX)) begin
        sample <= -SMP_MAX;
      end else begin
        sample <= SMP_W'(y_wide);
      end
    end
  end

endmodule
