module nsy_llr_est
  import nsy_pkg::*;
#(
    localparam int unsigned RAILS = 4 * SYM_PER_BEAT,
    localparam int unsigned ABS_W = SYM_W,
    localparam int unsigned SQ_W = 2 * SYM_W - 1,
    localparam int unsigned GAIN_W = 12,
    localparam int unsigned SHIFT_W = 5
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic                          beat_en,
    input  logic [        1:0]            rails_log2,
    input  logic [        3:0]            scale,
    input  logic                          calc_est_qualify_l1,
    input  logic [  RAILS-1:0]            calc_est_rail_on_l1,
    input  logic [  RAILS-1:0][ABS_W-1:0] calc_est_abs_l1,
    input  logic [  RAILS-1:0][ SQ_W-1:0] calc_est_sq_l1,
    output logic                          est_calc_valid,
    output logic [ GAIN_W-1:0]            est_calc_gain,
    output logic [SHIFT_W-1:0]            est_calc_shift,
    output logic [       15:0]            est_snr
);

  localparam int unsigned PART = 8;
  localparam int unsigned PART_ABS_W = ABS_W + 2;
  localparam int unsigned PART_SQ_W = SQ_W + 2;
  localparam int unsigned BEAT_ABS_W = ABS_W + 5;
  localparam int unsigned BEAT_SQ_W = SQ_W + 5;
  localparam int unsigned S1_W = 21;
  localparam int unsigned S2_W = 30;
  localparam int unsigned A4_W = 14;
  localparam int unsigned P8_W = 27;
  localparam int unsigned RECIP_W = 9;
  localparam int unsigned GM_W = 22;
  localparam int unsigned SNR_PROD_W = 36;

  // reciprocal table, recip[m] = floor((2^15 + floor(m/2)) / m) for m = 128..255
  typedef logic [127:0][RECIP_W-1:0] recip_table_t;

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int m = 128; m < 256; m++) begin
      table_value[m-128] = RECIP_W'((32768 + m / 2) / m);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  function automatic logic [4:0] msb_index(input logic [31:0] value);
    logic [4:0] index;
    index = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        index = 5'(b);
      end
    end
    return index;
  endfunction

  // e2 partial sums of four rails
  logic qualify_e2_q;
  logic [PART-1:0][PART_ABS_W-1:0] part_abs_e2_q;
  logic [PART-1:0][PART_SQ_W-1:0] part_sq_e2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qualify_e2_q <= 1'b0;
    end else if (flush) begin
      qualify_e2_q <= 1'b0;
    end else if (beat_en) begin
      qualify_e2_q <= calc_est_qualify_l1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int p = 0; p < PART; p++) begin
        logic [PART_ABS_W-1:0] sum_abs;
        logic [ PART_SQ_W-1:0] sum_sq;
        sum_abs = '0;
        sum_sq  = '0;
        for (int r = 4 * p; r < 4 * p + 4; r++) begin
          if (calc_est_rail_on_l1[r]) begin
            sum_abs = sum_abs + PART_ABS_W'(calc_est_abs_l1[r]);
            sum_sq  = sum_sq + PART_SQ_W'(calc_est_sq_l1[r]);
          end
        end
        part_abs_e2_q[p] <= sum_abs;
        part_sq_e2_q[p]  <= sum_sq;
      end
    end
  end

  // e3 beat sums
  logic qualify_e3_q;
  logic [BEAT_ABS_W-1:0] beat_abs_e3_q;
  logic [BEAT_SQ_W-1:0] beat_sq_e3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qualify_e3_q <= 1'b0;
    end else if (flush) begin
      qualify_e3_q <= 1'b0;
    end else if (beat_en) begin
      qualify_e3_q <= qualify_e2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      logic [BEAT_ABS_W-1:0] sum_abs;
      logic [ BEAT_SQ_W-1:0] sum_sq;
      sum_abs = '0;
      sum_sq  = '0;
      for (int p = 0; p < PART; p++) begin
        sum_abs = sum_abs + BEAT_ABS_W'(part_abs_e2_q[p]);
        sum_sq  = sum_sq + BEAT_SQ_W'(part_sq_e2_q[p]);
      end
      beat_abs_e3_q <= sum_abs;
      beat_sq_e3_q  <= sum_sq;
    end
  end

  // e4 block of 64 qualifying beats
  logic [5:0] block_count_q;
  logic [S1_W-1:0] s1_q;
  logic [S2_W-1:0] s2_q;
  logic snap_valid_q;
  logic [S1_W-1:0] snap_s1_q;
  logic [S2_W-1:0] snap_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count_q <= '0;
      s1_q <= '0;
      s2_q <= '0;
      snap_valid_q <= 1'b0;
      snap_s1_q <= '0;
      snap_s2_q <= '0;
    end else if (flush) begin
      block_count_q <= '0;
      s1_q <= '0;
      s2_q <= '0;
      snap_valid_q <= 1'b0;
      snap_s1_q <= '0;
      snap_s2_q <= '0;
    end else if (beat_en) begin
      snap_valid_q <= 1'b0;
      if (qualify_e3_q) begin
        block_count_q <= block_count_q + 6'd1;
        if (block_count_q == 6'd63) begin
          s1_q <= '0;
          s2_q <= '0;
          snap_valid_q <= 1'b1;
          snap_s1_q <= s1_q + S1_W'(beat_abs_e3_q);
          snap_s2_q <= s2_q + S2_W'(beat_sq_e3_q);
        end else begin
          s1_q <= s1_q + S1_W'(beat_abs_e3_q);
          s2_q <= s2_q + S2_W'(beat_sq_e3_q);
        end
      end
    end
  end

  // g1 means with rounding, L = 9 + rails_log2
  logic [6:0] g_valid_q;
  logic [A4_W-1:0] a4_g1_q;
  logic [P8_W-1:0] p8_g1_q;
  logic [4:0] block_log2;

  assign block_log2 = 5'd9 + 5'(rails_log2);

  always_ff @(posedge clk) begin
    if (beat_en) begin
      a4_g1_q <= A4_W'((snap_s1_q + (S1_W'(1) << (block_log2 - 5'd5))) >> (block_log2 - 5'd4));
      p8_g1_q <= P8_W'((snap_s2_q + (S2_W'(1) << (block_log2 - 5'd9))) >> (block_log2 - 5'd8));
    end
  end

  // g2 amplitude squared
  logic [A4_W-1:0] a4_g2_q;
  logic [P8_W-1:0] p8_g2_q;
  logic [P8_W-1:0] a4_sq_g2_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      a4_g2_q <= a4_g1_q;
      p8_g2_q <= p8_g1_q;
      a4_sq_g2_q <= P8_W'(a4_g1_q) * P8_W'(a4_g1_q);
    end
  end

  // g3 variance, at least 1
  logic [A4_W-1:0] a4_g3_q;
  logic [P8_W-1:0] a4_sq_g3_q;
  logic [P8_W-1:0] v8_g3_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      a4_g3_q <= a4_g2_q;
      a4_sq_g3_q <= a4_sq_g2_q;
      v8_g3_q <= (p8_g2_q > a4_sq_g2_q + P8_W'(1)) ? p8_g2_q - a4_sq_g2_q : P8_W'(1);
    end
  end

  // g4 normalization of the variance
  logic [A4_W-1:0] a4_g4_q;
  logic [P8_W-1:0] a4_sq_g4_q;
  logic [4:0] k_g4_q;
  logic [6:0] mant_g4_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      logic [4:0] k;
      k = msb_index(32'(v8_g3_q));
      a4_g4_q <= a4_g3_q;
      a4_sq_g4_q <= a4_sq_g3_q;
      k_g4_q <= k;
      // the mantissa lies in 128..255, so only its low seven bits index the table
      mant_g4_q <= (k < 5'd7) ? 7'(v8_g3_q << (5'd7 - k)) : 7'(v8_g3_q >> (k - 5'd7));
    end
  end

  // g5 table
  logic [A4_W-1:0] a4_g5_q;
  logic [P8_W-1:0] a4_sq_g5_q;
  logic [4:0] k_g5_q;
  logic [RECIP_W-1:0] recip_g5_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      a4_g5_q <= a4_g4_q;
      a4_sq_g5_q <= a4_sq_g4_q;
      k_g5_q <= k_g4_q;
      recip_g5_q <= RECIP[mant_g4_q];
    end
  end

  // g6 gain and snr products
  logic [GM_W-1:0] gm_g6_q;
  logic [4:0] k_g6_q;
  logic [SNR_PROD_W-1:0] snr_prod_g6_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      gm_g6_q <= GM_W'(a4_g5_q) * GM_W'(recip_g5_q);
      snr_prod_g6_q <= SNR_PROD_W'(a4_sq_g5_q) * SNR_PROD_W'(recip_g5_q);
      k_g6_q <= k_g5_q;
    end
  end

  // g7 gain exponent and rounded snr
  logic [GM_W-1:0] gm_g7_q;
  logic [4:0] kg_g7_q;
  logic [4:0] k_g7_q;
  logic [15:0] snr_g7_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      logic [SNR_PROD_W-1:0] rounded;
      gm_g7_q <= gm_g6_q;
      kg_g7_q <= msb_index(32'(gm_g6_q));
      k_g7_q  <= k_g6_q;
      if (k_g6_q == 5'd0) begin
        rounded = snr_prod_g6_q;
      end else begin
        rounded = (snr_prod_g6_q + (SNR_PROD_W'(1) << (k_g6_q - 5'd1))) >> k_g6_q;
      end
      snr_g7_q <= (rounded > SNR_PROD_W'(16'hffff)) ? 16'hffff : 16'(rounded);
    end
  end

  // g8 mantissa and shift, loaded for use
  logic [ GAIN_W-1:0] gain_next;
  logic [SHIFT_W-1:0] shift_next;

  always_comb begin
    logic signed [7:0] shift_signed;
    if (kg_g7_q >= 5'd11) begin
      gain_next = GAIN_W'(gm_g7_q >> (kg_g7_q - 5'd11));
    end else begin
      gain_next = GAIN_W'(gm_g7_q << (5'd11 - kg_g7_q));
    end
    shift_signed = 8'(k_g7_q) + 8'sd18 - 8'(kg_g7_q) - 8'(scale);
    if (shift_signed < 0) begin
      shift_next = '0;
    end else if (shift_signed > 8'sd23) begin
      shift_next = SHIFT_W'(23);
    end else begin
      shift_next = SHIFT_W'(shift_signed);
    end
    if (gm_g7_q == '0) begin
      gain_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_valid_q <= '0;
      est_calc_valid <= 1'b0;
      est_calc_gain <= '0;
      est_calc_shift <= '0;
      est_snr <= '0;
    end else if (flush) begin
      g_valid_q <= '0;
      est_calc_valid <= 1'b0;
      est_calc_gain <= '0;
      est_calc_shift <= '0;
      est_snr <= '0;
    end else if (beat_en) begin
      g_valid_q <= {g_valid_q[5:0], snap_valid_q};
      if (g_valid_q[6]) begin
        est_calc_valid <= 1'b1;
        est_calc_gain <= gain_next;
        est_calc_shift <= shift_next;
        est_snr <= snr_g7_q;
      end
    end
  end

endmodule
