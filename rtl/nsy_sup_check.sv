module nsy_sup_check
  import nsy_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               seq_check_active,
    input  logic               csr_check_qpsk,
    input  logic        [15:0] csr_check_recip,
    input  logic               lock_check_carrier,
    input  logic signed [31:0] cfe_check_freq,
    input  logic               pol_check_valid,
    input  logic signed [31:0] pol_check_lag_re,
    input  logic signed [31:0] pol_check_lag_im,
    output logic               check_seq_fail
);

  localparam int unsigned SUM_W = 36;
  localparam int unsigned ANGLE_W = 18;
  localparam int unsigned ANGLE_ITER = 14;
  localparam int unsigned CORDIC_LATENCY = 8;
  localparam int unsigned BLOCK_LOG2 = 4;
  // the product is kept modulo one cycle per symbol after doubling
  localparam int unsigned PRODUCT_W = 31;
  // half the alias spacing, Rs/8 and Rs/4 in 2^-32 cycles per symbol
  localparam logic [31:0] ALIAS_QPSK = 32'd1 << 29;
  localparam logic [31:0] ALIAS_BPSK = 32'd1 << 30;

  logic valid_s1_q;
  logic signed [31:0] re_s1_q;
  logic signed [31:0] im_s1_q;

  logic take;
  logic complete;
  logic [BLOCK_LOG2-1:0] count_q;
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;
  logic signed [SUM_W-1:0] sum_re_next;
  logic signed [SUM_W-1:0] sum_im_next;

  logic block_s2_q;
  logic signed [SUM_W-1:0] block_re_s2_q;
  logic signed [SUM_W-1:0] block_im_s2_q;

  logic [CORDIC_LATENCY-1:0] angle_valid_q;
  logic [ANGLE_W-1:0] angle;

  logic angle_s11_q;
  logic signed [ANGLE_W-1:0] angle_s11_value_q;
  logic product_s12_q;
  logic signed [PRODUCT_W-1:0] product_s12_value_q;
  logic carrier_s12_q;
  logic signed [31:0] freq_s12_q;
  logic signed [31:0] alias_distance;
  logic [31:0] alias_magnitude;
  logic fail_q;

  // lag estimate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= pol_check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pol_check_valid) begin
      re_s1_q <= pol_check_lag_re;
      im_s1_q <= pol_check_lag_im;
    end
  end

  // block sums
  assign take = valid_s1_q && seq_check_active;
  assign complete = take && (count_q == '1);
  assign sum_re_next = sum_re_q + SUM_W'(re_s1_q);
  assign sum_im_next = sum_im_q + SUM_W'(im_s1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (!seq_check_active || complete) begin
      count_q  <= '0;
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (take) begin
      count_q  <= count_q + 1'b1;
      sum_re_q <= sum_re_next;
      sum_im_q <= sum_im_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_s2_q <= 1'b0;
    end else begin
      block_s2_q <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      block_re_s2_q <= sum_re_next;
      block_im_s2_q <= sum_im_next;
    end
  end

  // block angle
  nsy_cordic #(
      .IN_W   (SUM_W),
      .ANG_W  (ANGLE_W),
      .ITER   (ANGLE_ITER),
      .COMPACT(1'b1)
  ) u_cordic (
      .clk      (clk),
      .beat_en  (1'b1),
      .vec_re   (block_re_s2_q),
      .vec_im   (block_im_s2_q),
      .vec_angle(angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_valid_q <= '0;
    end else begin
      angle_valid_q <= {angle_valid_q[CORDIC_LATENCY-2:0], block_s2_q};
    end
  end

  // residual per symbol against the carrier loop, twice the product in 2^-32 cycles per symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_s11_q   <= 1'b0;
      product_s12_q <= 1'b0;
      carrier_s12_q <= 1'b0;
    end else begin
      angle_s11_q   <= angle_valid_q[CORDIC_LATENCY-1];
      product_s12_q <= angle_s11_q;
      carrier_s12_q <= lock_check_carrier;
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid_q[CORDIC_LATENCY-1]) begin
      angle_s11_value_q <= angle;
    end
    if (angle_s11_q) begin
      product_s12_value_q <= PRODUCT_W'(angle_s11_value_q) * PRODUCT_W'($signed(
          {1'b0, csr_check_recip}
      ));
      freq_s12_q <= cfe_check_freq;
    end
  end

  // the distance wraps at one cycle per symbol, an alias of the loop lies a quarter or half away
  assign alias_distance  = $signed({product_s12_value_q, 1'b0}) - freq_s12_q;
  assign alias_magnitude = alias_distance[31] ? 32'(-alias_distance) : 32'(alias_distance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= 1'b0;
    end else begin
      fail_q <= product_s12_q && carrier_s12_q &&
          (alias_magnitude >= (csr_check_qpsk ? ALIAS_QPSK : ALIAS_BPSK));
    end
  end

  assign check_seq_fail = fail_q;

endmodule
