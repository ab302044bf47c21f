module nsy_llr_count
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    beat_en,
    input  logic                    qpsk,
    input  logic                    frame_count_valid_l3,
    input  logic                    frame_count_start_l3,
    input  logic                    frame_count_close_after_l3,
    input  logic [             6:0] frame_count_zeros_l3,
    input  logic [             5:0] frame_count_placed_l3,
    input  logic [LLR_PER_BEAT-1:0] frame_count_forced_l3,
    output logic [            31:0] count_sts_erased_frames,
    output logic [            31:0] count_sts_erased_symbols
);

  localparam int unsigned ERASED_W = 8;

  logic take;
  logic [LLR_PER_BEAT-1:0] placed_mask;
  logic [5:0] forced_llrs;
  logic beat_placed;
  logic beat_live;
  logic frame_placed;
  logic frame_live;
  logic [1:0] frames_ended;

  logic open_q;
  logic placed_q;
  logic live_q;
  logic add_valid_l4_q;
  logic [ERASED_W-1:0] add_llrs_l4_q;
  logic [ERASED_W-1:0] add_symbols;
  logic [1:0] add_frames_l4_q;
  logic [31:0] erased_frames_q;
  logic [31:0] erased_symbols_q;

  assign take = beat_en && frame_count_valid_l3;

  // forced and filled llrs of the beat
  always_comb begin
    forced_llrs = '0;
    for (int s = 0; s < LLR_PER_BEAT; s++) begin
      placed_mask[s] = 6'(s) < frame_count_placed_l3;
      if (placed_mask[s] && frame_count_forced_l3[s]) begin
        forced_llrs = forced_llrs + 6'd1;
      end
    end
  end

  assign beat_placed = (frame_count_placed_l3 != '0) || (frame_count_zeros_l3 != '0);
  assign beat_live = |(placed_mask & ~frame_count_forced_l3);

  // a start ends the previous frame ahead of the lanes, an idle lane ends the frame after them
  assign frame_placed = frame_count_start_l3 ? beat_placed : (placed_q || beat_placed);
  assign frame_live = frame_count_start_l3 ? beat_live : (live_q || beat_live);

  always_comb begin
    frames_ended = '0;
    if (frame_count_start_l3 && open_q && placed_q && !live_q) begin
      frames_ended = frames_ended + 2'd1;
    end
    if (frame_count_close_after_l3 && (open_q || frame_count_start_l3) && frame_placed &&
        !frame_live) begin
      frames_ended = frames_ended + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      placed_q <= 1'b0;
      live_q   <= 1'b0;
    end else if (flush) begin
      open_q   <= 1'b0;
      placed_q <= 1'b0;
      live_q   <= 1'b0;
    end else if (take) begin
      open_q   <= (open_q || frame_count_start_l3) && !frame_count_close_after_l3;
      placed_q <= frame_placed;
      live_q   <= frame_live;
    end
  end

  // l4 increments, the frame closed by a flush counted in its first clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_l4_q  <= 1'b0;
      add_llrs_l4_q   <= '0;
      add_frames_l4_q <= '0;
    end else if (flush) begin
      add_valid_l4_q  <= open_q && placed_q && !live_q;
      add_llrs_l4_q   <= '0;
      add_frames_l4_q <= (open_q && placed_q && !live_q) ? 2'd1 : 2'd0;
    end else begin
      add_valid_l4_q  <= take;
      add_llrs_l4_q   <= take ? ERASED_W'(forced_llrs) + ERASED_W'(frame_count_zeros_l3) : '0;
      add_frames_l4_q <= take ? frames_ended : 2'd0;
    end
  end

  // running counts, never cleared by a flush
  assign add_symbols = qpsk ? {1'b0, add_llrs_l4_q[ERASED_W-1:1]} : add_llrs_l4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_frames_q  <= '0;
      erased_symbols_q <= '0;
    end else if (add_valid_l4_q) begin
      erased_frames_q  <= erased_frames_q + 32'(add_frames_l4_q);
      erased_symbols_q <= erased_symbols_q + 32'(add_symbols);
    end
  end

  assign count_sts_erased_frames  = erased_frames_q;
  assign count_sts_erased_symbols = erased_symbols_q;

endmodule
