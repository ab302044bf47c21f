module nsy_ddc_hb
  import nsy_pkg::*;
  import nsy_ddc_coef_pkg::*;
#(
    parameter  int unsigned IN_SMP  = 16,
    parameter  int unsigned DATA_W  = 14,
    parameter  int unsigned SIDE_W  = TAG_W + 1,
    localparam int unsigned OUT_SMP = (IN_SMP > 1) ? IN_SMP / 2 : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ddc_hb_flush,
    input  logic                     ddc_hb_accept,
    input  logic                     ddc_hb_en,
    input  logic                     in_hb_valid,
    input  logic                     in_hb_smp_valid,
    input  logic        [SIDE_W-1:0] in_hb_side,
    input  logic signed [DATA_W-1:0] in_hb_re        [STREAMS][ IN_SMP],
    input  logic signed [DATA_W-1:0] in_hb_im        [STREAMS][ IN_SMP],
    output logic                     hb_out_valid,
    output logic                     hb_out_smp_valid,
    output logic        [SIDE_W-1:0] hb_out_side,
    output logic signed [DATA_W-1:0] hb_out_re       [STREAMS][OUT_SMP],
    output logic signed [DATA_W-1:0] hb_out_im       [STREAMS][OUT_SMP]
);

  localparam int unsigned HIST_LEN = 14;
  localparam int unsigned WIN_LEN = HIST_LEN + IN_SMP;
  localparam int unsigned RAILS = 2 * STREAMS;
  localparam int unsigned PRE_W = DATA_W + 1;
  localparam int unsigned PROD_W = PRE_W + HB_COEF_W;
  localparam int unsigned SUM_W = PROD_W + 2;

  typedef logic signed [DATA_W-1:0] data_t;

  logic stage_step;
  logic smp_step;
  logic pair_odd_q;

  // rail index: 2 * stream + (0 re, 1 im)
  data_t hist_q[RAILS][HIST_LEN];
  data_t window[RAILS][WIN_LEN];

  logic [4:1] valid_q;
  logic [4:1] smp_valid_q;
  logic [SIDE_W-1:0] side_q[4:1];

  data_t center_h1_q[RAILS][OUT_SMP];
  logic signed [PRE_W-1:0] pre_h1_q[RAILS][OUT_SMP][HB_UNIQUE];
  logic signed [PROD_W-1:0] center_h2_q[RAILS][OUT_SMP];
  logic signed [PROD_W-1:0] prod_h2_q[RAILS][OUT_SMP][HB_UNIQUE];
  logic signed [SUM_W-1:0] sum_a_h3_q[RAILS][OUT_SMP];
  logic signed [SUM_W-1:0] sum_b_h3_q[RAILS][OUT_SMP];
  data_t out_h4_q[RAILS][OUT_SMP];

  function automatic data_t sat_data(input logic signed [SUM_W-16:0] value);
    if (value > $signed((SUM_W - 15)'(2 ** (DATA_W - 1) - 1))) begin
      return data_t'(2 ** (DATA_W - 1) - 1);
    end else if (value < -$signed((SUM_W - 15)'(2 ** (DATA_W - 1) - 1))) begin
      return -data_t'(2 ** (DATA_W - 1) - 1);
    end
    return value[DATA_W-1:0];
  endfunction

  assign stage_step = ddc_hb_accept && ddc_hb_en;
  assign smp_step   = stage_step && in_hb_valid && in_hb_smp_valid;

  // sample window, history then the new samples
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int idx = 0; idx < HIST_LEN; idx++) begin
        window[rail][idx] = hist_q[rail][idx];
      end
      for (int smp = 0; smp < IN_SMP; smp++) begin
        window[rail][HIST_LEN+smp] = rail[0] ? in_hb_im[rail/2][smp] : in_hb_re[rail/2][smp];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int idx = 0; idx < HIST_LEN; idx++) begin
          hist_q[rail][idx] <= '0;
        end
      end
    end else if (ddc_hb_flush) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int idx = 0; idx < HIST_LEN; idx++) begin
          hist_q[rail][idx] <= '0;
        end
      end
    end else if (smp_step) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int idx = 0; idx < HIST_LEN; idx++) begin
          hist_q[rail][idx] <= window[rail][idx+IN_SMP];
        end
      end
    end
  end

  // a one-sample stage filters on the odd sample of each pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_odd_q <= 1'b0;
    end else if (ddc_hb_flush) begin
      pair_odd_q <= 1'b0;
    end else if (smp_step) begin
      pair_odd_q <= !pair_odd_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      smp_valid_q <= '0;
    end else if (ddc_hb_flush) begin
      valid_q <= '0;
      smp_valid_q <= '0;
    end else if (stage_step) begin
      valid_q <= {valid_q[3:1], in_hb_valid};
      smp_valid_q <= {
        smp_valid_q[3:1], in_hb_valid && in_hb_smp_valid && ((IN_SMP > 1) || pair_odd_q)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (stage_step) begin
      side_q[1] <= in_hb_side;
      for (int stage = 2; stage <= 4; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // h1, symmetric pre-adds around the centre tap
  always_ff @(posedge clk) begin
    if (stage_step) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int out = 0; out < OUT_SMP; out++) begin
          int centre;
          centre = (IN_SMP > 1) ? 2 * out + 8 : 7;
          center_h1_q[rail][out] <= window[rail][centre];
          for (int tap = 0; tap < HB_UNIQUE; tap++) begin
            pre_h1_q[rail][out][tap] <= PRE_W'(window[rail][centre-(2*tap+1)])
                                      + PRE_W'(window[rail][centre+(2*tap+1)]);
          end
        end
      end
    end
  end

  // h2, products
  always_ff @(posedge clk) begin
    if (stage_step) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int out = 0; out < OUT_SMP; out++) begin
          center_h2_q[rail][out] <= PROD_W'(center_h1_q[rail][out]) * PROD_W'(HB_CENTER);
          for (int tap = 0; tap < HB_UNIQUE; tap++) begin
            prod_h2_q[rail][out][tap] <= PROD_W'(pre_h1_q[rail][out][tap]) * PROD_W'(HB_COEF[tap]);
          end
        end
      end
    end
  end

  // h3 and h4, adder tree, rounding and saturation
  always_ff @(posedge clk) begin
    if (stage_step) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int out = 0; out < OUT_SMP; out++) begin
          sum_a_h3_q[rail][out] <= SUM_W'(center_h2_q[rail][out]) + SUM_W'(prod_h2_q[rail][out][0])
                                 + SUM_W'(prod_h2_q[rail][out][1]);
          sum_b_h3_q[rail][out] <= SUM_W'(prod_h2_q[rail][out][2]) + SUM_W'(prod_h2_q[rail][out][3]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_step) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int out = 0; out < OUT_SMP; out++) begin
          logic signed [SUM_W-1:0] total;
          total = sum_a_h3_q[rail][out] + sum_b_h3_q[rail][out] + SUM_W'(1 << (HB_SHIFT - 1));
          out_h4_q[rail][out] <= sat_data((SUM_W - 15)'(total >>> HB_SHIFT));
        end
      end
    end
  end

  assign hb_out_valid = valid_q[4];
  assign hb_out_smp_valid = smp_valid_q[4];
  assign hb_out_side = side_q[4];

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int out = 0; out < OUT_SMP; out++) begin
        hb_out_re[stream][out] = out_h4_q[2*stream][out];
        hb_out_im[stream][out] = out_h4_q[2*stream+1][out];
      end
    end
  end

endmodule
