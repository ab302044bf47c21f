module nsy_cpe_unwrap
  import nsy_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               beat_en,
    input  logic               flush,
    input  logic               mode_qpsk,
    input  logic [PHASE_W-1:0] unwrap_angle[STREAMS*SYM_PER_BEAT],
    input  logic               unwrap_valid,
    input  logic               unwrap_fade,
    input  logic               phase_valid,
    output logic [PHASE_W-1:0] unwrap_phase[STREAMS*SYM_PER_BEAT],
    output logic [PHASE_W-1:0] unwrap_last [             STREAMS],
    output logic [STREAMS-1:0] unwrap_slip
);

  localparam int unsigned LANES = STREAMS * SYM_PER_BEAT;
  localparam int unsigned SUM_W = PHASE_W + 3;

  logic signed [PHASE_W-1:0] estimate[LANES];
  logic signed [PHASE_W-1:0] theta_last_q[STREAMS];
  logic signed [PHASE_W-1:0] step_a28[LANES];
  logic signed [SUM_W-1:0] level1[LANES];
  logic signed [SUM_W-1:0] level2_a29[LANES];
  logic signed [SUM_W-1:0] level3[LANES];
  logic [PHASE_W-1:0] phase_q[STREAMS];
  logic signed [SUM_W-1:0] move_a30[STREAMS];
  logic qpsk_a30;

  // estimate and step against the previous symbol
  for (genvar lane = 0; lane < LANES; lane++) begin : g_step
    localparam int unsigned STREAM = lane / SYM_PER_BEAT;
    localparam int unsigned LANE = lane % SYM_PER_BEAT;
    logic signed [PHASE_W-1:0] previous;
    // the step is taken modulo 2pi/M
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PHASE_W-1:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [PHASE_W-1:0] wrapped;

    logic signed [  PHASE_W:0] angle_wide;

    // qpsk points on the diagonals raise to angle pi
    assign angle_wide = mode_qpsk ? $signed(
        {~unwrap_angle[lane][PHASE_W-1], ~unwrap_angle[lane][PHASE_W-1], unwrap_angle[lane][PHASE_W-2:0]}
    ) : $signed(
        {unwrap_angle[lane][PHASE_W-1], unwrap_angle[lane]}
    );
    assign estimate[lane] = mode_qpsk ? PHASE_W'((angle_wide + 17'sd2) >>> 2)
                                      : PHASE_W'((angle_wide + 17'sd1) >>> 1);

    if (LANE == 0) begin : g_first
      assign previous = theta_last_q[STREAM];
    end else begin : g_inner
      assign previous = estimate[lane-1];
    end

    assign difference = estimate[lane] - previous;
    assign wrapped = mode_qpsk ? $signed(
        {{2{difference[13]}}, difference[13:0]}
    ) : $signed(
        {difference[14], difference[14:0]}
    );

    always_ff @(posedge clk) begin
      if (beat_en) begin
        step_a28[lane] <= unwrap_fade ? 16'sd0 : wrapped;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) theta_last_q[stream] <= '0;
    end else if (flush) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) theta_last_q[stream] <= '0;
    end else if (beat_en && unwrap_valid && !unwrap_fade) begin
      // a faded beat keeps the last estimate, so the first step after the fade bridges it
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        theta_last_q[stream] <= estimate[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
      end
    end
  end

  // prefix of the steps
  for (genvar lane = 0; lane < LANES; lane++) begin : g_prefix
    localparam int unsigned LANE = lane % SYM_PER_BEAT;
    if (LANE == 0) begin : g_copy
      assign level1[lane] = SUM_W'(step_a28[lane]);
    end else begin : g_add
      assign level1[lane] = SUM_W'(step_a28[lane]) + SUM_W'(step_a28[lane-1]);
    end

    always_ff @(posedge clk) begin
      if (beat_en) begin
        if (LANE < 2) level2_a29[lane] <= level1[lane];
        else level2_a29[lane] <= level1[lane] + level1[lane-2];
      end
    end

    if (LANE < 4) begin : g_keep
      assign level3[lane] = level2_a29[lane];
    end else begin : g_add4
      assign level3[lane] = level2_a29[lane] + level2_a29[lane-4];
    end
  end

  // unwrapped phase, one add per beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) phase_q[stream] <= '0;
    end else if (flush) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) phase_q[stream] <= '0;
    end else if (beat_en && phase_valid) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        phase_q[stream] <= phase_q[stream] + level3[stream*SYM_PER_BEAT+SYM_PER_BEAT-1][PHASE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      qpsk_a30 <= mode_qpsk;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        unwrap_phase[lane] <= phase_q[lane/SYM_PER_BEAT] + level3[lane][PHASE_W-1:0];
      end
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        move_a30[stream] <= level3[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
      end
    end
  end

  // slip flag
  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        unwrap_last[stream] <= unwrap_phase[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
        if (qpsk_a30) begin
          unwrap_slip[stream] <= (move_a30[stream] >= 8192) || (move_a30[stream] <= -8192);
        end else begin
          unwrap_slip[stream] <= (move_a30[stream] >= 16384) || (move_a30[stream] <= -16384);
        end
      end
    end
  end

endmodule
