module nsy_eq_win
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        sup_win_flush,
    input  logic        win_tap_advance,
    input  eq_tap_req_t csr_win_request,
    input  taps_t       tap_win_taps,
    output logic        win_tap_load,
    output taps_t       win_tap_staging,
    output eq_tap_rsp_t win_csr_response
);

  acc_t [TAP_COUNT-1:0] snapshot_q;
  acc_t [TAP_COUNT-1:0] staging_q;
  acc_t read_q;
  logic pending_q;
  logic index_valid;

  assign index_valid = csr_win_request.index < EQ_TAP_INDEX_W'(TAP_COUNT);

  // -2^23 is stored as -(2^23 - 1), so a load keeps the accumulator range
  function automatic logic signed [ACC_W-1:0] staging_value(input logic signed [ACC_W-1:0] data);
    if (data == {1'b1, {(ACC_W - 1) {1'b0}}}) return -ACC_MAX;
    return data;
  endfunction

  // snapshot, all taps of one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (csr_win_request.snap) begin
      snapshot_q <= tap_win_taps;
    end
  end

  // staging buffer, written per rail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else if (index_valid) begin
      if (csr_win_request.write[0]) begin
        staging_q[csr_win_request.index].re <= staging_value(csr_win_request.data_re);
      end
      if (csr_win_request.write[1]) begin
        staging_q[csr_win_request.index].im <= staging_value(csr_win_request.data_im);
      end
    end
  end

  // load request, applied with the next accepted beat
  assign win_tap_load = pending_q && win_tap_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (sup_win_flush) begin
      pending_q <= 1'b0;
    end else if (win_tap_load) begin
      pending_q <= 1'b0;
    end else if (csr_win_request.load) begin
      pending_q <= 1'b1;
    end
  end

  assign win_tap_staging = staging_q;

  // read port, registered so that the entry select ends at a register of this unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (index_valid) begin
      read_q <= snapshot_q[csr_win_request.index];
    end else begin
      read_q <= '0;
    end
  end

  always_comb begin
    win_csr_response.load_pending = pending_q;
    win_csr_response.data_re = read_q.re;
    win_csr_response.data_im = read_q.im;
  end

endmodule
