module nsy_eq_map
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sup_map_flush,
    input  eq_map_t                      fsy_map_request,
    input  logic                         win_map_advance,
    input  logic                         win_map_valid_r,
    input  logic                         win_map_dp_r,
    input  sym_side_t                    win_map_side_r,
    output map_t                         map_win_map,
    output logic                         map_win_change,
    input  cplx_t     [SYM_PER_BEAT-1:0] sym_map_x_r,
    input  cplx_t     [SYM_PER_BEAT-1:0] sym_map_y_r,
    output logic                         map_cfe_valid,
    output sym_beat_t                    map_cfe_beat,
    output logic                         map_cfe_exchange
);

  localparam int unsigned KEEP = 3;
  localparam int unsigned EXT_LEN = KEEP + SYM_PER_BEAT;

  localparam int unsigned LOOK_BACK = 3;
  localparam int unsigned LEAD = LOOK_BACK + 2;
  localparam int unsigned WAIT_W = $clog2(LEAD + 1);

  map_t map_q;
  map_t map_pend_q;
  map_t map_use;
  logic request_q;
  logic request_rise;
  logic [LOOK_BACK-1:0] accept_hist_q;
  logic pend_q;
  logic [WAIT_W-1:0] pend_wait_q;
  logic [WAIT_W-1:0] wait_init;
  logic apply_now;
  cplx_t [KEEP-1:0] hist_a_q;
  cplx_t [KEEP-1:0] hist_b_q;
  cplx_t [SYM_PER_BEAT-1:0] raw_b;
  cplx_t [EXT_LEN-1:0] ext_a;
  cplx_t [EXT_LEN-1:0] ext_b;
  sym_beat_t beat_next;
  logic swap_next;
  logic swap_last_q;

  // A request rising in cycle t applies from the fifth beat accepted after cycle
  // t-4. nsy_fsy sees the valid stream three cycles after this unit, so the
  // switching beat is fixed in its beats whatever the beat rate.
  assign request_rise = fsy_map_request.valid && !request_q;
  assign wait_init = WAIT_W'(LEAD) - WAIT_W'($countones(accept_hist_q)) - WAIT_W'(win_map_advance);
  assign apply_now = pend_q && (pend_wait_q == WAIT_W'(1));
  assign map_use = apply_now ? map_pend_q : map_q;
  assign map_win_map = map_q;
  assign map_win_change = win_map_advance && apply_now && (map_pend_q != map_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      accept_hist_q <= '0;
      pend_q <= 1'b0;
      pend_wait_q <= '0;
      map_pend_q <= '0;
      map_q <= '0;
    end else if (sup_map_flush) begin
      request_q <= fsy_map_request.valid;
      accept_hist_q <= '0;
      pend_q <= 1'b0;
      pend_wait_q <= '0;
      map_pend_q <= '0;
      map_q <= '0;
    end else begin
      request_q <= fsy_map_request.valid;
      accept_hist_q <= {accept_hist_q[LOOK_BACK-2:0], win_map_advance};
      if (win_map_advance && apply_now) map_q <= map_pend_q;
      if (request_rise) begin
        pend_q <= 1'b1;
        pend_wait_q <= wait_init;
        map_pend_q.swap <= fsy_map_request.swap;
        map_pend_q.delay_x <= fsy_map_request.delay_x;
        map_pend_q.delay_y <= fsy_map_request.delay_y;
      end else if (win_map_advance && pend_q) begin
        if (apply_now) pend_q <= 1'b0;
        pend_wait_q <= pend_wait_q - 1'b1;
      end
    end
  end

  // raw streams with three symbols of history
  assign raw_b = win_map_dp_r ? sym_map_y_r : '0;
  assign ext_a = {sym_map_x_r, hist_a_q};
  assign ext_b = {raw_b, hist_b_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_a_q <= '0;
      hist_b_q <= '0;
    end else if (sup_map_flush) begin
      hist_a_q <= '0;
      hist_b_q <= '0;
    end else if (win_map_advance && win_map_valid_r) begin
      hist_a_q <= sym_map_x_r[SYM_PER_BEAT-1-:KEEP];
      hist_b_q <= raw_b[SYM_PER_BEAT-1-:KEEP];
    end
  end

  // exchange and delay
  function automatic cplx_t [SYM_PER_BEAT-1:0] delay_stream(input cplx_t [EXT_LEN-1:0] ext,
                                                            input logic [1:0] delay);
    cplx_t [SYM_PER_BEAT-1:0] stream;
    for (int k = 0; k < SYM_PER_BEAT; k++) begin
      stream[k] = ext[k+KEEP-int'(delay)];
    end
    return stream;
  endfunction

  always_comb begin
    beat_next.side = win_map_side_r;
    if (!win_map_dp_r) begin
      beat_next.x = sym_map_x_r;
      beat_next.y = '0;
    end else if (map_use.swap) begin
      beat_next.x = delay_stream(ext_b, map_use.delay_x);
      beat_next.y = delay_stream(ext_a, map_use.delay_y);
    end else begin
      beat_next.x = delay_stream(ext_a, map_use.delay_x);
      beat_next.y = delay_stream(ext_b, map_use.delay_y);
    end
  end

  // exchange mark against the previous output beat
  assign swap_next = win_map_dp_r && map_use.swap;

  // output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_cfe_valid <= 1'b0;
      map_cfe_exchange <= 1'b0;
      swap_last_q <= 1'b0;
    end else if (sup_map_flush) begin
      map_cfe_valid <= 1'b0;
      map_cfe_exchange <= 1'b0;
      swap_last_q <= 1'b0;
    end else begin
      map_cfe_valid <= win_map_advance && win_map_valid_r;
      if (win_map_advance && win_map_valid_r) begin
        map_cfe_exchange <= swap_next != swap_last_q;
        swap_last_q <= swap_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_map_advance && win_map_valid_r) begin
      map_cfe_beat <= beat_next;
    end
  end

endmodule
