module nsy_tr_ted
  import nsy_pkg::*;
#(
    parameter int unsigned OUTS  = 17,
    parameter int unsigned ERR_W = 27
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    beat_en,
    input  logic                    flush,
    input  logic                    farrow_ted_live,
    input  logic        [      4:0] farrow_ted_count,
    input  logic                    farrow_ted_centre,
    input  logic                    farrow_ted_fade,
    input  logic        [TAG_W-1:0] farrow_ted_tag,
    input  cplx_t       [ OUTS-1:0] farrow_ted_x,
    input  cplx_t       [ OUTS-1:0] farrow_ted_y,
    output logic signed [ERR_W-1:0] ted_loop_error,
    output logic                    ted_loop_fade,
    output logic        [TAG_W-1:0] ted_loop_tag
);

  localparam int unsigned PAIRS = (OUTS + 1) / 2;
  localparam int unsigned DIFF_W = SMP_W + 1;
  localparam int unsigned PROD_W = DIFF_W + SMP_W + 1;
  localparam int unsigned GROUPS = (PAIRS + 2) / 3;

  typedef struct packed {
    logic signed [DIFF_W-1:0] diff_re;
    logic signed [DIFF_W-1:0] diff_im;
    logic signed [SMP_W-1:0]  mid_re;
    logic signed [SMP_W-1:0]  mid_im;
  } term_t;

  cplx_t [STREAMS-1:0] last, before_last;
  cplx_t [STREAMS-1:0][ OUTS+1:0] ext;

  term_t [STREAMS-1:0][PAIRS-1:0] term_t1;
  logic [PAIRS-1:0] use_t1, use_t2;
  logic fade_t1, fade_t2, fade_t3, fade_t4;
  logic [3:0] live_t;
  logic [TAG_W-1:0] tag_t1, tag_t2, tag_t3, tag_t4;
  logic [STREAMS-1:0][PAIRS-1:0][PROD_W-1:0] prod_t2;
  logic [PAIRS-1:0][PROD_W:0] pair_t3;
  logic [GROUPS-1:0][PROD_W+2:0] group_t4;

  // extended output list with the two previous outputs
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      ext[s][0] = before_last[s];
      ext[s][1] = last[s];
      for (int k = 0; k < OUTS; k++) begin
        ext[s][k+2] = (s == 0) ? farrow_ted_x[k] : farrow_ted_y[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= '0;
      before_last <= '0;
    end else if (flush) begin
      last <= '0;
      before_last <= '0;
    end else if (beat_en && farrow_ted_live) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (farrow_ted_count >= 5'd2) begin
          last[s] <= ext[s][farrow_ted_count+1];
          before_last[s] <= ext[s][farrow_ted_count];
        end else if (farrow_ted_count == 5'd1) begin
          last[s] <= ext[s][2];
          before_last[s] <= last[s];
        end
      end
    end
  end

  // differences of the centres around each transition
  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int j = 0; j < PAIRS; j++) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (farrow_ted_centre || (2 * j + 1 >= OUTS)) begin
            term_t1[s][j].diff_re <= DIFF_W'(ext[s][2*j+2].re) - DIFF_W'(ext[s][2*j].re);
            term_t1[s][j].diff_im <= DIFF_W'(ext[s][2*j+2].im) - DIFF_W'(ext[s][2*j].im);
            term_t1[s][j].mid_re  <= ext[s][2*j+1].re;
            term_t1[s][j].mid_im  <= ext[s][2*j+1].im;
          end else begin
            term_t1[s][j].diff_re <= DIFF_W'(ext[s][2*j+3].re) - DIFF_W'(ext[s][2*j+1].re);
            term_t1[s][j].diff_im <= DIFF_W'(ext[s][2*j+3].im) - DIFF_W'(ext[s][2*j+1].im);
            term_t1[s][j].mid_re  <= ext[s][2*j+2].re;
            term_t1[s][j].mid_im  <= ext[s][2*j+2].im;
          end
        end
        use_t1[j] <= farrow_ted_live &&
            (farrow_ted_centre ? (5'(2 * j) < farrow_ted_count) :
                                 (5'(2 * j + 1) < farrow_ted_count));
      end
      fade_t1 <= farrow_ted_fade;
      tag_t1  <= farrow_ted_tag;
    end
  end

  // products
  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int j = 0; j < PAIRS; j++) begin
        for (int s = 0; s < STREAMS; s++) begin
          prod_t2[s][j] <= PROD_W'(term_t1[s][j].diff_re) * PROD_W'(term_t1[s][j].mid_re) +
              PROD_W'(term_t1[s][j].diff_im) * PROD_W'(term_t1[s][j].mid_im);
        end
      end
      use_t2  <= use_t1;
      fade_t2 <= fade_t1;
      tag_t2  <= tag_t1;
    end
  end

  // sum over streams and symbols
  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int j = 0; j < PAIRS; j++) begin
        pair_t3[j] <= use_t2[j] ?
            (PROD_W + 1)'($signed(prod_t2[0][j])) + (PROD_W + 1)'($signed(prod_t2[1][j])) : '0;
      end
      fade_t3 <= fade_t2;
      tag_t3  <= tag_t2;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_t4[g] <= (PROD_W + 3)'($signed(pair_t3[3*g])) +
            ((3 * g + 1 < PAIRS) ? (PROD_W + 3)'($signed(pair_t3[3*g+1])) : '0) +
            ((3 * g + 2 < PAIRS) ? (PROD_W + 3)'($signed(pair_t3[3*g+2])) : '0);
      end
      fade_t4 <= fade_t3;
      tag_t4  <= tag_t3;
    end
  end

  // windows from before a reset or flush never reach the loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_t <= '0;
    end else if (flush) begin
      live_t <= '0;
    end else if (beat_en) begin
      live_t <= {live_t[2:0], farrow_ted_live};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_loop_error <= '0;
      ted_loop_fade  <= 1'b0;
      ted_loop_tag   <= '0;
    end else if (flush) begin
      ted_loop_error <= '0;
      ted_loop_fade  <= 1'b0;
      ted_loop_tag   <= '0;
    end else if (beat_en) begin
      ted_loop_error <= (fade_t4 || !live_t[3]) ? '0 : ERR_W'($signed(
          group_t4[0]
      )) + ERR_W'($signed(
          group_t4[1]
      )) + ERR_W'($signed(
          group_t4[2]
      ));
      ted_loop_fade <= fade_t4 && live_t[3];
      ted_loop_tag <= tag_t4;
    end
  end

endmodule
