module nsy_fsy_rep
  import nsy_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       beat_en,
    input  logic                       qpsk,
    input  logic                       dual,
    input  logic         [ FLEN_W-1:0] frame_len,
    input  logic         [        3:0] verify_win,
    // the frame number of the tags is not needed for a report
    /* verilator lint_off UNUSEDSIGNAL */
    input  frm_side_t                  fly_rep_frm,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [STREAMS-1:0] fly_rep_bit,
    input  logic                       fly_rep_doubt,
    input  logic                       fly_rep_hold,
    input  logic                       fly_rep_degen,
    input  logic                       fly_rep_unpaired,
    input  logic                       fly_rep_reload,
    input  logic                       fly_rep_realign,
    input  logic                       out_rep_map_on,
    input  logic                       dly_rep_exchange,
    input  sym_beat_t                  out_rep_beat,
    output fsy_cpe_ref_t               fsy_cpe_ref
);

  localparam int unsigned WIDE_W = PILOT_W + 2;
  localparam int signed PILOT_MAX = 2 ** (PILOT_W - 1) - 1;
  localparam int unsigned ZONE_BEFORE = 72;
  localparam int unsigned ZONE_AFTER = 56;

  function automatic logic signed [PILOT_W-1:0] saturate(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(PILOT_MAX)) return PILOT_W'(PILOT_MAX);
    if (value < -WIDE_W'(PILOT_MAX)) return PILOT_W'(-PILOT_MAX);
    return PILOT_W'(value);
  endfunction

  // pilot lane of the beat being presented
  logic pilot_found;
  logic [2:0] pilot_lane;

  always_comb begin
    pilot_found = 1'b0;
    pilot_lane  = '0;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (fly_rep_frm.cls[i] == CLS_PILOT) begin
        pilot_found = 1'b1;
        pilot_lane  = 3'(i);
      end
    end
  end

  // a correction from a pilot in this zone could land in the span that the
  // next preamble hand-over rotates here as well
  logic in_zone;

  assign in_zone = ({1'b0, fly_rep_frm.pos} + (POS_W + 1)'(ZONE_BEFORE) >= (POS_W + 1)'(frame_len)) ||
      (fly_rep_frm.pos < POS_W'(ZONE_AFTER) + POS_W'(verify_win));

  // symbol times the conjugate of its reference
  fsy_cpe_ref_t report;

  always_comb begin
    report = '0;
    // boundary shown with the beat ahead of the marked one
    report.map = dual && dly_rep_exchange;
    report.realign = fly_rep_realign;
    report.pilot = pilot_found && !fly_rep_frm.tentative && !out_rep_beat.side.fade &&
        !out_rep_map_on && !fly_rep_doubt && !in_zone && !fly_rep_hold && !fly_rep_degen &&
        !fly_rep_unpaired && !fly_rep_reload && !fly_rep_realign;
    for (int stream = 0; stream < STREAMS; stream++) begin
      cplx_t symbol;
      logic signed [WIDE_W-1:0] value_re;
      logic signed [WIDE_W-1:0] value_im;
      symbol = (stream == 0) ? out_rep_beat.x[pilot_lane] : out_rep_beat.y[pilot_lane];
      if (qpsk) begin
        value_re = WIDE_W'(symbol.re) + WIDE_W'(symbol.im);
        value_im = WIDE_W'(symbol.im) - WIDE_W'(symbol.re);
      end else begin
        value_re = WIDE_W'(symbol.re);
        value_im = WIDE_W'(symbol.im);
      end
      if (fly_rep_bit[stream]) begin
        value_re = -value_re;
        value_im = -value_im;
      end
      if (report.pilot && (stream == 0 || dual)) begin
        report.prod[stream].present = 1'b1;
        report.prod[stream].re = saturate(value_re);
        report.prod[stream].im = saturate(value_im);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_cpe_ref <= '0;
    end else if (flush) begin
      fsy_cpe_ref <= '0;
    end else if (beat_en) begin
      fsy_cpe_ref <= report;
    end
  end

endmodule
