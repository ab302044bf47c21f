module nsy_cpe_unwrap_formal
  import nsy_pkg::*;
#(
    parameter bit QPSK = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               beat_en,
    input logic               flush,
    input logic [PHASE_W-1:0] unwrap_angle[STREAMS*SYM_PER_BEAT],
    input logic               unwrap_fade
);

  localparam int unsigned LANES = STREAMS * SYM_PER_BEAT;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned ANGLE_AGE = 27;
  localparam int unsigned PHASE_AGE = 29;
  localparam int unsigned LAST_AGE = 31;
  localparam logic signed [PHASE_W-1:0] HALF_STEP = QPSK ? 16'sd8192 : 16'sd16384;

  logic [PHASE_W-1:0] unwrap_phase[LANES];
  logic [PHASE_W-1:0] unwrap_last[STREAMS];
  logic [STREAMS-1:0] unwrap_slip;
  logic [COUNT_W-1:0] count_q;
  logic started = 1'b0;

  // ages of the unwrap stage inside nsy_cpe
  nsy_cpe_unwrap dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_en     (beat_en),
      .flush       (flush),
      .mode_qpsk   (QPSK),
      .unwrap_angle(unwrap_angle),
      .unwrap_valid(count_q > COUNT_W'(ANGLE_AGE)),
      .unwrap_fade (unwrap_fade),
      .phase_valid (count_q > COUNT_W'(PHASE_AGE)),
      .unwrap_phase(unwrap_phase),
      .unwrap_last (unwrap_last),
      .unwrap_slip (unwrap_slip)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else if (beat_en && (count_q != '1)) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // nsy_cpe accepts no beat while flushing
  always_comb begin
    if (!started) assume (!rst_n);
    if (flush) assume (!beat_en);
  end

  // unwrapped phase of symbol 7 at the previous beat
  logic have_previous_q;
  logic [PHASE_W-1:0] previous_q[STREAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_previous_q <= 1'b0;
      for (int stream = 0; stream < STREAMS; stream++) previous_q[stream] <= '0;
    end else if (flush) begin
      have_previous_q <= 1'b0;
    end else if (beat_en && count_q > COUNT_W'(LAST_AGE)) begin
      have_previous_q <= 1'b1;
      for (int stream = 0; stream < STREAMS; stream++) previous_q[stream] <= unwrap_last[stream];
    end
  end

  // the move is checked in the cycle that accepts the next beat, as the bound checker does
  logic check;
  logic [STREAMS-1:0] move_ok;

  assign check = beat_en && count_q > COUNT_W'(LAST_AGE) && have_previous_q;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      logic signed [PHASE_W-1:0] move;
      move = $signed(unwrap_last[stream] - previous_q[stream]);
      move_ok[stream] = (move < HALF_STEP) && (move > -HALF_STEP);
    end
  end

  // less than pi/M between beats unless flagged
  always_comb begin
    if (rst_n && started && check) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        assert (move_ok[stream] || unwrap_slip[stream]);
      end
    end
  end

  // pipeline relations that make the step inductive
  always_comb begin
    if (rst_n && started && count_q > COUNT_W'(PHASE_AGE + 1)) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        assert (unwrap_phase[stream*SYM_PER_BEAT+SYM_PER_BEAT-1] == dut.phase_q[stream]);
      end
    end
    if (rst_n && started && count_q > COUNT_W'(LAST_AGE)) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        assert (unwrap_phase[stream*SYM_PER_BEAT+SYM_PER_BEAT-1] - unwrap_last[stream] ==
                dut.move_a30[stream][PHASE_W-1:0]);
      end
      assert (dut.qpsk_a30 == QPSK);
    end
    if (rst_n && started && have_previous_q) begin
      assert (count_q > COUNT_W'(LAST_AGE));
      assert (move_ok[0] || unwrap_slip[0]);
      assert (move_ok[1] || unwrap_slip[1]);
    end
  end

endmodule
