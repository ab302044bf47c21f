module nsy_fsy_out
  import nsy_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  logic                                beat_en,
    input  logic                                out_en,
    input  sym_beat_t                           dly_out_beat,
    input  logic                                dly_out_exchange,
    input  logic                                dly_out_reload,
    input  frm_side_t                           fly_out_frm,
    input  logic                                fly_out_realign,
    input  logic                                fly_out_rot_on,
    input  logic                                fly_out_keep_erased,
    input  logic        [     STREAMS-1:0][1:0] fly_out_rot_quadrant,
    input  logic                                fly_out_map_on,
    input  logic                                fly_out_map_start,
    input  logic                                fly_out_map_swap,
    input  logic signed [             2:0]      fly_out_map_offset,
    output logic                                out_join_fade,
    output cplx_t       [SYM_PER_BEAT-1:0]      out_join_x,
    output cplx_t                               out_join_prev_x,
    output sym_beat_t                           out_rep_beat,
    output logic                                out_rep_map_on,
    output logic                                fsy_llr_valid,
    output frm_beat_t                           fsy_llr_beat
);

  localparam logic signed [SYM_W-1:0] SYM_MAX = SYM_W'((1 << (SYM_W - 1)) - 1);

  sym_beat_t join_q;
  sym_beat_t join_prev_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      join_q <= dly_out_beat;
      join_prev_q <= join_q;
    end
  end

  // exchange and reload marks of the joined beat
  logic join_exchange_q;
  logic join_reload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_exchange_q <= 1'b0;
      join_reload_q   <= 1'b0;
    end else if (flush) begin
      join_exchange_q <= 1'b0;
      join_reload_q   <= 1'b0;
    end else if (beat_en) begin
      join_exchange_q <= dly_out_exchange;
      join_reload_q   <= dly_out_reload;
    end
  end

  // A quadrant correction leaves the erase bits of nsy_cpe from a reload mark on, because
  // there nsy_cpe erased the streams for the reload and ignores the hand-over.
  logic rot_marked_q;
  logic rot_marked;

  assign rot_marked = fly_out_rot_on && (rot_marked_q || join_reload_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_marked_q <= 1'b0;
    end else if (flush) begin
      rot_marked_q <= 1'b0;
    end else if (beat_en) begin
      rot_marked_q <= rot_marked;
    end
  end

  // undo an exchange only up to its marked beat, where nsy_eq takes over
  logic map_cut_q;
  logic map_cut_seen;
  logic map_cut_now;
  logic map_on;

  assign map_cut_seen = map_cut_q && !fly_out_map_start;
  assign map_cut_now = fly_out_map_on && fly_out_map_swap && join_exchange_q;
  assign map_on = fly_out_map_on && !map_cut_seen && !map_cut_now;
  assign out_rep_map_on = map_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_cut_q <= 1'b0;
    end else if (flush) begin
      map_cut_q <= 1'b0;
    end else if (beat_en) begin
      map_cut_q <= fly_out_map_on && (map_cut_seen || map_cut_now);
    end
  end

  // erase the beats already past nsy_cpe
  logic [3:0] realign_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_left_q <= '0;
    end else if (flush) begin
      realign_left_q <= '0;
    end else if (beat_en) begin
      if (fly_out_realign) begin
        realign_left_q <= 4'd9;
      end else if (realign_left_q != '0) begin
        realign_left_q <= realign_left_q - 4'd1;
      end
    end
  end

  assign out_join_fade = join_q.side.fade;
  assign out_join_x = join_q.x;
  assign out_join_prev_x = join_prev_q.x[SYM_PER_BEAT-1];
  assign out_rep_beat = join_q;

  function automatic logic signed [SYM_W-1:0] negate(input logic signed [SYM_W-1:0] value);
    return (value == -SYM_MAX - 1) ? SYM_MAX : -value;
  endfunction

  function automatic cplx_t rotate(input cplx_t value, input logic [1:0] quadrant);
    cplx_t result;
    unique case (quadrant)
      2'd1: begin
        result.re = value.im;
        result.im = negate(value.re);
      end
      2'd2: begin
        result.re = negate(value.re);
        result.im = negate(value.im);
      end
      2'd3: begin
        result.re = negate(value.im);
        result.im = value.re;
      end
      default: result = value;
    endcase
    return result;
  endfunction

  // stream map and quadrant correction
  sym_beat_t corrected;

  always_comb begin
    logic [1:0] delay;
    logic source_y;
    logic [SYM_PER_BEAT-1:0] erase_x;
    logic [SYM_PER_BEAT-1:0] erase_y;
    cplx_t value;
    corrected = join_q;
    erase_x   = join_q.side.erase;
    erase_y   = join_q.side.erase;
    for (int t = 0; t < STREAMS; t++) begin
      source_y = map_on ? (fly_out_map_swap ? (t == 0) : (t == 1)) : (t == 1);
      if (!map_on) begin
        delay = 2'd0;
      end else if (t == 0) begin
        delay = (fly_out_map_offset > 0) ? 2'(fly_out_map_offset) : 2'd0;
      end else begin
        delay = (fly_out_map_offset < 0) ? 2'(-fly_out_map_offset) : 2'd0;
      end
      for (int i = 0; i < SYM_PER_BEAT; i++) begin
        logic erase_bit;
        if (i >= int'(delay)) begin
          value = source_y ? join_q.y[i-int'(delay)] : join_q.x[i-int'(delay)];
          erase_bit = join_q.side.erase[i-int'(delay)];
        end else begin
          value = source_y ? join_prev_q.y[SYM_PER_BEAT+i-int'(delay)] :
              join_prev_q.x[SYM_PER_BEAT+i-int'(delay)];
          erase_bit = join_prev_q.side.erase[SYM_PER_BEAT+i-int'(delay)];
        end
        if (fly_out_rot_on) begin
          value = rotate(value, fly_out_rot_quadrant[source_y]);
        end
        if (t == 0) begin
          corrected.x[i] = value;
          erase_x[i] = erase_bit;
        end else begin
          corrected.y[i] = value;
          erase_y[i] = erase_bit;
        end
      end
    end
    corrected.side.erase = erase_x | erase_y;
    if (realign_left_q != '0) begin
      corrected.side.erase = '1;
    end

    // symbols corrected here were left unresolved upstream
    if (fly_out_rot_on && !rot_marked) begin
      corrected.side.erase = '0;
    end
    if (fly_out_keep_erased) begin
      corrected.side.erase = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_llr_valid <= 1'b0;
    end else if (flush) begin
      fsy_llr_valid <= 1'b0;
    end else begin
      fsy_llr_valid <= beat_en && out_en;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      fsy_llr_beat.sym <= corrected;
      fsy_llr_beat.frm <= fly_out_frm;
    end
  end

endmodule
