module nsy_cpe_prefix
  import nsy_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               beat_en,
    input  logic               flush,
    input  logic        [ 7:0] win_len,
    input  logic signed [15:0] power_re    [STREAMS*SYM_PER_BEAT],
    input  logic signed [15:0] power_im    [STREAMS*SYM_PER_BEAT],
    input  logic               power_valid,
    input  logic               prefix_valid,
    output logic signed [22:0] window_re   [STREAMS*SYM_PER_BEAT],
    output logic signed [22:0] window_im   [STREAMS*SYM_PER_BEAT],
    output logic               window_hold,
    output logic signed [22:0] causal_re   [             STREAMS],
    output logic signed [22:0] causal_im   [             STREAMS]
);

  localparam int unsigned LANES = STREAMS * SYM_PER_BEAT;
  localparam int unsigned SUM_W = 23;
  localparam int unsigned DEPTH = 32;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ROW_W = LANES * 2 * SUM_W;
  localparam int unsigned HIST = 16;
  localparam int unsigned CENTRE_DELAY = 72;

  logic [7:0] length;
  logic [7:0] read_length_q;
  logic [7:0] read_prev_q;
  logic [7:0] read_lead;
  logic [7:0] read_near_delay;
  logic length_step;
  logic [7:0] lead;
  logic [7:0] near_delay;
  // the beats of a delay address the RAM, its lanes select from the row read back
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] far_delay;
  logic [7:0] read_far_delay;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] near_beats;
  logic [2:0] near_lanes;
  logic [4:0] far_beats;
  logic [2:0] far_lanes;
  logic [4:0] causal_beats;

  logic signed [SUM_W-1:0] level1_re[LANES];
  logic signed [SUM_W-1:0] level1_im[LANES];
  logic signed [SUM_W-1:0] level2_re_a5[LANES];
  logic signed [SUM_W-1:0] level2_im_a5[LANES];
  logic signed [SUM_W-1:0] level3_re[LANES];
  logic signed [SUM_W-1:0] level3_im[LANES];
  logic signed [SUM_W-1:0] base_re_q[STREAMS];
  logic signed [SUM_W-1:0] base_im_q[STREAMS];
  logic signed [SUM_W-1:0] prefix_re_a6[LANES];
  logic signed [SUM_W-1:0] prefix_im_a6[LANES];

  logic [ADDR_W-1:0] write_addr_q;
  logic [5:0] filled_q;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] near_row;
  logic [ROW_W-1:0] far_row;
  logic [ROW_W-1:0] near_prev_q;
  logic [ROW_W-1:0] far_prev_q;
  logic near_ok_q;
  logic far_ok_q;
  logic near_prev_ok_q;
  logic far_prev_ok_q;

  logic signed [SUM_W-1:0] hist_re_q[STREAMS][HIST+1];
  logic signed [SUM_W-1:0] hist_im_q[STREAMS][HIST+1];

  // window geometry
  assign length = (win_len < 8'd8) ? 8'd8 : (win_len > 8'd128) ? 8'd128 : win_len;
  assign lead = length - 8'd1 - (length >> 1);
  assign near_delay = 8'(CENTRE_DELAY) - lead;
  assign far_delay = near_delay + length;
  assign near_beats = near_delay[7:3];
  assign far_beats = far_delay[7:3];
  assign causal_beats = 5'((length + 8'd7) >> 3);

  // lanes of the rows on the RAM output, taken with the length they were read with
  assign read_lead = read_length_q - 8'd1 - (read_length_q >> 1);
  assign read_near_delay = 8'(CENTRE_DELAY) - read_lead;
  assign read_far_delay = read_near_delay + read_length_q;
  assign near_lanes = read_near_delay[2:0];
  assign far_lanes = read_far_delay[2:0];

  // prefix within the beat
  for (genvar lane = 0; lane < LANES; lane++) begin : g_level1
    localparam int unsigned LANE = lane % SYM_PER_BEAT;
    if (LANE == 0) begin : g_copy
      assign level1_re[lane] = SUM_W'(power_re[lane]);
      assign level1_im[lane] = SUM_W'(power_im[lane]);
    end else begin : g_add
      assign level1_re[lane] = SUM_W'(power_re[lane]) + SUM_W'(power_re[lane-1]);
      assign level1_im[lane] = SUM_W'(power_im[lane]) + SUM_W'(power_im[lane-1]);
    end

    always_ff @(posedge clk) begin
      if (beat_en) begin
        if (LANE < 2) begin
          level2_re_a5[lane] <= level1_re[lane];
          level2_im_a5[lane] <= level1_im[lane];
        end else begin
          level2_re_a5[lane] <= level1_re[lane] + level1_re[lane-2];
          level2_im_a5[lane] <= level1_im[lane] + level1_im[lane-2];
        end
      end
    end

    if (LANE < 4) begin : g_keep
      assign level3_re[lane] = level2_re_a5[lane];
      assign level3_im[lane] = level2_im_a5[lane];
    end else begin : g_add4
      assign level3_re[lane] = level2_re_a5[lane] + level2_re_a5[lane-4];
      assign level3_im[lane] = level2_im_a5[lane] + level2_im_a5[lane-4];
    end
  end

  // running prefix across beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        base_re_q[stream] <= '0;
        base_im_q[stream] <= '0;
      end
    end else if (flush) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        base_re_q[stream] <= '0;
        base_im_q[stream] <= '0;
      end
    end else if (beat_en && power_valid) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        base_re_q[stream] <= base_re_q[stream] + level3_re[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
        base_im_q[stream] <= base_im_q[stream] + level3_im[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        prefix_re_a6[lane] <= base_re_q[lane/SYM_PER_BEAT] + level3_re[lane];
        prefix_im_a6[lane] <= base_im_q[lane/SYM_PER_BEAT] + level3_im[lane];
      end
    end
  end

  // prefix delay line
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      write_row[2*SUM_W*lane+:SUM_W] = $unsigned(prefix_re_a6[lane]);
      write_row[2*SUM_W*lane+SUM_W+:SUM_W] = $unsigned(prefix_im_a6[lane]);
    end
  end

  // a tap reaching before the first beat after the flush reads as zero, because
  // the rows there still hold old data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      filled_q <= '0;
      near_ok_q <= 1'b0;
      far_ok_q <= 1'b0;
      near_prev_ok_q <= 1'b0;
      far_prev_ok_q <= 1'b0;
    end else if (flush) begin
      write_addr_q <= '0;
      filled_q <= '0;
      near_ok_q <= 1'b0;
      far_ok_q <= 1'b0;
      near_prev_ok_q <= 1'b0;
      far_prev_ok_q <= 1'b0;
    end else if (beat_en) begin
      near_prev_ok_q <= near_ok_q;
      far_prev_ok_q <= far_ok_q;
      near_ok_q <= prefix_valid && (filled_q >= 6'(near_beats));
      far_ok_q <= prefix_valid && (filled_q >= 6'(far_beats));
      if (prefix_valid) begin
        write_addr_q <= write_addr_q + 1'b1;
        if (filled_q != 6'd32) filled_q <= filled_q + 1'b1;
      end
    end
  end

  nsy_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_W)
  ) u_near_ram (
      .clk    (clk),
      .wr_en  (beat_en && prefix_valid),
      .wr_addr(write_addr_q),
      .wr_data(write_row),
      .rd_en  (beat_en),
      .rd_addr(write_addr_q - near_beats),
      .rd_data(near_row)
  );

  nsy_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_W)
  ) u_far_ram (
      .clk    (clk),
      .wr_en  (beat_en && prefix_valid),
      .wr_addr(write_addr_q),
      .wr_data(write_row),
      .rd_en  (beat_en),
      .rd_addr(write_addr_q - far_beats),
      .rd_data(far_row)
  );

  always_ff @(posedge clk) begin
    if (beat_en) begin
      near_prev_q <= near_row;
      far_prev_q  <= far_row;
    end
  end

  // a new length meets rows read with the old one for exactly one beat, whose sums
  // are zeroed and held in the unwrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_length_q <= 8'd8;
      read_prev_q   <= 8'd8;
    end else if (flush) begin
      read_length_q <= length;
      read_prev_q   <= length;
    end else if (beat_en) begin
      read_length_q <= length;
      read_prev_q   <= read_length_q;
    end
  end

  assign length_step = read_length_q != read_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_hold <= 1'b0;
    end else if (flush) begin
      window_hold <= 1'b0;
    end else if (beat_en) begin
      window_hold <= length_step;
    end
  end

  // centred window sums
  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    localparam int unsigned STREAM = lane / SYM_PER_BEAT;
    localparam int unsigned LANE = lane % SYM_PER_BEAT;
    logic [3:0] near_index;
    logic [3:0] far_index;
    int unsigned near_base;
    int unsigned far_base;
    logic signed [SUM_W-1:0] near_re;
    logic signed [SUM_W-1:0] near_im;
    logic signed [SUM_W-1:0] far_re;
    logic signed [SUM_W-1:0] far_im;

    assign near_index = 4'(LANE) + 4'd8 - {1'b0, near_lanes};
    assign far_index  = 4'(LANE) + 4'd8 - {1'b0, far_lanes};

    assign near_base  = (STREAM * SYM_PER_BEAT + 32'(near_index[2:0])) * (32'd2 * SUM_W);
    assign far_base   = (STREAM * SYM_PER_BEAT + 32'(far_index[2:0])) * (32'd2 * SUM_W);

    always_comb begin
      near_re = '0;
      near_im = '0;
      far_re  = '0;
      far_im  = '0;
      if (near_index[3]) begin
        if (near_ok_q) begin
          near_re = $signed(near_row[near_base+:SUM_W]);
          near_im = $signed(near_row[near_base+SUM_W+:SUM_W]);
        end
      end else if (near_prev_ok_q) begin
        near_re = $signed(near_prev_q[near_base+:SUM_W]);
        near_im = $signed(near_prev_q[near_base+SUM_W+:SUM_W]);
      end
      if (far_index[3]) begin
        if (far_ok_q) begin
          far_re = $signed(far_row[far_base+:SUM_W]);
          far_im = $signed(far_row[far_base+SUM_W+:SUM_W]);
        end
      end else if (far_prev_ok_q) begin
        far_re = $signed(far_prev_q[far_base+:SUM_W]);
        far_im = $signed(far_prev_q[far_base+SUM_W+:SUM_W]);
      end
    end

    always_ff @(posedge clk) begin
      if (beat_en) begin
        window_re[lane] <= length_step ? '0 : near_re - far_re;
        window_im[lane] <= length_step ? '0 : near_im - far_im;
      end
    end
  end

  // trailing window of whole beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        for (int unsigned age = 0; age <= HIST; age++) begin
          hist_re_q[stream][age] <= '0;
          hist_im_q[stream][age] <= '0;
        end
      end
    end else if (flush) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        for (int unsigned age = 0; age <= HIST; age++) begin
          hist_re_q[stream][age] <= '0;
          hist_im_q[stream][age] <= '0;
        end
      end
    end else if (beat_en && prefix_valid) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        hist_re_q[stream][0] <= prefix_re_a6[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
        hist_im_q[stream][0] <= prefix_im_a6[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
        for (int unsigned age = 1; age <= HIST; age++) begin
          hist_re_q[stream][age] <= hist_re_q[stream][age-1];
          hist_im_q[stream][age] <= hist_im_q[stream][age-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        causal_re[stream] <= prefix_re_a6[stream*SYM_PER_BEAT+SYM_PER_BEAT-1]
            - hist_re_q[stream][causal_beats-5'd1];
        causal_im[stream] <= prefix_im_a6[stream*SYM_PER_BEAT+SYM_PER_BEAT-1]
            - hist_im_q[stream][causal_beats-5'd1];
      end
    end
  end

endmodule
