module nsy_cpe_cordic #(
    parameter int unsigned IN_W = 23
) (
    input  logic                   clk,
    input  logic                   beat_en,
    input  logic signed [IN_W-1:0] vec_re,
    input  logic signed [IN_W-1:0] vec_im,
    output logic        [    15:0] vec_angle
);

  localparam int unsigned ANG_W = 16;
  localparam int unsigned ITER = 14;
  localparam int unsigned STAGES = ITER / 2;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned XY_W = 19;
  localparam int unsigned SHIFT_W = $clog2(IN_W);
  localparam logic [ANG_W-1:0] ATAN_TABLE[ITER] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  logic [IN_W-1:0] magnitude;
  logic [SHIFT_W-1:0] length;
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

  always_ff @(posedge clk) begin
    if (beat_en) begin
      re_s1 <= vec_re;
      im_s1 <= vec_im;
      shift_s1 <= (length > SHIFT_W'(NORM_W - 1)) ? length - SHIFT_W'(NORM_W - 1) : '0;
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
        z_q[0] <= ANG_W'(2 ** (ANG_W - 1));
      end else begin
        x_q[0] <= XY_W'(x0_s2);
        y_q[0] <= XY_W'(y0_s2);
        z_q[0] <= '0;
      end
      zero_q[0] <= zero_s2;
    end
  end

  // two iterations per stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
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
        z_mid = z_q[stage] + ATAN_TABLE[2*stage];
      end else begin
        x_mid = x_q[stage] - (y_q[stage] >>> (2 * stage));
        y_mid = y_q[stage] + (x_q[stage] >>> (2 * stage));
        z_mid = z_q[stage] - ATAN_TABLE[2*stage];
      end
      if (!y_mid[XY_W-1]) begin
        x_next = x_mid + (y_mid >>> (2 * stage + 1));
        y_next = y_mid - (x_mid >>> (2 * stage + 1));
        z_next = z_mid + ATAN_TABLE[2*stage+1];
      end else begin
        x_next = x_mid - (y_mid >>> (2 * stage + 1));
        y_next = y_mid + (x_mid >>> (2 * stage + 1));
        z_next = z_mid - ATAN_TABLE[2*stage+1];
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
