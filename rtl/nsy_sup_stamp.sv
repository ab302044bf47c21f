module nsy_sup_stamp
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [      TIME_W-1:0] time_in,
    input  logic                    ddc_stamp_valid,
    input  logic [      DIDX_W-1:0] ddc_stamp_didx,
    input  logic                    fsy_stamp_start,
    input  logic                    fsy_stamp_detected,
    input  logic [      DIDX_W-1:0] fsy_stamp_didx,
    input  logic [      SIDX_W-1:0] fsy_stamp_sidx,
    input  logic [        MU_W-1:0] fsy_stamp_mu,
    input  logic [      FNUM_W-1:0] fsy_stamp_fnum,
    input  logic [             2:0] fsy_stamp_lane,
    input  logic [            18:0] csr_stamp_recip,
    output logic                    stamp_valid,
    output logic [      FNUM_W-1:0] stamp_frame,
    output logic [      TIME_W-1:0] stamp_time,
    output logic [STAMP_FRAC_W-1:0] stamp_frac,
    output logic [      SIDX_W-1:0] stamp_sidx
);

  localparam int unsigned LOG_DEPTH = 1 << DIDX_W;
  localparam int unsigned OFFSET_W = SIDX_W + MU_W + 2;

  logic log_write_q;
  logic [DIDX_W-1:0] log_waddr_q;
  logic [TIME_W-1:0] log_wdata_q;

  logic start_s1_q;
  logic [DIDX_W-1:0] didx_s1_q;
  logic [SIDX_W-1:0] sidx_s1_q;
  logic [MU_W-1:0] mu_s1_q;
  logic [FNUM_W-1:0] fnum_s1_q;
  logic [2:0] lane_s1_q;
  logic detected_s1_q;
  logic [18:0] recip_s1_q;

  logic start_s2_q;
  logic [DIDX_W-1:0] didx_s2_q;
  logic [OFFSET_W-1:0] pos_s2_q;
  logic [FNUM_W-1:0] fnum_s2_q;

  logic start_s3_q;
  logic [SIDX_W-1:0] sidx_s3_q;
  logic [MU_W-1:0] mu_s3_q;
  logic [FNUM_W-1:0] fnum_s3_q;

  logic [DIDX_W-1:0] read_didx;
  logic [TIME_W-1:0] log_rdata;

  logic valid_q;
  logic [FNUM_W-1:0] frame_q;
  logic [TIME_W-1:0] time_q;
  logic [STAMP_FRAC_W-1:0] frac_q;
  logic [SIDX_W-1:0] sidx_q;

  // log write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_write_q <= 1'b0;
    end else begin
      log_write_q <= ddc_stamp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ddc_stamp_valid) begin
      log_waddr_q <= ddc_stamp_didx;
      log_wdata_q <= time_in;
    end
  end

  // frame start capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1_q <= 1'b0;
      start_s2_q <= 1'b0;
      start_s3_q <= 1'b0;
    end else begin
      start_s1_q <= fsy_stamp_start;
      start_s2_q <= start_s1_q;
      start_s3_q <= start_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fsy_stamp_start) begin
      didx_s1_q <= fsy_stamp_didx;
      sidx_s1_q <= fsy_stamp_sidx;
      mu_s1_q <= fsy_stamp_mu;
      fnum_s1_q <= fsy_stamp_fnum;
      lane_s1_q <= fsy_stamp_lane;
      detected_s1_q <= fsy_stamp_detected;
      recip_s1_q <= csr_stamp_recip;
    end
  end

  // Move from symbol 0 of the beat to the frame's first symbol. The flywheel reports the
  // frame number of lane 0 of the tagged beat, which belongs to the previous frame unless the
  // frame starts there. A detection tags a later beat that already carries the new frame.
  always_ff @(posedge clk) begin
    if (start_s1_q) begin
      didx_s2_q <= didx_s1_q;
      pos_s2_q  <= OFFSET_W'({sidx_s1_q, mu_s1_q}) + OFFSET_W'(lane_s1_q) * OFFSET_W'(recip_s1_q);
      fnum_s2_q <= fnum_s1_q + FNUM_W'((lane_s1_q != '0) && !detected_s1_q);
    end
  end

  assign read_didx = didx_s2_q + DIDX_W'(pos_s2_q[OFFSET_W-1:SIDX_W+MU_W]);

  always_ff @(posedge clk) begin
    if (start_s2_q) begin
      sidx_s3_q <= pos_s2_q[SIDX_W+MU_W-1:MU_W];
      mu_s3_q   <= pos_s2_q[MU_W-1:0];
      fnum_s3_q <= fnum_s2_q;
    end
  end

  nsy_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(TIME_W)
  ) u_log (
      .clk    (clk),
      .wr_en  (log_write_q),
      .wr_addr(log_waddr_q),
      .wr_data(log_wdata_q),
      .rd_en  (start_s2_q),
      .rd_addr(read_didx),
      .rd_data(log_rdata)
  );

  // stamp outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      frame_q <= '0;
      time_q  <= '0;
      frac_q  <= '0;
      sidx_q  <= '0;
    end else begin
      valid_q <= start_s3_q;
      if (start_s3_q) begin
        frame_q <= fnum_s3_q;
        time_q  <= log_rdata;
        frac_q  <= mu_s3_q;
        sidx_q  <= sidx_s3_q;
      end
    end
  end

  assign stamp_valid = valid_q;
  assign stamp_frame = frame_q;
  assign stamp_time  = time_q;
  assign stamp_frac  = frac_q;
  assign stamp_sidx  = sidx_q;

endmodule
