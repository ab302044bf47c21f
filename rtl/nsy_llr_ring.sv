module nsy_llr_ring
  import nsy_pkg::*;
#(
    localparam int unsigned RING = 8,
    localparam int unsigned RING_PTR_W = 4,
    localparam int unsigned FIFO_PTR_W = 10,
    localparam int unsigned PAD_W = 9,
    localparam int unsigned WORD_W = AXIS_DATA_W + FNUM_W + PAD_W + 3,
    localparam int unsigned BANKS = 4,
    localparam int unsigned BANK_ADDR_W = FIFO_PTR_W - 3
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     flush,
    input  logic                                     beat_en,
    input  logic [       NCW_W-1:0]                  n_cw,
    input  logic [      FLEN_W-1:0]                  frame_len,
    input  logic                                     pilots_on,
    input  logic [      PSPC_W-1:0]                  pilot_spacing,
    input  logic [             1:0]                  bits_log2,
    input  logic                                     frame_place_valid_l3,
    input  logic                                     frame_place_close_before_l3,
    input  logic                                     frame_place_discard_before_l3,
    input  logic                                     frame_place_start_l3,
    input  logic                                     frame_place_close_after_l3,
    input  logic [             6:0]                  frame_place_zeros_l3,
    input  logic [             5:0]                  frame_place_count_l3,
    input  logic [      FNUM_W-1:0]                  frame_place_fnum_l3,
    input  logic [LLR_PER_BEAT-1:0][      LLR_W-1:0] frame_place_llr_l3,
    input  logic [LLR_PER_BEAT-1:0]                  frame_place_forced_l3,
    input  logic [             5:0]                  frame_place_discard_l3,
    input  logic [  FIFO_PTR_W-1:0]                  fifo_ring_rd_next,
    output logic [       BANKS-1:0]                  ring_fifo_wr_en,
    output logic [       BANKS-1:0][BANK_ADDR_W-1:0] ring_fifo_wr_addr,
    output logic [       BANKS-1:0][     WORD_W-1:0] ring_fifo_wr_data,
    output logic [  FIFO_PTR_W-1:0]                  ring_fifo_commit,
    output logic [            31:0]                  ring_drop_count,
    output logic [            31:0]                  ring_discard_count,
    output logic [            31:0]                  ring_cw_count
);

  localparam int unsigned SPAN = 4;
  localparam int unsigned SLOTS = SPAN * LLR_PER_BEAT;
  localparam int unsigned BIC_W = 9;
  localparam int unsigned IC_W = NCW_W;
  localparam int unsigned FIFO_DEPTH = LLR_FIFO_DEPTH / LLR_PER_BEAT;
  localparam int unsigned K_W = FLEN_W + 3;

  typedef struct packed {
    logic [PAD_W-1:0] pad;
    logic [FNUM_W-1:0] fnum;
    logic erasure;
    logic last;
    logic cw_start;
    logic [LLR_PER_BEAT-1:0][LLR_W-1:0] llr;
  } entry_t;

  // grid beats per codeword
  logic [BIC_W:0] beats_per_cw;
  assign beats_per_cw = (BIC_W + 1)'(n_cw >> 5);

  entry_t [RING-1:0] ring_q;
  logic [RING_PTR_W-1:0] head_q;
  logic [RING_PTR_W-1:0] fill_ptr_q;
  logic alloc_q;
  logic [4:0] fill_q;
  logic [BIC_W-1:0] bic_q;
  logic [IC_W-1:0] drop_left_q;
  logic [3:0] cwid_q;
  logic [RING_PTR_W-1:0] cw_first_q;
  logic [FNUM_W-1:0] fnum_q;

  logic [FIFO_PTR_W-1:0] wr_ptr_q;
  logic [FIFO_PTR_W-1:0] cw_addr_q;

  logic flush_q;
  logic flush_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  assign flush_close = flush && !flush_q;

  // placement of one beat
  logic act;
  entry_t [RING-1:0] ring_next;
  logic [RING_PTR_W-1:0] fill_ptr_next;
  logic alloc_next;
  logic [4:0] fill_next;
  logic [BIC_W-1:0] bic_next;
  logic [IC_W-1:0] drop_left_next;
  logic [3:0] cwid_next;
  logic [RING_PTR_W-1:0] cw_first_next;
  logic [FNUM_W-1:0] fnum_next;
  logic rewind_ram;
  logic rewound;
  logic [31:0] discard_add;

  assign act = (beat_en && frame_place_valid_l3) || flush_close;

  // the step is at most 3 grid beats, so at most two codeword lengths wrap
  function automatic logic [BIC_W-1:0] bic_add(input logic [BIC_W-1:0] bic, input logic [2:0] add,
                                               input logic [BIC_W:0] total);
    logic signed [BIC_W+2:0] sum;
    logic signed [BIC_W+2:0] less_one;
    logic signed [BIC_W+2:0] less_two;
    sum = (BIC_W + 3)'(bic) + (BIC_W + 3)'(add);
    less_one = sum - (BIC_W + 3)'(total);
    less_two = sum - (BIC_W + 3)'({total, 1'b0});
    if (total == (BIC_W + 1)'(1)) begin
      return '0;
    end
    if (less_two >= 0) begin
      return BIC_W'(less_two);
    end
    if (less_one >= 0) begin
      return BIC_W'(less_one);
    end
    return BIC_W'(sum);
  endfunction

  // placed llrs shifted to fill positions, zero fill marked forced
  logic [SLOTS-1:0][LLR_W-1:0] shifted_llr;
  logic [SLOTS-1:0] shifted_forced;
  logic [6:0] data_offset;

  always_comb begin
    logic [SLOTS-1:0][LLR_W-1:0] value;
    logic [SLOTS-1:0] forced;
    logic [SLOTS-1:0] present;
    value   = '0;
    forced  = '0;
    present = '0;
    for (int s = 0; s < LLR_PER_BEAT; s++) begin
      value[s]   = frame_place_llr_l3[s];
      forced[s]  = frame_place_forced_l3[s];
      present[s] = (6'(s) < frame_place_count_l3);
    end
    for (int b = 0; b < 7; b++) begin
      if (data_offset[b]) begin
        value   = value << (LLR_W * (1 << b));
        forced  = forced << (1 << b);
        present = present << (1 << b);
      end
    end
    for (int q = 0; q < SLOTS; q++) begin
      shifted_llr[q] = present[q] ? value[q] : '0;
      shifted_forced[q] = present[q] ? forced[q] : 1'b1;
    end
  end

  // the open codeword has reached the array once the writer took its first beat
  logic open_in_ram_q;
  logic in_ram_q;
  logic in_ram_b;

  assign in_ram_q = open_in_ram_q;

  // the open codeword at each phase of the beat
  logic [IC_W-1:0] ic_head;
  logic open_head;
  logic phase_a;
  logic discard_a;
  logic close_a;
  logic close_a_mark;
  logic close_a_new;
  logic close_a_drop;
  logic [RING_PTR_W-1:0] ptr_a;
  logic rewind_a;

  assign ic_head   = IC_W'({bic_q, fill_q});
  assign open_head = (ic_head != '0) && (drop_left_q == '0);
  assign phase_a   = flush_close || frame_place_close_before_l3 || frame_place_discard_before_l3;

  // pilots per frame, ceil((F - 64) / P), one quotient bit per clock
  localparam int unsigned DIV_W = FLEN_W + 1;
  localparam int unsigned DIV_STEPS = DIV_W;

  logic [FLEN_W-1:0] div_frame_len_q;
  logic div_pilots_on_q;
  logic [PSPC_W-1:0] div_spacing_q;
  logic div_started_q;
  logic [$clog2(DIV_STEPS+1)-1:0] div_step_q;
  logic [DIV_W-1:0] div_num_q;
  logic [PSPC_W-1:0] div_rem_q;
  logic [FLEN_W-1:0] div_quot_q;
  logic div_start;
  logic div_done;
  logic [PSPC_W:0] div_trial;
  logic [PSPC_W+1:0] div_diff;

  assign div_start = !div_started_q || (frame_len != div_frame_len_q) || (pilots_on != div_pilots_on_q) ||
      (pilot_spacing != div_spacing_q);
  assign div_done = (div_step_q == DIV_STEPS[$clog2(DIV_STEPS+1)-1:0]);
  assign div_trial = {div_rem_q, div_num_q[DIV_W-1]};
  assign div_diff = {1'b0, div_trial} - (PSPC_W + 2)'(div_spacing_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_frame_len_q <= '0;
      div_pilots_on_q <= 1'b0;
      div_spacing_q <= '0;
      div_started_q <= 1'b0;
      div_step_q <= '0;
      div_num_q <= '0;
      div_rem_q <= '0;
      div_quot_q <= '0;
    end else if (div_start) begin
      div_frame_len_q <= frame_len;
      div_pilots_on_q <= pilots_on;
      div_spacing_q <= pilot_spacing;
      div_started_q <= 1'b1;
      div_step_q <= '0;
      div_num_q <= DIV_W'(frame_len) - DIV_W'(65) + DIV_W'(pilot_spacing);
      div_rem_q <= '0;
      div_quot_q <= '0;
    end else if (!div_done) begin
      div_step_q <= div_step_q + 1'b1;
      div_num_q  <= div_num_q << 1;
      if (!div_diff[PSPC_W+1]) begin
        div_rem_q  <= div_diff[PSPC_W-1:0];
        div_quot_q <= {div_quot_q[FLEN_W-2:0], 1'b1};
      end else begin
        div_rem_q  <= div_trial[PSPC_W-1:0];
        div_quot_q <= {div_quot_q[FLEN_W-2:0], 1'b0};
      end
    end
  end

  // payload llrs of a whole frame, known once the quotient is complete
  logic [K_W-1:0] kframe;
  logic kframe_valid;
  logic [FLEN_W-1:0] frame_payload;

  assign frame_payload = div_frame_len_q - FLEN_W'(64) - (div_pilots_on_q ? div_quot_q : '0);
  assign kframe = K_W'(frame_payload) << bits_log2;
  assign kframe_valid = div_done && !div_start && (div_frame_len_q > FLEN_W'(64)) &&
      !(div_pilots_on_q && div_spacing_q == '0);

  // a flush meeting the leftover of a frame discards it as the frame end would, by the
  // frame's payload count, or by that of the last normal frame end before the quotient
  logic [K_W-1:0] k_q;
  logic [K_W-1:0] kend_q;
  logic kend_valid_q;
  logic [K_W-1:0] k_b0;
  logic flush_leftover;
  logic end_leftover;
  logic [K_W-1:0] k_need;

  assign k_need = k_q - K_W'(ic_head) + K_W'(n_cw);
  assign flush_leftover = kframe_valid ? (k_need > kframe) : (kend_valid_q && (k_need > kend_q));
  assign end_leftover = act && (flush_close ? flush_leftover : frame_place_discard_before_l3);
  assign discard_a = end_leftover && open_head;
  assign close_a = act && (flush_close || frame_place_close_before_l3) && open_head && !discard_a;
  assign close_a_mark = close_a && alloc_q;
  assign close_a_new = close_a && !alloc_q && (fill_ptr_q - head_q < RING_PTR_W'(RING));
  assign close_a_drop = close_a && !close_a_mark && !close_a_new;
  assign rewind_a = discard_a || close_a_drop;

  // state at the start of the placement
  logic [4:0] fill_b0;
  logic [BIC_W-1:0] bic_b0;
  logic alloc_b0;
  logic [IC_W-1:0] drop_left_b0;
  logic [FNUM_W-1:0] fnum_b0;
  logic reset_position;

  assign reset_position = phase_a || frame_place_start_l3;
  assign fill_b0 = reset_position ? '0 : fill_q;
  assign bic_b0 = reset_position ? '0 : bic_q;
  assign alloc_b0 = reset_position ? 1'b0 : alloc_q;
  assign drop_left_b0 = reset_position ? '0 : drop_left_q;
  assign fnum_b0 = (!flush_close && frame_place_start_l3) ? frame_place_fnum_l3 : fnum_q;

  always_comb begin
    if (rewind_a) begin
      ptr_a = in_ram_q ? head_q : cw_first_q;
    end else if (close_a_mark || close_a_new) begin
      ptr_a = fill_ptr_q + 1'b1;
    end else begin
      ptr_a = fill_ptr_q;
    end
  end

  // llrs sit after the skip zeros from the fill position at the beat's head
  assign data_offset = 7'(fill_b0) + frame_place_zeros_l3;

  // placement range in fill positions of the next four grid beats
  logic place;
  logic [7:0] total;
  logic [7:0] drop_now;
  logic [7:0] start_fill;
  logic [7:0] end_fill;
  logic [1:0] first_rel;
  logic [1:0] last_rel;
  logic [2:0] new_allocs;
  logic [RING_PTR_W-1:0] used_b0;
  logic overflow;
  logic [IC_W-1:0] ic_b0;
  logic [SPAN-1:0][BIC_W-1:0] bic_rel;
  logic [SPAN-1:0][3:0] cwid_rel;
  logic [SPAN-1:0] erasure_rel;

  always_comb begin
    total = 8'(frame_place_zeros_l3) + 8'(frame_place_count_l3);
    drop_now = (IC_W'(total) < drop_left_b0) ? total : 8'(drop_left_b0);
    start_fill = 8'(fill_b0) + drop_now;
    end_fill = 8'(fill_b0) + total;
    place = act && !flush_close && (end_fill > start_fill);
    first_rel = 2'(start_fill >> 5);
    last_rel = 2'((end_fill - 8'd1) >> 5);
    new_allocs = 3'(last_rel - first_rel) + 3'd1 - 3'((first_rel == 2'd0) && alloc_b0);
    used_b0 = ptr_a - head_q + RING_PTR_W'(alloc_b0);
    overflow = place && (5'(used_b0) + 5'(new_allocs) > 5'(RING));
    ic_b0 = IC_W'({bic_b0, fill_b0});
    for (int r = 0; r < SPAN; r++) begin
      bic_rel[r] = bic_add(bic_b0, 3'(r), beats_per_cw);
    end
    for (int r = 0; r < SPAN; r++) begin
      erasure_rel[r] = 1'b0;
      for (int s = 0; s < LLR_PER_BEAT; s++) begin
        if (8'(32 * r + s) >= start_fill && 8'(32 * r + s) < end_fill) begin
          erasure_rel[r] = erasure_rel[r] || shifted_forced[32*r+s];
        end
      end
    end
  end

  always_comb begin
    logic [3:0] cwid_run;
    cwid_run = cwid_q;
    for (int r = 0; r < SPAN; r++) begin
      if (2'(r) >= first_rel && bic_rel[r] == '0 && !(r == 0 && alloc_b0)) begin
        cwid_run = cwid_run + 4'd1;
      end
      cwid_rel[r] = cwid_run;
    end
  end

  // dropped codewords and the llrs still to drop
  logic [31:0] dropped;
  logic [IC_W-1:0] drop_rest;
  logic rewind_b;

  always_comb begin
    dropped = 32'd1;
    for (int r = 1; r < SPAN; r++) begin
      if (2'(r) > first_rel && 2'(r) <= last_rel && bic_rel[r] == '0) begin
        dropped = dropped + 32'd1;
      end
    end
    drop_rest = IC_W'(32 * (int'(last_rel) + 1) - int'(end_fill) +
        32 * (int'(beats_per_cw) - 1 - int'(bic_rel[last_rel])));
    rewind_b = overflow && (drop_now == '0) && (ic_b0 != '0);
  end

  // state after the placement
  logic [RING_PTR_W-1:0] ptr_b;
  logic alloc_b;
  logic [4:0] fill_b;
  logic [BIC_W-1:0] bic_b;
  logic [IC_W-1:0] drop_left_b;
  logic [3:0] cwid_b;
  logic [RING_PTR_W-1:0] cw_first_b;
  logic [RING_PTR_W-1:0] ptr_rewind_b;

  assign ptr_rewind_b = in_ram_q ? head_q : cw_first_q;

  always_comb begin
    ptr_b = ptr_a;
    alloc_b = alloc_b0;
    cwid_b = cwid_q;
    cw_first_b = cw_first_q;
    fill_b = fill_b0;
    bic_b = bic_b0;
    drop_left_b = drop_left_b0;
    if (act && !flush_close) begin
      fill_b = end_fill[4:0];
      bic_b = bic_add(bic_b0, end_fill[7:5], beats_per_cw);
      drop_left_b = drop_left_b0 - IC_W'(drop_now);
      if (overflow) begin
        alloc_b = 1'b0;
        drop_left_b = drop_rest;
        if (rewind_b) begin
          ptr_b = ptr_rewind_b;
        end
      end else if (place) begin
        ptr_b   = ptr_a + RING_PTR_W'(last_rel - first_rel) + RING_PTR_W'(end_fill[4:0] == 5'd0);
        alloc_b = (end_fill[4:0] != 5'd0);
        cwid_b  = cwid_rel[last_rel];
        for (int r = 0; r < SPAN; r++) begin
          if (2'(r) >= first_rel && 2'(r) <= last_rel && bic_rel[r] == '0 &&
              !(r == 0 && alloc_b0)) begin
            cw_first_b = ptr_a + RING_PTR_W'(2'(r) - first_rel);
          end
        end
      end
    end
  end

  assign in_ram_b = open_in_ram_q && (cwid_b == cwid_q);

  // close after the beat
  logic [IC_W-1:0] ic_c;
  logic close_c;
  logic close_c_mark;
  logic close_c_new;
  logic close_c_drop;
  logic [RING_PTR_W-1:0] ptr_c;

  assign ic_c = IC_W'({bic_b, fill_b});
  assign close_c = act && !flush_close && frame_place_close_after_l3 && (ic_c != '0) &&
      (drop_left_b == '0);
  assign close_c_mark = close_c && alloc_b;
  assign close_c_new = close_c && !alloc_b && (ptr_b - head_q < RING_PTR_W'(RING));
  assign close_c_drop = close_c && !close_c_mark && !close_c_new;

  always_comb begin
    if (close_c_drop) begin
      ptr_c = in_ram_b ? head_q : cw_first_b;
    end else if (close_c_mark || close_c_new) begin
      ptr_c = ptr_b + 1'b1;
    end else begin
      ptr_c = ptr_b;
    end
  end

  // a codeword being dropped is counted when it ends or is closed, a frame leftover is not
  logic close_after_any;
  logic pending_a;
  logic pending_done_b;
  logic pending_c;

  assign close_after_any = act && !flush_close && frame_place_close_after_l3;
  assign pending_a = act && phase_a && (drop_left_q != '0);
  assign pending_done_b = act && !flush_close && (drop_left_b0 != '0) &&
      (IC_W'(drop_now) == drop_left_b0);
  assign pending_c = close_after_any && (drop_left_b != '0);

  // next state
  assign fill_ptr_next = ptr_c;
  assign alloc_next = close_after_any ? 1'b0 : alloc_b;
  assign fill_next = close_after_any ? '0 : fill_b;
  assign bic_next = close_after_any ? '0 : bic_b;
  assign drop_left_next = close_after_any ? '0 : drop_left_b;
  assign cwid_next = cwid_b;
  assign cw_first_next = cw_first_b;
  assign fnum_next = fnum_b0;
  assign rewound = rewind_a || rewind_b || close_c_drop;
  assign rewind_ram = ((rewind_a || rewind_b) && in_ram_q) || (close_c_drop && in_ram_b);
  assign discard_add = (act && !flush_close ? 32'(frame_place_discard_l3) : 32'd0) +
      (discard_a ? 32'(ic_head) : 32'd0) +
      (pending_a && end_leftover ? 32'(ic_head) : 32'd0);

  // entry updates with fixed indices
  always_comb begin
    for (int e = 0; e < RING; e++) begin
      logic [2:0] offset_a;
      logic [2:0] offset_b;
      logic [2:0] offset_c;
      logic [1:0] rel;
      ring_next[e] = ring_q[e];
      offset_a = 3'(RING_PTR_W'(e) - fill_ptr_q);
      offset_b = 3'(RING_PTR_W'(e) - ptr_a);
      offset_c = 3'(RING_PTR_W'(e) - ptr_b);

      // close before the beat
      if (close_a_mark && offset_a == 3'd0) begin
        ring_next[e].last = 1'b1;
        ring_next[e].erasure = 1'b1;
        ring_next[e].pad = PAD_W'(beats_per_cw - 1'b1 - (BIC_W + 1)'(bic_q));
      end
      if (close_a_new && offset_a == 3'd0) begin
        ring_next[e].llr = '0;
        ring_next[e].fnum = fnum_q;
        ring_next[e].erasure = 1'b1;
        ring_next[e].cw_start = 1'b0;
        ring_next[e].last = 1'b1;
        ring_next[e].pad = PAD_W'(beats_per_cw - 1'b1 - (BIC_W + 1)'(bic_q));
      end

      // placement
      rel = 2'(offset_b) + first_rel;
      if (place && !overflow && offset_b <= 3'(last_rel - first_rel)) begin
        if (!(rel == 2'd0 && alloc_b0)) begin
          ring_next[e].llr = '0;
          ring_next[e].pad = '0;
          ring_next[e].fnum = fnum_b0;
          ring_next[e].erasure = 1'b0;
          ring_next[e].cw_start = (bic_rel[rel] == '0);
          ring_next[e].last = (bic_rel[rel] == BIC_W'(beats_per_cw - 1'b1));
        end
        for (int s = 0; s < LLR_PER_BEAT; s++) begin
          if ({rel, 5'(s)} >= 7'(start_fill) && {1'b0, rel, 5'(s)} < end_fill) begin
            ring_next[e].llr[s] = shifted_llr[{rel, 5'(s)}];
          end
        end
        ring_next[e].erasure = ring_next[e].erasure || erasure_rel[rel];
      end

      // close after the beat
      if (close_c_mark && offset_c == 3'd0) begin
        ring_next[e].last = 1'b1;
        ring_next[e].erasure = 1'b1;
        ring_next[e].pad = PAD_W'(beats_per_cw - 1'b1 - (BIC_W + 1)'(bic_b));
      end
      if (close_c_new && offset_c == 3'd0) begin
        ring_next[e].llr = '0;
        ring_next[e].fnum = fnum_b0;
        ring_next[e].erasure = 1'b1;
        ring_next[e].cw_start = 1'b0;
        ring_next[e].last = 1'b1;
        ring_next[e].pad = PAD_W'(beats_per_cw - 1'b1 - (BIC_W + 1)'(bic_b));
      end
    end
  end

  // counters take their terms one cycle late to keep the sums off the placement path
  logic [2:0] drop_terms_q;
  logic [2:0] dropped_q;
  logic overflow_q;
  logic rest_q;
  logic [31:0] discard_add_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_terms_q <= '0;
      dropped_q <= '0;
      overflow_q <= 1'b0;
      rest_q <= 1'b0;
      discard_add_q <= '0;
      ring_drop_count <= '0;
      ring_discard_count <= '0;
    end else begin
      drop_terms_q <= act ? 3'(close_a_drop) + 3'(close_c_drop) +
          3'(pending_a && !end_leftover) +
          3'(pending_done_b) + 3'(pending_c) : 3'd0;
      dropped_q <= 3'(dropped);
      overflow_q <= act && overflow;
      rest_q <= (drop_rest != '0);
      discard_add_q <= act ? discard_add : 32'd0;
      ring_drop_count <= ring_drop_count + 32'(drop_terms_q) +
          (overflow_q ? 32'(dropped_q) - 32'(rest_q) : 32'd0);
      ring_discard_count <= ring_discard_count + discard_add_q;
    end
  end

  // llrs placed in the frame, and in the last frame that ended normally
  assign k_b0 = reset_position ? '0 : k_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_q <= '0;
      kend_q <= '0;
      kend_valid_q <= 1'b0;
    end else if (flush_close) begin
      k_q <= '0;
      kend_valid_q <= 1'b0;
    end else if (act) begin
      k_q <= k_b0 + K_W'(total);
      if (frame_place_discard_before_l3) begin
        kend_q <= k_q;
        kend_valid_q <= 1'b1;
      end
    end
  end

  // array writer, up to four complete beats per clock and none in a cycle that rewinds
  localparam int unsigned MOVE_W = 3;

  logic [RING_PTR_W-1:0] complete;
  logic [FIFO_PTR_W-1:0] space_used;
  logic [BANKS-1:0] move_on;
  logic [MOVE_W-1:0] moves;
  entry_t [BANKS-1:0] move_entry;

  assign complete   = fill_ptr_q - head_q;
  assign space_used = wr_ptr_q - fifo_ring_rd_next;

  always_comb begin
    moves = '0;
    for (int i = 0; i < BANKS; i++) begin
      move_on[i] = (complete > RING_PTR_W'(i)) && (space_used < FIFO_PTR_W'(FIFO_DEPTH - i)) &&
          !(act && rewound);
      move_entry[i] = ring_q[3'(head_q+RING_PTR_W'(i))];
      if (move_on[i]) begin
        moves = MOVE_W'(i + 1);
      end
    end
  end

  // word a goes to bank a mod 4
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_write
    logic [1:0] slot;

    assign slot = 2'(b) - wr_ptr_q[1:0];
    assign ring_fifo_wr_en[b] = move_on[slot];
    assign ring_fifo_wr_addr[b] = wr_ptr_q[FIFO_PTR_W-2:2] + BANK_ADDR_W'(3'(wr_ptr_q[1:0]) > 3'(b));
    assign ring_fifo_wr_data[b] = {
      move_entry[slot].pad,
      move_entry[slot].fnum,
      move_entry[slot].erasure,
      move_entry[slot].last,
      move_entry[slot].cw_start,
      move_entry[slot].llr
    };
  end

  // commits, the newest codeword start and the first beat of the open codeword among the moves
  logic [FIFO_PTR_W-1:0] commit_next;
  logic [MOVE_W-1:0] commits;
  logic [FIFO_PTR_W-1:0] cw_addr_next;
  logic open_moved;

  always_comb begin
    commit_next = ring_fifo_commit;
    commits = '0;
    cw_addr_next = cw_addr_q;
    open_moved = 1'b0;
    for (int i = 0; i < BANKS; i++) begin
      if (move_on[i] && move_entry[i].cw_start) begin
        cw_addr_next = wr_ptr_q + FIFO_PTR_W'(i);
      end
      if (move_on[i] && move_entry[i].last) begin
        commit_next = wr_ptr_q + FIFO_PTR_W'(i + 1);
        commits = commits + 1'b1;
      end
      if (move_on[i] && (head_q + RING_PTR_W'(i) == cw_first_q) && move_entry[i].cw_start &&
          !move_entry[i].last) begin
        open_moved = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (act) begin
      ring_q <= ring_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      fill_ptr_q <= '0;
      alloc_q <= 1'b0;
      fill_q <= '0;
      bic_q <= '0;
      drop_left_q <= '0;
      cwid_q <= '0;
      cw_first_q <= '0;
      fnum_q <= '0;
      wr_ptr_q <= '0;
      cw_addr_q <= '0;
      open_in_ram_q <= 1'b0;
      ring_fifo_commit <= '0;
      ring_cw_count <= '0;
    end else begin
      if (act) begin
        fill_ptr_q <= fill_ptr_next;
        alloc_q <= alloc_next;
        fill_q <= fill_next;
        bic_q <= bic_next;
        drop_left_q <= drop_left_next;
        cwid_q <= cwid_next;
        cw_first_q <= cw_first_next;
        fnum_q <= fnum_next;

      end
      if (act && (rewound || phase_a || close_after_any || cwid_next != cwid_q)) begin
        open_in_ram_q <= 1'b0;
      end else if (open_moved) begin
        open_in_ram_q <= 1'b1;
      end
      if (move_on[0]) begin
        head_q <= head_q + RING_PTR_W'(moves);
        wr_ptr_q <= wr_ptr_q + FIFO_PTR_W'(moves);
        cw_addr_q <= cw_addr_next;
        ring_fifo_commit <= commit_next;
        ring_cw_count <= ring_cw_count + 32'(commits);
      end else if (act && rewind_ram) begin
        wr_ptr_q <= cw_addr_q;
      end
    end
  end

endmodule
