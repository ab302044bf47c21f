module nsy_tr_gate #(
    parameter int unsigned LANES  = 16,
    parameter int unsigned WORD_W = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   beat_en,
    input  logic                                   flush,
    input  logic                                   in_live,
    input  logic [$clog2(LANES+2)-1:0]             in_count,
    input  logic [            LANES:0][WORD_W-1:0] in_word,
    input  logic [            LANES:0]             in_marker,
    input  logic                                   repack_full,
    input  logic                                   defer,
    output logic [$clog2(LANES+2)-1:0]             out_count,
    output logic [            LANES:0][WORD_W-1:0] out_word,
    output logic [            LANES:0]             out_marker,
    output logic [            LANES:0]             out_slip,
    output logic                                   slip_start,
    output logic [               31:0]             slip_count
);

  localparam int unsigned IN_LANES = LANES + 1;
  localparam int unsigned CNT_W = $clog2(LANES + 2);
  localparam int unsigned PHASE_BITS = $clog2(LANES);
  localparam int unsigned DEPTH = 3 * LANES;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = $clog2(DEPTH + IN_LANES + 1);
  // a deferred drop still starts before the repacker can overflow, which at
  // small lane counts leaves no room to defer at all
  localparam int unsigned DEFER_WANT = 3 * LANES / 2 + LANES / 4;
  localparam int unsigned DEFER_SAFE = 2 * LANES - 3;
  localparam int unsigned DEFER_FILL = (DEFER_WANT < DEFER_SAFE) ? DEFER_WANT : DEFER_SAFE;

  logic armed, cool;
  logic [CNT_W-1:0] remaining;
  logic [PHASE_BITS-1:0] phase;
  logic pend_slip, pend_marker;

  logic [CNT_W-1:0] count;
  logic [FILL_W-1:0] fill_copy_q;
  logic [SUM_W-1:0] fill_total;
  logic hold_off;
  logic [CNT_W-1:0] drop_lo, drop_cnt, survivors;
  logic drop_start, drop_done, slip_drop;
  logic armed_next;
  logic [CNT_W-1:0] remaining_next;
  logic [CNT_W:0] span;
  logic [IN_LANES-1:0] dropped;
  logic dropped_marker;
  logic mark_now;
  logic [IN_LANES-1:0][WORD_W-1:0] packed_word;
  logic [IN_LANES-1:0] packed_marker, packed_slip;

  assign count = in_live ? in_count : '0;

  // copy of the repacker fill, fed with the survivors it takes one beat later
  assign fill_total = SUM_W'(fill_copy_q) + SUM_W'(out_count);
  assign hold_off = defer && (fill_copy_q <= FILL_W'(DEFER_FILL));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_copy_q <= '0;
    end else if (flush) begin
      fill_copy_q <= '0;
    end else if (beat_en) begin
      fill_copy_q <= FILL_W'((fill_total >= SUM_W'(LANES)) ? fill_total - SUM_W'(LANES) : fill_total);
    end
  end

  // drop decision
  always_comb begin
    drop_lo = '0;
    drop_cnt = '0;
    drop_start = 1'b0;
    drop_done = 1'b0;
    slip_drop = 1'b0;
    armed_next = armed;
    remaining_next = remaining;
    span = '0;
    if (remaining != '0) begin
      drop_cnt = (remaining < count) ? remaining : count;
      remaining_next = remaining - drop_cnt;
      drop_done = remaining_next == '0;
      slip_drop = 1'b1;
    end else if (armed && !hold_off) begin
      drop_lo = CNT_W'(PHASE_BITS'(LANES - phase));
      if (drop_lo < count) begin
        span = (CNT_W + 1)'(count - drop_lo);
        drop_cnt = (span > (CNT_W + 1)'(LANES)) ? CNT_W'(LANES) : CNT_W'(span);
        remaining_next = CNT_W'(LANES) - drop_cnt;
        drop_start = 1'b1;
        drop_done = remaining_next == '0;
        slip_drop = 1'b1;
        armed_next = 1'b0;
      end
    end
    if (!armed && remaining == '0 && !drop_start && !drop_done && !cool && repack_full) begin
      armed_next = 1'b1;
    end
  end

  assign survivors = count - drop_cnt;

  always_comb begin
    for (int i = 0; i < IN_LANES; i++) begin
      dropped[i] = slip_drop && (CNT_W'(i) >= drop_lo) && (CNT_W'(i) < drop_lo + drop_cnt);
    end
  end

  assign dropped_marker = |(dropped & in_marker);
  assign mark_now = (pend_slip || drop_done) && (survivors > drop_lo);

  // compaction around the dropped range
  always_comb begin
    for (int i = 0; i < IN_LANES; i++) begin
      packed_word[i]   = '0;
      packed_marker[i] = 1'b0;
      packed_slip[i]   = 1'b0;
      if (CNT_W'(i) < drop_lo) begin
        packed_word[i]   = in_word[i];
        packed_marker[i] = in_marker[i];
      end else begin
        for (int j = 0; j < IN_LANES; j++) begin
          if (CNT_W'(j) == CNT_W'(i) + drop_cnt) begin
            packed_word[i]   = in_word[j];
            packed_marker[i] = in_marker[j];
          end
        end
        if (mark_now && CNT_W'(i) == drop_lo) begin
          packed_slip[i]   = 1'b1;
          packed_marker[i] = packed_marker[i] | pend_marker | dropped_marker;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      cool <= 1'b0;
      remaining <= '0;
      phase <= '0;
      pend_slip <= 1'b0;
      pend_marker <= 1'b0;
      slip_count <= '0;
      slip_start <= 1'b0;
      out_count <= '0;
    end else if (flush) begin
      armed <= 1'b0;
      cool <= 1'b0;
      remaining <= '0;
      phase <= '0;
      pend_slip <= 1'b0;
      pend_marker <= 1'b0;
      slip_count <= '0;
      slip_start <= 1'b0;
      out_count <= '0;
    end else if (beat_en) begin
      armed <= armed_next;
      cool <= drop_done;
      remaining <= remaining_next;
      phase <= phase + PHASE_BITS'(survivors);
      if (mark_now) begin
        pend_slip   <= 1'b0;
        pend_marker <= 1'b0;
      end else begin
        pend_slip   <= pend_slip | drop_done;
        pend_marker <= pend_marker | dropped_marker;
      end
      slip_start <= drop_start;
      if (drop_start) slip_count <= slip_count + 32'd1;
      out_count <= survivors;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      out_word   <= packed_word;
      out_marker <= packed_marker;
      out_slip   <= packed_slip;
    end
  end

endmodule
