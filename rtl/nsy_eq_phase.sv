module nsy_eq_phase
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            sup_phase_flush,
    input  logic                            win_phase_advance,
    input  cfe_eq_phase_t                   cfe_phase_pulse,
    input  cpe_eq_phase_t                   cpe_phase_pulse,
    input  logic          [WIN_COUNT_W-1:0] win_phase_count,
    input  logic                            win_phase_valid_m,
    input  logic                            win_phase_swap_m,
    input  logic          [  SYM_POS_W-1:0] win_phase_pos_x_m,
    input  logic          [  SYM_POS_W-1:0] win_phase_pos_y_m,
    input  logic                            win_phase_valid_t1,
    input  logic                            win_phase_dd_t1,
    input  logic                            win_phase_qpsk_t2,
    input  logic                            win_phase_track_x_e1,
    input  logic                            win_phase_track_y_e1,
    input  logic signed   [    TRACK_W-1:0] err_phase_track_x_e1,
    input  logic signed   [    TRACK_W-1:0] err_phase_track_y_e1,
    output logic                            phase_win_cfe_ok,
    output rot_t                            phase_err_x_r,
    output rot_t                            phase_err_y_r
);

  typedef struct packed {
    logic [PHASE_W-1:0] step;
    logic [PHASE_W-1:0] phase;
  } cfe_entry_t;

  localparam logic [PHASE_START_W-1:0] START_MAX = '1;
  localparam logic [PHASE_START_W-1:0] CFE_START = PHASE_START_W'(CFE_AGE);
  localparam logic [PHASE_START_W-1:0] CPE_START = PHASE_START_W'(CPE_AGE + 1);
  localparam logic [WIN_COUNT_W-1:0] CFE_LAG_BASE = WIN_COUNT_W'(CFE_AGE + 1);
  localparam logic [WIN_COUNT_W-1:0] CPE_LAG_BASE = WIN_COUNT_W'(CPE_AGE + 2);
  localparam int unsigned EXTRA_W = 7;

  cfe_entry_t [CFE_KEEP-1:0] cfe_hist_q;
  logic [CPE_KEEP-1:0][STREAMS-1:0][PHASE_W-1:0] cpe_hist_q;
  logic [WIN_COUNT_W-1:0] cfe_count_q;
  logic [WIN_COUNT_W-1:0] cpe_count_q;
  logic [PHASE_START_W-1:0] start_q;

  logic [WIN_COUNT_W-1:0] cfe_lag;
  logic [WIN_COUNT_W-1:0] cpe_lag;
  logic cpe_ok;
  logic track_load;
  cfe_entry_t cfe_pick;
  logic [STREAMS-1:0][PHASE_W-1:0] cpe_pick;

  logic [PHASE_W-1:0] ext_x_t1;
  logic [PHASE_W-1:0] ext_y_t1;
  logic swap_t1;
  logic [TRACK_W-1:0] track_x_q;
  logic [TRACK_W-1:0] track_y_q;
  logic signed [TRACK_W-1:0] drift_x_q;
  logic signed [TRACK_W-1:0] drift_y_q;
  logic [PHASE_W-1:0] theta_x_t2;
  logic [PHASE_W-1:0] theta_y_t2;

  logic [LUT_PHASE_W-1:0] index_x;
  logic [LUT_PHASE_W-1:0] index_y;
  logic [LUT_PHASE_W-1:0] point_index_x;
  logic [LUT_PHASE_W-1:0] point_index_y;
  logic signed [LUT_W-1:0] cos_x;
  logic signed [LUT_W-1:0] sin_x;
  logic signed [LUT_W-1:0] cos_y;
  logic signed [LUT_W-1:0] sin_y;
  logic signed [LUT_W-1:0] point_cos_x;
  logic signed [LUT_W-1:0] point_sin_x;
  logic signed [LUT_W-1:0] point_cos_y;
  logic signed [LUT_W-1:0] point_sin_y;

  function automatic logic [PHASE_W-1:0] extrapolate(input cfe_entry_t entry,
                                                     input logic [SYM_POS_W-1:0] pos);
    logic [EXTRA_W-1:0] symbols;
    symbols = EXTRA_W'(8 * CFE_AGE) + EXTRA_W'(pos);
    return entry.phase + PHASE_W'(entry.step * PHASE_W'(symbols));
  endfunction

  // second integrator input, the proportional step scaled down by 2^6 with rounding
  function automatic logic signed [TRACK_W-1:0] drift_step(input logic signed [TRACK_W-1:0] step);
    return (step + TRACK_W'(1 << (TRACK_FREQ_SHIFT - 1))) >>> TRACK_FREQ_SHIFT;
  endfunction

  function automatic logic [LUT_PHASE_W-1:0] lut_index(input logic [PHASE_W-1:0] theta);
    logic [PHASE_W-1:0] rounded;
    rounded = theta + PHASE_W'(PHASE_ROUND);
    return LUT_PHASE_W'(rounded >> (PHASE_W - LUT_PHASE_W));
  endfunction

  function automatic logic signed [SYM_W-1:0] point_rail(input logic signed [LUT_W-1:0] value);
    return SYM_W'(((LUT_W + 1)'(value) + (LUT_W + 1)'(1 << (POINT_SHIFT - 1))) >>> POINT_SHIFT);
  endfunction

  // pulse histories, newest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfe_hist_q  <= '0;
      cfe_count_q <= '0;
    end else if (sup_phase_flush) begin
      cfe_hist_q  <= '0;
      cfe_count_q <= '0;
    end else if (cfe_phase_pulse.valid) begin
      cfe_hist_q  <= {cfe_hist_q[CFE_KEEP-2:0], {cfe_phase_pulse.step, cfe_phase_pulse.phase}};
      cfe_count_q <= cfe_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpe_hist_q  <= '0;
      cpe_count_q <= '0;
    end else if (sup_phase_flush) begin
      cpe_hist_q  <= '0;
      cpe_count_q <= '0;
    end else if (cpe_phase_pulse.valid) begin
      cpe_hist_q  <= {cpe_hist_q[CPE_KEEP-2:0], cpe_phase_pulse.phase};
      cpe_count_q <= cpe_count_q + 1'b1;
    end
  end

  // windows looked up since the flush, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (sup_phase_flush) begin
      start_q <= '0;
    end else if (win_phase_advance && win_phase_valid_m && start_q != START_MAX) begin
      start_q <= start_q + 1'b1;
    end
  end

  // cfe pulse j-15 for window j in the cycle of beat j+3, where the window count is j+2
  assign cfe_lag = cfe_count_q + CFE_LAG_BASE - win_phase_count;
  assign phase_win_cfe_ok = (start_q >= CFE_START) && (cfe_lag < WIN_COUNT_W'(CFE_KEEP));
  assign cfe_pick = cfe_hist_q[cfe_lag[2:0]];

  // cpe pulse j-33 for window j in the cycle of beat j+4, where the window count is j+3
  assign cpe_lag = cpe_count_q + CPE_LAG_BASE - win_phase_count;
  assign cpe_ok = (start_q >= CPE_START) && (cpe_lag < WIN_COUNT_W'(CPE_KEEP));
  assign cpe_pick = cpe_hist_q[cpe_lag[2:0]];

  // NCO phase extrapolated to the output position of each row
  always_ff @(posedge clk) begin
    if (win_phase_advance && win_phase_valid_m) begin
      ext_x_t1 <= extrapolate(cfe_pick, win_phase_pos_x_m);
      ext_y_t1 <= extrapolate(cfe_pick, win_phase_pos_y_m);
      swap_t1  <= win_phase_swap_m;
    end
  end

  // residual phase per row, loaded from the causal estimate outside the DD setting and
  // adapted from the decisions of DD windows
  assign track_load = win_phase_valid_t1 && !win_phase_dd_t1 && cpe_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_x_q <= '0;
      track_y_q <= '0;
      drift_x_q <= '0;
      drift_y_q <= '0;
    end else if (sup_phase_flush) begin
      track_x_q <= '0;
      track_y_q <= '0;
      drift_x_q <= '0;
      drift_y_q <= '0;
    end else if (win_phase_advance) begin
      if (track_load) begin
        track_x_q <= {cpe_pick[swap_t1], (TRACK_W - PHASE_W)'(0)};
        track_y_q <= {cpe_pick[!swap_t1], (TRACK_W - PHASE_W)'(0)};
        drift_x_q <= '0;
        drift_y_q <= '0;
      end else begin
        if (win_phase_track_x_e1) begin
          track_x_q <= track_x_q + err_phase_track_x_e1 + drift_x_q;
          drift_x_q <= drift_x_q + drift_step(err_phase_track_x_e1);
        end
        if (win_phase_track_y_e1) begin
          track_y_q <= track_y_q + err_phase_track_y_e1 + drift_y_q;
          drift_y_q <= drift_y_q + drift_step(err_phase_track_y_e1);
        end
      end
    end
  end

  // decision phase of each row
  always_ff @(posedge clk) begin
    if (win_phase_advance && win_phase_valid_t1) begin
      theta_x_t2 <= ext_x_t1 + track_x_q[TRACK_W-1-:PHASE_W];
      theta_y_t2 <= ext_y_t1 + track_y_q[TRACK_W-1-:PHASE_W];
    end
  end

  // rotation and decision point lookups
  assign index_x = lut_index(theta_x_t2);
  assign index_y = lut_index(theta_y_t2);
  assign point_index_x = win_phase_qpsk_t2 ? index_x + LUT_PHASE_W'(DIAGONAL) : index_x;
  assign point_index_y = win_phase_qpsk_t2 ? index_y + LUT_PHASE_W'(DIAGONAL) : index_y;

  nsy_sincos u_rot_x (
      .rot_phase(index_x),
      .rot_cos  (cos_x),
      .rot_sin  (sin_x)
  );

  nsy_sincos u_rot_y (
      .rot_phase(index_y),
      .rot_cos  (cos_y),
      .rot_sin  (sin_y)
  );

  nsy_sincos u_point_x (
      .rot_phase(point_index_x),
      .rot_cos  (point_cos_x),
      .rot_sin  (point_sin_x)
  );

  nsy_sincos u_point_y (
      .rot_phase(point_index_y),
      .rot_cos  (point_cos_y),
      .rot_sin  (point_sin_y)
  );

  always_ff @(posedge clk) begin
    if (win_phase_advance) begin
      phase_err_x_r.cos <= cos_x;
      phase_err_x_r.sin <= sin_x;
      phase_err_x_r.point_re <= point_rail(point_cos_x);
      phase_err_x_r.point_im <= point_rail(point_sin_x);
      phase_err_y_r.cos <= cos_y;
      phase_err_y_r.sin <= sin_y;
      phase_err_y_r.point_re <= point_rail(point_cos_y);
      phase_err_y_r.point_im <= point_rail(point_sin_y);
    end
  end

endmodule
