module nsy_tr_pos
  import nsy_pkg::*;
#(
    parameter int unsigned OUTS = 17
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       beat_en,
    input  logic                       flush,
    input  logic [     18:0]           cfg_step_recip,
    input  logic                       win_live,
    input  logic [NCO_W-1:0]           nco_pos_neg_phase,
    input  logic [NCO_W+3:0]           nco_pos_advance,
    output logic                       pos_live_p3,
    output logic [      4:0]           pos_count_p3,
    output logic                       pos_centre_p3,
    output logic [ OUTS-1:0][     3:0] pos_base_p3,
    output logic [ OUTS-1:0][MU_W-1:0] pos_mu_p3
);

  localparam int unsigned RECIP_W = 19;
  localparam int unsigned ETA_W = NCO_W - 1;
  localparam int unsigned ETAH_W = ETA_W - 13;
  localparam int unsigned Q_W = ETAH_W + RECIP_W;
  localparam int unsigned KR_W = RECIP_W + 4;
  localparam int unsigned P_W = KR_W + 1;
  localparam int unsigned POSITION_W = 20;

  logic [ETA_W-1:0] eta;
  logic [NCO_W+3:0] ahead;
  logic [4:0] count;

  logic live_p1, live_p2;
  logic [4:0] count_p1, count_p2;
  logic centre_p1, centre_p2;
  logic [ETAH_W-1:0] etah_p1;
  logic [Q_W-1:0] q_p2;
  logic [OUTS-1:0][KR_W-1:0] kr_p2;
  logic [OUTS-1:0][P_W-1:0] pos_sum;

  // first crossing and count
  assign eta   = nco_pos_neg_phase[ETA_W-1:0];
  assign ahead = nco_pos_advance - (NCO_W + 4)'(eta) - (NCO_W + 4)'(1);

  always_comb begin
    if (nco_pos_advance > (NCO_W + 4)'(eta)) begin
      count = 5'(ahead >> ETA_W) + 5'd1;
      if (count > 5'(OUTS)) count = 5'(OUTS);
    end else begin
      count = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_p1 <= 1'b0;
      live_p2 <= 1'b0;
      pos_live_p3 <= 1'b0;
    end else if (flush) begin
      live_p1 <= 1'b0;
      live_p2 <= 1'b0;
      pos_live_p3 <= 1'b0;
    end else if (beat_en) begin
      live_p1 <= win_live;
      live_p2 <= live_p1;
      pos_live_p3 <= live_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      count_p1  <= count;
      centre_p1 <= ~nco_pos_neg_phase[NCO_W-1];
      etah_p1   <= eta[ETA_W-1:13];
    end
  end

  // fractional offset of the first output
  always_ff @(posedge clk) begin
    if (beat_en) begin
      q_p2 <= Q_W'(etah_p1) * Q_W'(cfg_step_recip);
      count_p2 <= count_p1;
      centre_p2 <= centre_p1;
      for (int k = 0; k < OUTS; k++) begin
        kr_p2[k] <= KR_W'(k) * KR_W'(cfg_step_recip);
      end
    end
  end

  // output positions
  always_comb begin
    for (int k = 0; k < OUTS; k++) begin
      pos_sum[k] = P_W'(q_p2 >> 18) + P_W'(kr_p2[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      pos_count_p3  <= count_p2;
      pos_centre_p3 <= centre_p2;
      for (int k = 0; k < OUTS; k++) begin
        if ((pos_sum[k] >> 1) > P_W'((1 << POSITION_W) - 1)) begin
          pos_base_p3[k] <= 4'hf;
          pos_mu_p3[k]   <= '1;
        end else begin
          pos_base_p3[k] <= pos_sum[k][POSITION_W:MU_W+1];
          pos_mu_p3[k]   <= pos_sum[k][MU_W:1];
        end
      end
    end
  end

endmodule
