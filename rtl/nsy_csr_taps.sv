module nsy_csr_taps
  import nsy_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             apb_taps_setup,
    input  logic        [EQ_TAP_INDEX_W-1:0] apb_taps_index,
    input  logic                             apb_taps_rail,
    input  logic                             apb_taps_write,
    input  logic        [      EQ_TAP_W-1:0] apb_taps_wdata,
    input  logic                             apb_taps_snap,
    input  logic                             apb_taps_load,
    input  eq_tap_rsp_t                      eq_taps_response,
    input  logic                             sup_taps_flush,
    output eq_tap_req_t                      taps_eq_request,
    output logic        [    APB_DATA_W-1:0] taps_apb_rdata,
    output logic                             taps_apb_pending,
    output logic                             taps_apb_dropped
);

  localparam int unsigned RAILS = 2;
  localparam logic [EQ_TAP_W-1:0] TAP_MOST_NEGATIVE = {1'b1, {(EQ_TAP_W - 1) {1'b0}}};
  localparam logic [EQ_TAP_W-1:0] TAP_LOWEST = {1'b1, {(EQ_TAP_W - 2) {1'b0}}, 1'b1};

  logic [EQ_TAP_INDEX_W-1:0] index_q;
  logic rail_q;
  logic [RAILS-1:0] write_q;
  logic [EQ_TAP_W-1:0] wdata_q;
  logic snap_q;
  logic load_q;
  logic dropped_q;
  logic load_in_flight;
  logic [EQ_TAP_W-1:0] read_value;

  // entry and rail, held from the setup clock until the next window access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      rail_q  <= 1'b0;
    end else if (apb_taps_setup) begin
      index_q <= apb_taps_index;
      rail_q  <= apb_taps_rail;
    end
  end

  // staging write, one clock after the completing clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      write_q <= apb_taps_write ? (rail_q ? 2'b10 : 2'b01) : 2'b00;
    end
  end

  // -2^23 is outside the accumulator range, so it is taken as -(2^23 - 1)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdata_q <= '0;
    end else if (apb_taps_write) begin
      wdata_q <= (apb_taps_wdata == TAP_MOST_NEGATIVE) ? TAP_LOWEST : apb_taps_wdata;
    end
  end

  // snapshot and load commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= 1'b0;
      load_q <= 1'b0;
    end else begin
      snap_q <= apb_taps_snap;
      load_q <= apb_taps_load;
    end
  end

  always_comb begin
    taps_eq_request = '0;
    taps_eq_request.snap = snap_q;
    taps_eq_request.load = load_q;
    taps_eq_request.write = write_q;
    taps_eq_request.index = index_q;
    taps_eq_request.data_re = wdata_q;
    taps_eq_request.data_im = wdata_q;
  end

  // read data, sign-extended
  assign read_value = rail_q ? eq_taps_response.data_im : eq_taps_response.data_re;
  assign taps_apb_rdata = APB_DATA_W'(signed'(read_value));

  // nsy_eq shows the load as pending from the clock after the request, and ignores a
  // request in a flush clock
  assign load_in_flight = eq_taps_response.load_pending || load_q;
  assign taps_apb_pending = eq_taps_response.load_pending || (load_q && !sup_taps_flush);

  // a flush drops a pending load, kept until the next request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (load_in_flight && sup_taps_flush) begin
      dropped_q <= 1'b1;
    end else if (load_q) begin
      dropped_q <= 1'b0;
    end
  end

  assign taps_apb_dropped = dropped_q;

endmodule
