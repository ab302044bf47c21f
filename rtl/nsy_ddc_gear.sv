module nsy_ddc_gear
  import nsy_pkg::*;
#(
    parameter int unsigned DATA_W = 14,
    parameter int unsigned SIDE_W = TAG_W + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ddc_gear_flush,
    input  logic                         ddc_gear_accept,
    input  logic        [DEC_LOG2_W-1:0] ddc_gear_dec_log2,
    input  fade_t                        sup_gear_fade,
    input  logic                         hb_gear_valid,
    input  logic                         hb_gear_smp_valid,
    input  logic        [    SIDE_W-1:0] hb_gear_side,
    input  logic signed [    DATA_W-1:0] hb_gear_re       [STREAMS][SMP_PER_BEAT],
    input  logic signed [    DATA_W-1:0] hb_gear_im       [STREAMS][SMP_PER_BEAT],
    output logic                         gear_pol_valid,
    output smp_beat_t                    gear_pol_beat,
    output logic                         gear_sts_valid,
    output logic        [    DIDX_W-1:0] gear_sts_didx,
    output logic        [     TAG_W-1:0] gear_sts_tag,
    output logic        [          23:0] gear_sts_power
);

  localparam int unsigned FILL_POS_W = 5;
  localparam int unsigned RAILS = 4 * SMP_PER_BEAT;
  localparam int unsigned SQ_W = 2 * SMP_W - 2;
  localparam int unsigned POWER_W = 24;
  localparam int unsigned LEVEL_W = 12;
  localparam int unsigned LEVEL_ONE = 2048;
  localparam int unsigned LEVEL_MIN = 64;
  localparam int unsigned LEVEL_TARGET = 2 ** 21;
  localparam int unsigned LEVEL_ATTACK = 6;
  localparam int unsigned LEVEL_DECAY = 9;
  localparam int unsigned LEVEL_LOG2 = 11;
  localparam int unsigned SCALE_SHIFT_W = 4;
  localparam int unsigned PRODUCT_W = DATA_W + LEVEL_W + 1;
  localparam int unsigned LEVEL_LANES = SMP_PER_BEAT / 2;
  localparam int unsigned VIEWS = 2;
  localparam int unsigned VIEW_OUT = 0;
  localparam int unsigned VIEW_FIXED = 1;

  typedef logic signed [SMP_W-1:0] smp_t;

  logic [DEC_LOG2_W-1:0] dec_log2;
  logic [1:0] scale_shift;
  logic [SCALE_SHIFT_W-1:0] level_shift;
  logic [FILL_POS_W-1:0] chunk_len;

  logic scale_valid_g1_q;
  logic scale_smp_valid_g1_q;
  logic [SIDE_W-1:0] scale_side_g1_q;
  smp_t scale_re_g1_q[VIEWS][STREAMS][SMP_PER_BEAT];
  smp_t scale_im_g1_q[VIEWS][STREAMS][SMP_PER_BEAT];

  logic [FILL_POS_W-1:0] fill_pos_q;
  smp_t fill_re_q[VIEWS][STREAMS][SMP_PER_BEAT];
  smp_t fill_im_q[VIEWS][STREAMS][SMP_PER_BEAT];
  smp_t next_re[VIEWS][STREAMS][SMP_PER_BEAT];
  smp_t next_im[VIEWS][STREAMS][SMP_PER_BEAT];
  logic fill_write;
  logic fill_first;
  logic fill_last;
  logic [TAG_W-1:0] first_tag_q;
  logic first_marker_q;
  logic marker_pending_q;
  logic first_marker;
  logic chunk_load;

  smp_t out_re_q[VIEWS][STREAMS][SMP_PER_BEAT];
  smp_t out_im_q[VIEWS][STREAMS][SMP_PER_BEAT];
  logic [TAG_W-1:0] out_tag_q;
  logic [DIDX_W-1:0] out_didx_q;
  logic out_marker_q;
  logic out_fade_q;
  logic [DIDX_W-1:0] didx_count_q;
  logic out_load_q;
  logic out_pulse_q;

  logic [2:1] power_valid_q;
  logic [TAG_W-1:0] power_tag_q[3:1];
  logic [3:1] power_fade_q;
  logic [DIDX_W-1:0] power_didx_q[3:1];
  logic [SQ_W-1:0] power_sq_p1_q[VIEWS][RAILS];
  logic [SQ_W+2:0] power_sum_p2_q[VIEWS][RAILS/8];
  logic [POWER_W-1:0] power_p3_q[VIEWS];
  logic power_pulse_q;

  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] level_next;
  logic level_update_q;

  function automatic smp_t scale_sample(input logic signed [DATA_W-1:0] value,
                                        input logic [1:0] shift);
    logic signed [DATA_W:0] rounded;
    if (shift == 2'd0) begin
      rounded = (DATA_W + 1)'(value);
    end else begin
      rounded = ((DATA_W + 1)'(value) + ((DATA_W + 1)'(1) <<< (shift - 2'd1))) >>> shift;
    end
    if (rounded > $signed((DATA_W + 1)'(2 ** (SMP_W - 1) - 1))) begin
      return smp_t'(2 ** (SMP_W - 1) - 1);
    end else if (rounded < -$signed((DATA_W + 1)'(2 ** (SMP_W - 1) - 1))) begin
      return -smp_t'(2 ** (SMP_W - 1) - 1);
    end
    return rounded[SMP_W-1:0];
  endfunction

  function automatic smp_t level_sample(input logic signed [DATA_W-1:0] value,
                                        input logic [LEVEL_W-1:0] level,
                                        input logic [SCALE_SHIFT_W-1:0] shift);
    logic signed [PRODUCT_W-1:0] product;
    logic signed [PRODUCT_W-1:0] rounded;
    product = PRODUCT_W'(value) * $signed({1'b0, level});
    rounded = (product + (PRODUCT_W'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded > $signed(PRODUCT_W'(2 ** (SMP_W - 1) - 1))) begin
      return smp_t'(2 ** (SMP_W - 1) - 1);
    end else if (rounded < -$signed(PRODUCT_W'(2 ** (SMP_W - 1) - 1))) begin
      return -smp_t'(2 ** (SMP_W - 1) - 1);
    end
    return rounded[SMP_W-1:0];
  endfunction

  assign dec_log2 = (ddc_gear_dec_log2 > DEC_LOG2_W'(DEC_LOG2_MAX)) ? DEC_LOG2_W'(DEC_LOG2_MAX) : ddc_gear_dec_log2;
  assign scale_shift = 2'd3 - 2'(dec_log2 >> 1);
  assign level_shift = SCALE_SHIFT_W'(LEVEL_LOG2) + SCALE_SHIFT_W'(scale_shift);
  assign chunk_len = (dec_log2 >= DEC_LOG2_W'(4)) ? FILL_POS_W'(1) : FILL_POS_W'(SMP_PER_BEAT >> dec_log2);

  // g1, scale to the output width
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_g1_q <= 1'b0;
      scale_smp_valid_g1_q <= 1'b0;
    end else if (ddc_gear_flush) begin
      scale_valid_g1_q <= 1'b0;
      scale_smp_valid_g1_q <= 1'b0;
    end else if (ddc_gear_accept) begin
      scale_valid_g1_q <= hb_gear_valid;
      scale_smp_valid_g1_q <= hb_gear_valid && hb_gear_smp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ddc_gear_accept) begin
      scale_side_g1_q <= hb_gear_side;
      for (int stream = 0; stream < STREAMS; stream++) begin
        // lanes from 8 up carry samples only at D = 1, where the level is unity
        for (int smp = 0; smp < LEVEL_LANES; smp++) begin
          scale_re_g1_q[VIEW_OUT][stream][smp] <= level_sample(
              hb_gear_re[stream][smp], level_q, level_shift
          );
          scale_im_g1_q[VIEW_OUT][stream][smp] <= level_sample(
              hb_gear_im[stream][smp], level_q, level_shift
          );
        end
        for (int smp = LEVEL_LANES; smp < SMP_PER_BEAT; smp++) begin
          scale_re_g1_q[VIEW_OUT][stream][smp] <= scale_sample(
              hb_gear_re[stream][smp], scale_shift
          );
          scale_im_g1_q[VIEW_OUT][stream][smp] <= scale_sample(
              hb_gear_im[stream][smp], scale_shift
          );
        end
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          scale_re_g1_q[VIEW_FIXED][stream][smp] <= scale_sample(
              hb_gear_re[stream][smp], scale_shift
          );
          scale_im_g1_q[VIEW_FIXED][stream][smp] <= scale_sample(
              hb_gear_im[stream][smp], scale_shift
          );
        end
      end
    end
  end

  // g2, fill a 16-sample beat
  assign chunk_load = scale_side_g1_q[TAG_W];
  assign fill_write = ddc_gear_accept && scale_smp_valid_g1_q;
  assign fill_first = (fill_pos_q == '0);
  assign fill_last = (fill_pos_q + chunk_len) == FILL_POS_W'(SMP_PER_BEAT);
  assign first_marker = marker_pending_q || chunk_load;

  always_comb begin
    for (int view = 0; view < VIEWS; view++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        for (int idx = 0; idx < SMP_PER_BEAT; idx++) begin
          logic [FILL_POS_W-1:0] offset;
          offset = FILL_POS_W'(idx) - fill_pos_q;
          if (FILL_POS_W'(idx) >= fill_pos_q && offset < chunk_len) begin
            next_re[view][stream][idx] = scale_re_g1_q[view][stream][offset[3:0]];
            next_im[view][stream][idx] = scale_im_g1_q[view][stream][offset[3:0]];
          end else begin
            next_re[view][stream][idx] = fill_re_q[view][stream][idx];
            next_im[view][stream][idx] = fill_im_q[view][stream][idx];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pos_q <= '0;
      marker_pending_q <= 1'b0;
      didx_count_q <= '0;
      out_load_q <= 1'b0;
    end else if (ddc_gear_flush) begin
      fill_pos_q <= '0;
      marker_pending_q <= 1'b0;
      didx_count_q <= '0;
      out_load_q <= 1'b0;
    end else if (ddc_gear_accept) begin
      out_load_q <= fill_write && fill_last;
      if (fill_write && fill_first) begin
        marker_pending_q <= 1'b0;
      end else if (scale_valid_g1_q) begin
        marker_pending_q <= marker_pending_q || chunk_load;
      end
      if (fill_write) begin
        fill_pos_q <= fill_last ? '0 : fill_pos_q + chunk_len;
        if (fill_last) begin
          didx_count_q <= didx_count_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_write) begin
      fill_re_q <= next_re;
      fill_im_q <= next_im;
      if (fill_first) begin
        first_tag_q <= scale_side_g1_q[TAG_W-1:0];
        first_marker_q <= first_marker;
      end
    end
  end

  // output beat
  always_ff @(posedge clk) begin
    if (fill_write && fill_last) begin
      out_re_q <= next_re;
      out_im_q <= next_im;
      out_tag_q <= fill_first ? scale_side_g1_q[TAG_W-1:0] : first_tag_q;
      out_marker_q <= fill_first ? first_marker : first_marker_q;
      out_fade_q <= tag_in_fade(
          sup_gear_fade, fill_first ? scale_side_g1_q[TAG_W-1:0] : first_tag_q
      );
      out_didx_q <= didx_count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pulse_q <= 1'b0;
    end else if (ddc_gear_flush) begin
      out_pulse_q <= 1'b0;
    end else begin
      out_pulse_q <= fill_write && fill_last;
    end
  end

  assign gear_pol_valid = out_pulse_q;

  always_comb begin
    gear_pol_beat = '0;
    gear_pol_beat.side.fade = out_fade_q;
    gear_pol_beat.side.marker = out_marker_q;
    gear_pol_beat.side.tag = out_tag_q;
    gear_pol_beat.side.didx = out_didx_q;
    for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
      gear_pol_beat.x[smp].re = out_re_q[VIEW_OUT][0][smp];
      gear_pol_beat.x[smp].im = out_im_q[VIEW_OUT][0][smp];
      gear_pol_beat.y[smp].re = out_re_q[VIEW_OUT][1][smp];
      gear_pol_beat.y[smp].im = out_im_q[VIEW_OUT][1][smp];
    end
  end

  // output beat power before and after the limiter, advanced by input beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= '0;
    end else if (ddc_gear_flush) begin
      power_valid_q <= '0;
    end else if (ddc_gear_accept) begin
      power_valid_q <= {power_valid_q[1], out_load_q};
    end
  end

  always_ff @(posedge clk) begin
    if (ddc_gear_accept) begin
      power_tag_q[1]  <= out_tag_q;
      power_didx_q[1] <= out_didx_q;
      power_fade_q[1] <= out_fade_q;
      for (int stage = 2; stage <= 3; stage++) begin
        power_tag_q[stage]  <= power_tag_q[stage-1];
        power_didx_q[stage] <= power_didx_q[stage-1];
        power_fade_q[stage] <= power_fade_q[stage-1];
      end
      for (int view = 0; view < VIEWS; view++) begin
        for (int stream = 0; stream < STREAMS; stream++) begin
          for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
            power_sq_p1_q[view][(2*stream)*SMP_PER_BEAT+smp] <= SQ_W'(
                out_re_q[view][stream][smp] * out_re_q[view][stream][smp]
            );
            power_sq_p1_q[view][(2*stream+1)*SMP_PER_BEAT+smp] <= SQ_W'(
                out_im_q[view][stream][smp] * out_im_q[view][stream][smp]
            );
          end
        end
        for (int idx = 0; idx < RAILS / 8; idx++) begin
          logic [SQ_W+2:0] group_sum;
          group_sum = '0;
          for (int part = 0; part < 8; part++) begin
            group_sum = group_sum + (SQ_W + 3)'(power_sq_p1_q[view][8*idx+part]);
          end
          power_sum_p2_q[view][idx] <= group_sum;
        end
      end
    end
  end

  // the beat power is a status register source, so it is reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int view = 0; view < VIEWS; view++) begin
        power_p3_q[view] <= '0;
      end
    end else if (ddc_gear_accept) begin
      for (int view = 0; view < VIEWS; view++) begin
        logic [POWER_W-1:0] beat_sum;
        beat_sum = '0;
        for (int idx = 0; idx < RAILS / 8; idx++) begin
          beat_sum = beat_sum + POWER_W'(power_sum_p2_q[view][idx]);
        end
        power_p3_q[view] <= beat_sum;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_pulse_q <= 1'b0;
    end else if (ddc_gear_flush) begin
      power_pulse_q <= 1'b0;
    end else begin
      power_pulse_q <= ddc_gear_accept && power_valid_q[2];
    end
  end

  // level limiter, one update per output beat from its power
  always_comb begin
    level_next = level_q;
    if (dec_log2 == '0) begin
      level_next = LEVEL_W'(LEVEL_ONE);
    end else if (power_fade_q[3]) begin
      level_next = level_q;
    end else if (power_p3_q[VIEW_OUT] > POWER_W'(LEVEL_TARGET)) begin
      if (level_q >> LEVEL_ATTACK == '0) begin
        level_next = level_q - 1'b1;
      end else begin
        level_next = level_q - (level_q >> LEVEL_ATTACK);
      end
      if (level_next < LEVEL_W'(LEVEL_MIN)) begin
        level_next = LEVEL_W'(LEVEL_MIN);
      end
    end else if (power_p3_q[VIEW_OUT] < POWER_W'(LEVEL_TARGET)) begin
      if (level_q >> LEVEL_DECAY == '0) begin
        level_next = level_q + 1'b1;
      end else begin
        level_next = level_q + (level_q >> LEVEL_DECAY);
      end
      if (level_next > LEVEL_W'(LEVEL_ONE)) begin
        level_next = LEVEL_W'(LEVEL_ONE);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_update_q <= 1'b0;
      level_q <= LEVEL_W'(LEVEL_ONE);
    end else if (ddc_gear_flush) begin
      level_update_q <= 1'b0;
      level_q <= LEVEL_W'(LEVEL_ONE);
    end else if (ddc_gear_accept) begin
      level_update_q <= power_valid_q[2];
      if (level_update_q) begin
        level_q <= level_next;
      end
    end
  end

  assign gear_sts_valid = power_pulse_q;
  assign gear_sts_didx  = power_didx_q[3];
  assign gear_sts_tag   = power_tag_q[3];
  // the fade detector watches the power before the limiter, so the limiter can neither open nor hide a fade
  assign gear_sts_power = power_p3_q[VIEW_FIXED];

endmodule
