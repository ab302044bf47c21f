module nsy_eq_degen
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  sup_degen_flush,
    input  logic  win_degen_advance,
    input  logic  win_degen_load,
    input  logic  sup_degen_cma,
    input  logic  win_degen_use_r,
    input  logic  win_degen_sample_e1,
    input  cplx_t sym_degen_x_r,
    input  cplx_t sym_degen_x_before_r,
    input  cplx_t sym_degen_y_r,
    input  cplx_t sym_degen_y_before_r,
    output logic  degen_tap_reload
);

  localparam int unsigned LAGS = 3;
  localparam int unsigned MAG_W = DEGEN_STATE_W + 1;

  typedef struct packed {
    logic signed [DEGEN_PROD_W-1:0] im;
    logic signed [DEGEN_PROD_W-1:0] re;
  } cross_t;

  typedef struct packed {
    logic signed [DEGEN_STATE_W-1:0] im;
    logic signed [DEGEN_STATE_W-1:0] re;
  } cross_state_t;

  cross_t [LAGS-1:0] cross_e1;
  cross_state_t [LAGS-1:0] state_q;
  logic [LAGS-1:0] state_over;
  logic degen_hit;
  logic reload_q;

  // a * conj(b)
  function automatic cross_t cross_of(input cplx_t a, input cplx_t b);
    cross_t result;
    result.re = DEGEN_PROD_W'(a.re) * DEGEN_PROD_W'(b.re) + DEGEN_PROD_W'(a.im) * DEGEN_PROD_W'(b.im);
    result.im = DEGEN_PROD_W'(a.im) * DEGEN_PROD_W'(b.re) - DEGEN_PROD_W'(a.re) * DEGEN_PROD_W'(b.im);
    return result;
  endfunction

  function automatic logic signed [DEGEN_STATE_W-1:0] leak(
      input logic signed [DEGEN_STATE_W-1:0] state, input logic signed [DEGEN_PROD_W-1:0] sample);
    logic signed [DEGEN_STATE_W-1:0] rounded;
    rounded = (state + DEGEN_STATE_W'(1 << (DEGEN_LEAK_SHIFT - 1))) >>> DEGEN_LEAK_SHIFT;
    return state - rounded + DEGEN_STATE_W'(sample);
  endfunction

  function automatic logic over_limit(input cross_state_t state);
    logic [MAG_W-1:0] mag_re;
    logic [MAG_W-1:0] mag_im;
    mag_re = state.re[DEGEN_STATE_W-1] ? MAG_W'(-state.re) : MAG_W'(state.re);
    mag_im = state.im[DEGEN_STATE_W-1] ? MAG_W'(-state.im) : MAG_W'(state.im);
    return (mag_re + mag_im) >= MAG_W'(DEGEN_LIMIT);
  endfunction

  // cross products at lags 0, -1 and +1
  always_ff @(posedge clk) begin
    if (win_degen_advance && win_degen_use_r) begin
      cross_e1[0] <= cross_of(sym_degen_x_r, sym_degen_y_r);
      cross_e1[1] <= cross_of(sym_degen_x_r, sym_degen_y_before_r);
      cross_e1[2] <= cross_of(sym_degen_x_before_r, sym_degen_y_r);
    end
  end

  always_comb begin
    for (int k = 0; k < LAGS; k++) begin
      state_over[k] = over_limit(state_q[k]);
    end
  end

  assign degen_hit = |state_over;

  // a hit clears the states and reloads the Y row with the next beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= '0;
      reload_q <= 1'b0;
    end else if (sup_degen_flush) begin
      state_q  <= '0;
      reload_q <= 1'b0;
    end else if (win_degen_advance && (win_degen_load || !sup_degen_cma)) begin
      state_q  <= '0;
      reload_q <= 1'b0;
    end else if (win_degen_advance) begin
      reload_q <= degen_hit;
      if (degen_hit) begin
        state_q <= '0;
      end else if (win_degen_sample_e1) begin
        for (int k = 0; k < LAGS; k++) begin
          state_q[k].re <= leak(state_q[k].re, cross_e1[k].re);
          state_q[k].im <= leak(state_q[k].im, cross_e1[k].im);
        end
      end
    end
  end

  // a noted reload lapses if CMA has ended before it applies
  assign degen_tap_reload = reload_q && sup_degen_cma;

endmodule
