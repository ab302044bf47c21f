module nsy_csr_capture
  import nsy_pkg::*;
#(
    localparam int unsigned ROWS = 512,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned SAMPLE_W = 2 * SMP_W,
    localparam int unsigned LINE_W = SMP_PER_BEAT * SAMPLE_W,
    localparam int unsigned INDEX_W = ROW_W + $clog2(SMP_PER_BEAT),
    localparam int unsigned TAP_W = 3,
    localparam int unsigned HALF_W = SYM_PER_BEAT * SAMPLE_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the sample arrays of a tap beat are captured
    input  logic                    ain_capture_valid,
    input  smp_beat_t               ain_capture_beat,
    input  logic                    ddc_capture_valid,
    input  smp_beat_t               ddc_capture_beat,
    input  logic                    pol_capture_valid,
    input  smp_beat_t               pol_capture_beat,
    input  logic                    tr_capture_valid,
    input  t2_beat_t                tr_capture_beat,
    input  logic                    cpe_capture_valid,
    input  sym_beat_t               cpe_capture_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [  TAP_W-1:0] csr_capture_tap,
    input  logic                    csr_capture_stream,
    input  logic      [  ROW_W-1:0] csr_capture_pre,
    input  logic                    csr_capture_fade_en,
    input  logic                    csr_capture_loss_en,
    input  logic                    csr_capture_arm,
    input  logic                    csr_capture_trigger,
    input  logic                    sup_capture_fade,
    input  logic                    sup_capture_loss,
    input  logic                    sup_capture_flush,
    input  logic                    csr_capture_read,
    input  logic      [INDEX_W-1:0] csr_capture_index,
    output logic      [       31:0] capture_csr_rdata,
    output logic                    capture_csr_busy,
    output logic      [        1:0] capture_csr_state,
    output logic      [INDEX_W-1:0] capture_csr_start,
    output logic                    capture_csr_done,
    output logic                    capture_csr_half
);

  typedef enum logic [TAP_W-1:0] {
    TAP_AIN     = 3'd0,
    TAP_DDC     = 3'd1,
    TAP_POL     = 3'd2,
    TAP_TR      = 3'd3,
    TAP_SYMBOLS = 3'd4
  } capture_tap_e;

  typedef enum logic [1:0] {
    CAP_IDLE      = 2'd0,
    CAP_ARMED     = 2'd1,
    CAP_TRIGGERED = 2'd2,
    CAP_DONE      = 2'd3
  } capture_state_e;

  capture_state_e state_q;
  logic tap_valid_q;
  logic [LINE_W-1:0] tap_line_q;
  logic tap_valid;
  cplx_t [SMP_PER_BEAT-1:0] tap_samples;
  logic symbol_tap;
  logic symbol_upper_q;
  logic symbol_upper;
  logic symbol_restart;
  logic half_q;
  logic reserved_tap;
  logic held_q;
  logic held;
  cplx_t [SYM_PER_BEAT-1:0] tap_symbols;
  logic line_lower_en;
  logic line_upper_en;
  logic [ROW_W-1:0] write_row_q;
  logic [ROW_W:0] fill_q;
  logic [ROW_W:0] remain_q;
  logic [ROW_W-1:0] start_row_q;
  logic done_q;
  logic write;
  logic [ROW_W:0] fill_now;
  logic [ROW_W:0] pre_used;
  logic trigger;
  logic ram_en;
  logic [ROW_W-1:0] ram_addr;
  logic [LINE_W-1:0] ram_rdata;
  logic [$clog2(SMP_PER_BEAT)-1:0] read_lane_q;
  logic [SAMPLE_W-1:0] read_sample;

  // tap select
  always_comb begin
    tap_valid   = 1'b0;
    tap_samples = '0;
    case (csr_capture_tap)
      TAP_AIN: begin
        tap_valid   = ain_capture_valid;
        tap_samples = csr_capture_stream ? ain_capture_beat.y : ain_capture_beat.x;
      end
      TAP_DDC: begin
        tap_valid   = ddc_capture_valid;
        tap_samples = csr_capture_stream ? ddc_capture_beat.y : ddc_capture_beat.x;
      end
      TAP_POL: begin
        tap_valid   = pol_capture_valid;
        tap_samples = csr_capture_stream ? pol_capture_beat.y : pol_capture_beat.x;
      end
      TAP_TR: begin
        tap_valid   = tr_capture_valid;
        tap_samples = csr_capture_stream ? tr_capture_beat.y : tr_capture_beat.x;
      end
      TAP_SYMBOLS: begin
        tap_valid = cpe_capture_valid && symbol_upper;
      end
      default: begin
        tap_valid = 1'b0;
      end
    endcase
  end

  // symbol pairing
  // the arm and the flush clear the pairing in their own clock, so a symbol
  // beat presented with them already fills the lower half of a new row
  assign symbol_tap     = csr_capture_tap == TAP_SYMBOLS;
  assign symbol_restart = csr_capture_arm || sup_capture_flush;
  assign symbol_upper   = symbol_upper_q && !symbol_restart;
  assign tap_symbols    = csr_capture_stream ? cpe_capture_beat.y : cpe_capture_beat.x;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_upper_q <= 1'b0;
    end else if (!symbol_tap || symbol_restart || cpe_capture_valid) begin
      symbol_upper_q <= symbol_tap && cpe_capture_valid && !symbol_upper;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= tap_valid && !held;
    end
  end

  // row register, the symbol tap loads one half per beat
  assign line_lower_en = symbol_tap ? cpe_capture_valid && !symbol_upper : tap_valid;
  assign line_upper_en = symbol_tap ? cpe_capture_valid && symbol_upper : tap_valid;

  always_ff @(posedge clk) begin
    if (line_lower_en) begin
      tap_line_q[HALF_W-1:0] <= symbol_tap ? tap_symbols : tap_samples[SYM_PER_BEAT-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (line_upper_en) begin
      tap_line_q[LINE_W-1:HALF_W] <= symbol_tap ? tap_symbols : tap_samples[SMP_PER_BEAT-1:SYM_PER_BEAT];
    end
  end

  // ring of rows, the trigger keeps the pre-trigger rows and fills the rest
  assign write = tap_valid_q && (state_q == CAP_ARMED || state_q == CAP_TRIGGERED);
  assign fill_now = (write && fill_q != (ROW_W + 1)'(ROWS)) ? fill_q + 1'b1 : fill_q;
  assign pre_used = (fill_now < {1'b0, csr_capture_pre}) ? fill_now : {1'b0, csr_capture_pre};
  assign reserved_tap = csr_capture_tap > TAP_SYMBOLS;

  // the arm ends a hold in its own clock, so a beat presented with the arm
  // still opens the new capture
  assign held = (held_q && !csr_capture_arm) || reserved_tap;
  assign trigger = (state_q == CAP_ARMED) && !csr_capture_arm && !held
      && (csr_capture_trigger || (csr_capture_fade_en && sup_capture_fade)
          || (csr_capture_loss_en && sup_capture_loss));

  // a reserved tap holds a running capture until the next arm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (csr_capture_arm || reserved_tap) begin
      held_q <= !csr_capture_arm && (state_q == CAP_ARMED || state_q == CAP_TRIGGERED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CAP_IDLE;
      write_row_q <= '0;
      fill_q <= '0;
      remain_q <= '0;
      start_row_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (write) begin
        write_row_q <= write_row_q + 1'b1;
      end
      if (csr_capture_arm) begin
        state_q <= reserved_tap ? CAP_IDLE : CAP_ARMED;
        fill_q  <= '0;
      end else if (trigger) begin
        state_q <= CAP_TRIGGERED;
        start_row_q <= (write ? write_row_q + 1'b1 : write_row_q) - ROW_W'(pre_used);
        remain_q <= (ROW_W + 1)'(ROWS) - pre_used;
      end else if (state_q == CAP_ARMED) begin
        fill_q <= fill_now;
      end else if (state_q == CAP_TRIGGERED && write) begin
        remain_q <= remain_q - 1'b1;
        if (remain_q == (ROW_W + 1)'(1)) begin
          state_q <= CAP_DONE;
          done_q  <= 1'b1;
        end
      end
    end
  end

  // trigger inside a symbol row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (csr_capture_arm || trigger) begin
      half_q <= !csr_capture_arm && symbol_tap && symbol_upper;
    end
  end

  // one port, written while capturing and read by the register slave otherwise
  assign ram_en   = write || csr_capture_read;
  assign ram_addr = write ? write_row_q : csr_capture_index[INDEX_W-1-:ROW_W];

  nsy_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write),
      .addr (ram_addr),
      .wdata(tap_line_q),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (csr_capture_read) begin
      read_lane_q <= csr_capture_index[$clog2(SMP_PER_BEAT)-1:0];
    end
  end

  assign read_sample = ram_rdata[read_lane_q*SAMPLE_W+:SAMPLE_W];
  assign capture_csr_rdata = {
    {(16 - SMP_W) {read_sample[SAMPLE_W-1]}},
    read_sample[SAMPLE_W-1:SMP_W],
    {(16 - SMP_W) {read_sample[SMP_W-1]}},
    read_sample[SMP_W-1:0]
  };

  assign capture_csr_busy = (state_q == CAP_ARMED) || (state_q == CAP_TRIGGERED);
  assign capture_csr_state = state_q;
  assign capture_csr_start = {start_row_q, {$clog2(SMP_PER_BEAT) {1'b0}}};
  assign capture_csr_done = done_q;
  assign capture_csr_half = half_q;

endmodule
