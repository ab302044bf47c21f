module nsy_cordic #(
    parameter int unsigned IN_W    = 40,
    parameter int unsigned ANG_W   = 18,
    parameter int unsigned ITER    = 16,
    parameter bit          COMPACT = 1'b0
) (
    input  logic                    clk,
    input  logic                    beat_en,
    input  logic signed [ IN_W-1:0] vec_re,
    input  logic signed [ IN_W-1:0] vec_im,
    output logic        [ANG_W-1:0] vec_angle
);

  localparam int unsigned STAGES = ITER / 2;
  localparam int unsigned FIRST_PAIR = COMPACT ? 1 : 0;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned XY_W = NORM_W + 3;
  localparam int unsigned SHIFT_W = $clog2(IN_W);
  localparam int unsigned TABLE_W = 32;
  localparam int unsigned TABLE_LEN = 20;
  // atan(2^-i) in turns times 2^32, rounded
  localparam logic [TABLE_W-1:0] ATAN_TURNS[TABLE_LEN] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304
  };
  localparam logic [ANG_W-1:0] HALF_TURN = ANG_W'(1) << (ANG_W - 1);

  function automatic logic [ANG_W-1:0] atan_step(input logic [4:0] index);
    return ANG_W'((ATAN_TURNS[index] + (TABLE_W'(1) << (TABLE_W - ANG_W - 1))) >> (TABLE_W - ANG_W));
  endfunction

  logic [IN_W-1:0] magnitude;
  logic [SHIFT_W-1:0] length;
  logic [SHIFT_W-1:0] shift;
  logic signed [XY_W-1:0] x_q[STAGES+1];
  logic signed [XY_W-1:0] y_q[STAGES+1];
  logic [ANG_W-1:0] z_q[STAGES+1];
  logic zero_q[STAGES+1];

  // one's complement magnitudes, ORed
  assign magnitude = $unsigned(
      vec_re[IN_W-1] ? ~vec_re : vec_re
  ) | $unsigned(
      vec_im[IN_W-1] ? ~vec_im : vec_im
  );

  always_comb begin
    length = '0;
    for (int unsigned bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (magnitude[bit_index]) length = SHIFT_W'(bit_index + 32'd1);
    end
  end

  assign shift = (length > SHIFT_W'(NORM_W - 1)) ? length - SHIFT_W'(NORM_W - 1) : '0;

  if (!COMPACT) begin : g_front
    logic signed [IN_W-1:0] re_s1;
    logic signed [IN_W-1:0] im_s1;
    logic [SHIFT_W-1:0] shift_s1;
    logic zero_s1;
    // the shift leaves 16 significant bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [IN_W-1:0] shifted_re;
    logic signed [IN_W-1:0] shifted_im;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [NORM_W-1:0] x0_s2;
    logic signed [NORM_W-1:0] y0_s2;
    logic zero_s2;

    always_ff @(posedge clk) begin
      if (beat_en) begin
        re_s1 <= vec_re;
        im_s1 <= vec_im;
        shift_s1 <= shift;
        zero_s1 <= (vec_re == '0) && (vec_im == '0);
      end
    end

    // normalize to 16 bits
    assign shifted_re = re_s1 >>> shift_s1;
    assign shifted_im = im_s1 >>> shift_s1;

    always_ff @(posedge clk) begin
      if (beat_en) begin
        x0_s2   <= $signed(shifted_re[NORM_W-1:0]);
        y0_s2   <= $signed(shifted_im[NORM_W-1:0]);
        zero_s2 <= zero_s1;
      end
    end

    // right half plane
    always_ff @(posedge clk) begin
      if (beat_en) begin
        if (x0_s2 < 0) begin
          x_q[0] <= -XY_W'(x0_s2);
          y_q[0] <= -XY_W'(y0_s2);
          z_q[0] <= HALF_TURN;
        end else begin
          x_q[0] <= XY_W'(x0_s2);
          y_q[0] <= XY_W'(y0_s2);
          z_q[0] <= '0;
        end
        zero_q[0] <= zero_s2;
      end
    end
  end else begin : g_front
    // the shift leaves 16 significant bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [IN_W-1:0] shifted_re;
    logic signed [IN_W-1:0] shifted_im;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [NORM_W-1:0] x0_s1;
    logic signed [NORM_W-1:0] y0_s1;
    logic zero_s1;
    logic negate;
    logic toward;
    logic signed [XY_W-1:0] x_flip;
    logic signed [XY_W-1:0] y_flip;
    logic signed [XY_W-1:0] x_first;
    logic signed [XY_W-1:0] y_first;
    logic [ANG_W-1:0] z_first;
    logic signed [XY_W-1:0] x_second;
    logic signed [XY_W-1:0] y_second;
    logic [ANG_W-1:0] z_second;

    // normalize to 16 bits in the search stage
    assign shifted_re = vec_re >>> shift;
    assign shifted_im = vec_im >>> shift;

    always_ff @(posedge clk) begin
      if (beat_en) begin
        x0_s1   <= $signed(shifted_re[NORM_W-1:0]);
        y0_s1   <= $signed(shifted_im[NORM_W-1:0]);
        zero_s1 <= (vec_re == '0) && (vec_im == '0);
      end
    end

    // Right half plane folded into iteration 0: a negated operand is taken
    // inverted and its +1 joins the add, so the stage holds two adder levels.
    assign negate = x0_s1[NORM_W-1];
    assign x_flip = negate ? ~XY_W'(x0_s1) : XY_W'(x0_s1);
    assign y_flip = negate ? ~XY_W'(y0_s1) : XY_W'(y0_s1);
    assign toward = negate ? (y0_s1[NORM_W-1] || (y0_s1 == '0)) : !y0_s1[NORM_W-1];

    always_comb begin
      if (toward) begin
        x_first = x_flip + y_flip + XY_W'({negate, 1'b0});
        y_first = y_flip - x_flip;
        z_first = (negate ? HALF_TURN : '0) + atan_step(5'd0);
      end else begin
        x_first = x_flip - y_flip;
        y_first = y_flip + x_flip + XY_W'({negate, 1'b0});
        z_first = (negate ? HALF_TURN : '0) - atan_step(5'd0);
      end
      if (!y_first[XY_W-1]) begin
        x_second = x_first + (y_first >>> 1);
        y_second = y_first - (x_first >>> 1);
        z_second = z_first + atan_step(5'd1);
      end else begin
        x_second = x_first - (y_first >>> 1);
        y_second = y_first + (x_first >>> 1);
        z_second = z_first - atan_step(5'd1);
      end
    end

    always_ff @(posedge clk) begin
      if (beat_en) begin
        x_q[1] <= x_second;
        y_q[1] <= y_second;
        z_q[1] <= z_second;
        zero_q[1] <= zero_s1;
      end
    end
  end

  // two iterations per stage
  for (genvar stage = FIRST_PAIR; stage < STAGES; stage++) begin : g_stage
    logic signed [XY_W-1:0] x_mid;
    logic signed [XY_W-1:0] y_mid;
    logic [ANG_W-1:0] z_mid;
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic [ANG_W-1:0] z_next;

    always_comb begin
      if (!y_q[stage][XY_W-1]) begin
        x_mid = x_q[stage] + (y_q[stage] >>> (2 * stage));
        y_mid = y_q[stage] - (x_q[stage] >>> (2 * stage));
        z_mid = z_q[stage] + atan_step(5'(2 * stage));
      end else begin
        x_mid = x_q[stage] - (y_q[stage] >>> (2 * stage));
        y_mid = y_q[stage] + (x_q[stage] >>> (2 * stage));
        z_mid = z_q[stage] - atan_step(5'(2 * stage));
      end
      if (!y_mid[XY_W-1]) begin
        x_next = x_mid + (y_mid >>> (2 * stage + 1));
        y_next = y_mid - (x_mid >>> (2 * stage + 1));
        z_next = z_mid + atan_step(5'(2 * stage + 1));
      end else begin
        x_next = x_mid - (y_mid >>> (2 * stage + 1));
        y_next = y_mid + (x_mid >>> (2 * stage + 1));
        z_next = z_mid - atan_step(5'(2 * stage + 1));
      end
    end

    always_ff @(posedge clk) begin
      if (beat_en) begin
        x_q[stage+1] <= x_next;
        y_q[stage+1] <= y_next;
        z_q[stage+1] <= z_next;
        zero_q[stage+1] <= zero_q[stage];
      end
    end
  end

  assign vec_angle = zero_q[STAGES] ? '0 : z_q[STAGES];

endmodule
