module nsy_llr_calc
  import nsy_pkg::*;
#(
    localparam int unsigned RAILS = 4 * SYM_PER_BEAT,
    localparam int unsigned SQ_W = 2 * SYM_W - 1,
    localparam int unsigned GAIN_W = 12,
    localparam int unsigned SHIFT_W = 5
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               flush,
    input  logic                                               beat_en,
    input  logic                                               qpsk,
    input  logic                                               dual,
    input  logic                                               in_valid_l0,
    input  frm_beat_t                                          in_beat_l0,
    input  logic                                               est_calc_valid,
    input  logic      [      GAIN_W-1:0]                       est_calc_gain,
    input  logic      [     SHIFT_W-1:0]                       est_calc_shift,
    output logic                                               calc_est_qualify_l1,
    output logic      [       RAILS-1:0]                       calc_est_rail_on_l1,
    output logic      [       RAILS-1:0][SYM_W-1:0]            calc_est_abs_l1,
    output logic      [       RAILS-1:0][ SQ_W-1:0]            calc_est_sq_l1,
    output logic                                               calc_frame_valid_l2,
    output frm_side_t                                          calc_frame_side_l2,
    output logic      [SYM_PER_BEAT-1:0][      3:0][LLR_W-1:0] calc_frame_llr_l2,
    output logic      [SYM_PER_BEAT-1:0]                       calc_frame_forced_l2
);

  localparam int unsigned PROD_W = SYM_W + GAIN_W;
  localparam logic signed [LLR_W-1:0] LLR_MAX = LLR_W'((1 << (LLR_W - 1)) - 1);

  // rails of a lane in bit-stream order: x re, x im, y re, y im
  logic [3:0] rail_on;
  assign rail_on = {dual && qpsk, dual, qpsk, 1'b1};

  function automatic logic signed [SYM_W-1:0] rail_value(input cplx_t x, input cplx_t y,
                                                         input int rail);
    unique case (rail)
      0: return x.re;
      1: return x.im;
      2: return y.re;
      default: return y.im;
    endcase
  endfunction

  // l1 products and statistics
  logic valid_l1_q;
  frm_side_t side_l1_q;
  logic signed [SYM_PER_BEAT-1:0][3:0][PROD_W-1:0] prod_l1_q;
  logic [SYM_PER_BEAT-1:0][3:0] zero_l1_q;
  logic [SYM_PER_BEAT-1:0][3:0] negative_l1_q;
  logic [SYM_PER_BEAT-1:0] forced_l1_q;
  logic [SHIFT_W-1:0] shift_l1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l1_q <= 1'b0;
      calc_est_qualify_l1 <= 1'b0;
    end else if (flush) begin
      valid_l1_q <= 1'b0;
      calc_est_qualify_l1 <= 1'b0;
    end else if (beat_en) begin
      valid_l1_q <= in_valid_l0;
      calc_est_qualify_l1 <= in_valid_l0 && !in_beat_l0.sym.side.fade &&
          (in_beat_l0.sym.side.erase == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      side_l1_q  <= in_beat_l0.frm;
      shift_l1_q <= est_calc_shift;
      for (int i = 0; i < SYM_PER_BEAT; i++) begin
        forced_l1_q[i] <= in_beat_l0.sym.side.erase[i] || in_beat_l0.sym.side.fade ||
            !est_calc_valid;
        for (int r = 0; r < 4; r++) begin
          logic signed [SYM_W-1:0] value;
          value = rail_value(in_beat_l0.sym.x[i], in_beat_l0.sym.y[i], r);
          prod_l1_q[i][r] <= PROD_W'(value) * $signed({1'b0, est_calc_gain});
          zero_l1_q[i][r] <= (value == '0);
          negative_l1_q[i][r] <= value[SYM_W-1];
          calc_est_rail_on_l1[4*i+r] <= rail_on[r];
          calc_est_abs_l1[4*i+r] <= value[SYM_W-1] ? SYM_W'(-value) : SYM_W'(value);
          calc_est_sq_l1[4*i+r] <= SQ_W'(value * value);
        end
      end
    end
  end

  // l2 rounding, saturation and lane groups
  function automatic logic [LLR_W-1:0] scale_llr(input logic signed [PROD_W-1:0] prod,
                                                 input logic zero, input logic negative,
                                                 input logic [SHIFT_W-1:0] shift);
    logic signed [PROD_W+1:0] wide;
    logic signed [PROD_W+1:0] rounded;
    if (shift == '0) begin
      if (zero) return '0;
      return negative ? -LLR_MAX : LLR_MAX;
    end
    wide = (PROD_W + 2)'(prod);
    rounded = (wide + ((PROD_W + 2)'(1) <<< (shift - SHIFT_W'(1)))) >>> shift;
    if (rounded > (PROD_W + 2)'(LLR_MAX)) return LLR_MAX;
    if (rounded < -(PROD_W + 2)'(LLR_MAX)) return -LLR_MAX;
    return LLR_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_frame_valid_l2 <= 1'b0;
    end else if (flush) begin
      calc_frame_valid_l2 <= 1'b0;
    end else if (beat_en) begin
      calc_frame_valid_l2 <= valid_l1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      calc_frame_side_l2   <= side_l1_q;
      calc_frame_forced_l2 <= forced_l1_q;
      for (int i = 0; i < SYM_PER_BEAT; i++) begin
        logic [3:0][LLR_W-1:0] rail_llr;
        for (int r = 0; r < 4; r++) begin
          rail_llr[r] = forced_l1_q[i] ? '0 :
              scale_llr(prod_l1_q[i][r], zero_l1_q[i][r], negative_l1_q[i][r], shift_l1_q);
        end
        calc_frame_llr_l2[i][0] <= rail_llr[0];
        calc_frame_llr_l2[i][1] <= (qpsk || !dual) ? rail_llr[1] : rail_llr[2];
        calc_frame_llr_l2[i][2] <= rail_llr[2];
        calc_frame_llr_l2[i][3] <= rail_llr[3];
      end
    end
  end

endmodule
