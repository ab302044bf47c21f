module nsy_eq_disp
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     sup_disp_flush,
    input  logic                     win_disp_advance,
    input  logic                     win_disp_sample_e1,
    input  logic                     win_disp_dp_e1,
    input  logic signed [ MOD_W-1:0] err_disp_x_e1,
    input  logic signed [ MOD_W-1:0] err_disp_y_e1,
    output logic        [DISP_W-1:0] disp_sup_dispersion,
    output logic                     disp_sup_valid
);

  localparam int unsigned SQUARE_W = 2 * MOD_W;
  localparam logic [DISP_W-1:0] DISP_MAX = '1;
  localparam logic [DISP_COUNT_W-1:0] COUNT_FULL = DISP_COUNT_W'(256);

  logic sample_p1;
  logic dp_p1;
  logic sample_p2;
  logic [DISP_W-1:0] power_x_p1;
  logic [DISP_W-1:0] power_y_p1;
  logic [DISP_W-1:0] power_p2;
  logic [DISP_STATE_W-1:0] state_q;
  logic [DISP_COUNT_W-1:0] count_q;

  // min(rnd(d*d, 8), 65535)
  function automatic logic [DISP_W-1:0] square_power(input logic signed [MOD_W-1:0] modulus);
    logic signed [SQUARE_W-1:0] extended;
    logic [SQUARE_W-1:0] square;
    extended = SQUARE_W'(modulus);
    square   = SQUARE_W'(extended * extended) + SQUARE_W'(1 << (DISP_SQ_SHIFT - 1));
    square   = square >> DISP_SQ_SHIFT;
    if (square > SQUARE_W'(DISP_MAX)) return DISP_MAX;
    return square[DISP_W-1:0];
  endfunction

  function automatic logic [DISP_W-1:0] row_mean(input logic [DISP_W-1:0] power_x,
                                                 input logic [DISP_W-1:0] power_y);
    logic [DISP_W:0] sum;
    sum = (DISP_W + 1)'(power_x) + (DISP_W + 1)'(power_y) + (DISP_W + 1)'(1);
    return DISP_W'(sum >> 1);
  endfunction

  function automatic logic [DISP_STATE_W-1:0] smooth(input logic [DISP_STATE_W-1:0] state,
                                                     input logic [DISP_W-1:0] power);
    logic [DISP_STATE_W-1:0] leak;
    leak = (state + DISP_STATE_W'(1 << (DISP_SHIFT - 1))) >> DISP_SHIFT;
    return state - leak + DISP_STATE_W'(power);
  endfunction

  // sample flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_p1 <= 1'b0;
      dp_p1 <= 1'b0;
      sample_p2 <= 1'b0;
    end else if (sup_disp_flush) begin
      sample_p1 <= 1'b0;
      dp_p1 <= 1'b0;
      sample_p2 <= 1'b0;
    end else if (win_disp_advance) begin
      sample_p1 <= win_disp_sample_e1;
      dp_p1 <= win_disp_dp_e1;
      sample_p2 <= sample_p1;
    end
  end

  // squared modulus error per row
  always_ff @(posedge clk) begin
    if (win_disp_advance && win_disp_sample_e1) begin
      power_x_p1 <= square_power(err_disp_x_e1);
    end
  end

  always_ff @(posedge clk) begin
    if (win_disp_advance && win_disp_sample_e1 && win_disp_dp_e1) begin
      power_y_p1 <= square_power(err_disp_y_e1);
    end
  end

  always_ff @(posedge clk) begin
    if (win_disp_advance && sample_p1) begin
      power_p2 <= dp_p1 ? row_mean(power_x_p1, power_y_p1) : power_x_p1;
    end
  end

  // smoothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      count_q <= '0;
    end else if (sup_disp_flush) begin
      state_q <= '0;
      count_q <= '0;
    end else if (win_disp_advance && sample_p2) begin
      state_q <= smooth(state_q, power_p2);
      if (count_q != COUNT_FULL) count_q <= count_q + 1'b1;
    end
  end

  assign disp_sup_dispersion = state_q[DISP_STATE_W-1:DISP_SHIFT];
  assign disp_sup_valid = (count_q == COUNT_FULL);

endmodule
