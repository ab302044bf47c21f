module nsy_sup_fade
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      seq_fade_enable,
    // verilator lint_off UNUSEDSIGNAL
    // each block reads its own fields of the configuration
    input  sup_cfg_t                  csr_fade_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [DEC_LOG2_W-1:0] csr_fade_dec_log2,
    input  logic                      ddc_fade_valid,
    input  logic     [   POWER_W-1:0] ddc_fade_power,
    input  logic     [     TAG_W-1:0] ddc_fade_tag,
    output fade_t                     fade_dp_window,
    output logic                      fade_seq_open,
    output logic                      fade_seq_onset,
    output logic                      fade_seq_end
);

  localparam int unsigned REF_W = POWER_W + 8;
  localparam int unsigned HALF_W = POWER_W / 2;
  localparam int unsigned TH_W = 16;
  localparam int unsigned LEVEL_W = POWER_W + TH_W + 1;
  localparam int unsigned PP_W = HALF_W + TH_W;
  localparam logic [TAG_W-1:0] TAG_QUARTER = TAG_W'(1) << (TAG_W - 2);
  localparam int unsigned CLOSE_BASE_LOG2 = 8;
  localparam int unsigned CLOSE_MAX_LOG2 = TAG_W - 2;

  logic advance;

  logic s1_v_q;
  logic [POWER_W-1:0] s1_power_q;
  logic [TAG_W-1:0] s1_tag_q;
  logic [POWER_W-1:0] s1_ref_q;

  logic s2_v_q;
  logic [POWER_W-1:0] s2_power_q;
  logic [TAG_W-1:0] s2_tag_q;
  logic [HALF_W+TH_W-1:0] s2_lo_lo_q;
  logic [HALF_W+TH_W-1:0] s2_lo_hi_q;
  logic [HALF_W+TH_W:0] s2_hi_lo_q;
  logic [HALF_W+TH_W:0] s2_hi_hi_q;

  logic s3_v_q;
  logic [POWER_W-1:0] s3_power_q;
  logic [TAG_W-1:0] s3_tag_q;
  logic [LEVEL_W-1:0] s3_level_lo_q;
  logic [LEVEL_W-1:0] s3_level_hi_q;

  logic s4_v_q;
  logic [POWER_W-1:0] s4_power_q;
  logic [TAG_W-1:0] s4_tag_q;
  logic s4_low_q;
  logic s4_high_q;

  logic [TH_W:0] thresh_hi_q;
  logic [TAG_W-1:0] close_age_q;
  logic decide;
  logic [LEVEL_W-1:0] power_scaled;
  logic is_low;
  logic is_high;
  logic [3:0] window;
  logic [4:0] run_next;
  logic [TAG_W-1:0] first_tag;
  logic open_now;
  logic opening;
  logic ending;
  logic open_after;
  // verilator lint_off UNUSEDSIGNAL
  // only the top bits of the tag distances are tested
  logic [TAG_W-1:0] onset_age;
  logic [TAG_W-1:0] finish_age;
  // verilator lint_on UNUSEDSIGNAL

  logic ref_init_q;
  logic [REF_W-1:0] ref_q;
  logic [REF_W-1:0] ref_next;
  logic [3:0] run_q;
  logic [TAG_W-1:0] first_tag_q;
  fade_t window_q;
  logic onset_q;
  logic end_q;

  // sample pipeline, advanced by arrivals only
  assign advance = ddc_fade_valid && seq_fade_enable;
  // end level, registered to keep the add out of the multiply stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_hi_q <= '0;
    end else begin
      thresh_hi_q <= {1'b0, csr_fade_cfg.fade_thresh} + {1'b0, csr_fade_cfg.fade_hyst};
    end
  end

  // an ended window is held for 256 ddc-output beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_age_q <= TAG_W'(1) << CLOSE_MAX_LOG2;
    end else if (CLOSE_BASE_LOG2 + int'(csr_fade_dec_log2) >= CLOSE_MAX_LOG2) begin
      close_age_q <= TAG_W'(1) << CLOSE_MAX_LOG2;
    end else begin
      close_age_q <= TAG_W'(1) << (CLOSE_BASE_LOG2 + int'(csr_fade_dec_log2));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
      s3_v_q <= 1'b0;
      s4_v_q <= 1'b0;
    end else if (!seq_fade_enable) begin
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
      s3_v_q <= 1'b0;
      s4_v_q <= 1'b0;
    end else if (advance) begin
      s1_v_q <= 1'b1;
      s2_v_q <= s1_v_q;
      s3_v_q <= s2_v_q;
      s4_v_q <= s3_v_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_power_q <= ddc_fade_power;
      s1_tag_q <= ddc_fade_tag;
      s1_ref_q <= ref_q[REF_W-1:8];
      s2_power_q <= s1_power_q;
      s2_tag_q <= s1_tag_q;
      s2_lo_lo_q <= PP_W'(s1_ref_q[HALF_W-1:0]) * PP_W'(csr_fade_cfg.fade_thresh);
      s2_lo_hi_q <= PP_W'(s1_ref_q[POWER_W-1:HALF_W]) * PP_W'(csr_fade_cfg.fade_thresh);
      s2_hi_lo_q <= (PP_W + 1)'(s1_ref_q[HALF_W-1:0]) * (PP_W + 1)'(thresh_hi_q);
      s2_hi_hi_q <= (PP_W + 1)'(s1_ref_q[POWER_W-1:HALF_W]) * (PP_W + 1)'(thresh_hi_q);
      s3_power_q <= s2_power_q;
      s3_tag_q <= s2_tag_q;
      s3_level_lo_q <= LEVEL_W'(s2_lo_lo_q) + (LEVEL_W'(s2_lo_hi_q) << HALF_W);
      s3_level_hi_q <= LEVEL_W'(s2_hi_lo_q) + (LEVEL_W'(s2_hi_hi_q) << HALF_W);
      s4_power_q <= s3_power_q;
      s4_tag_q <= s3_tag_q;
      s4_low_q <= power_scaled < s3_level_lo_q;
      s4_high_q <= power_scaled >= s3_level_hi_q;
    end
  end

  // decision on the oldest sample
  assign decide = advance && s4_v_q;
  assign power_scaled = LEVEL_W'({s3_power_q, 16'd0});
  assign is_low = s4_low_q;
  assign is_high = s4_high_q;
  assign window = (csr_fade_cfg.fade_win == '0) ? 4'd1 : csr_fade_cfg.fade_win;
  assign run_next = {1'b0, run_q} + 1'b1;
  assign first_tag = (run_q == '0) ? s4_tag_q : first_tag_q;
  assign open_now = window_q.active && !window_q.ended;
  assign opening = decide && ref_init_q && !open_now && is_low && (run_next >= {1'b0, window});
  assign ending = decide && ref_init_q && open_now && is_high && (run_next >= {1'b0, window});
  assign open_after = (open_now && !ending) || opening;
  assign onset_age = s4_tag_q - window_q.onset;
  assign finish_age = s4_tag_q - window_q.finish;

  // truncating first-order reference
  assign ref_next = ref_q - (ref_q >> csr_fade_cfg.fade_ref_shift)
      + ({s4_power_q, 8'd0} >> csr_fade_cfg.fade_ref_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_init_q <= 1'b0;
      ref_q <= '0;
      run_q <= '0;
      first_tag_q <= '0;
      window_q <= '0;
      onset_q <= 1'b0;
      end_q <= 1'b0;
    end else if (!seq_fade_enable) begin
      ref_init_q <= 1'b0;
      ref_q <= '0;
      run_q <= '0;
      first_tag_q <= '0;
      window_q <= '0;
      onset_q <= 1'b0;
      end_q <= 1'b0;
    end else begin
      onset_q <= opening;
      end_q   <= ending;
      if (decide && !ref_init_q) begin
        ref_init_q <= 1'b1;
        ref_q <= {s4_power_q, 8'd0};
      end else if (decide) begin
        if ((open_now ? is_high : is_low) && !opening && !ending) begin
          run_q <= run_next[3:0];
          first_tag_q <= first_tag;
        end else begin
          run_q <= '0;
        end

        if (!open_after && !is_low) begin
          ref_q <= ref_next;
        end

        if (opening) begin
          window_q.active <= 1'b1;
          window_q.ended  <= 1'b0;
          if (!(window_q.active && window_q.ended)) begin
            window_q.onset <= first_tag;
          end
        end else if (ending) begin
          window_q.ended  <= 1'b1;
          window_q.finish <= first_tag;
        end else if (window_q.active && onset_age[TAG_W-1:TAG_W-3] == 3'b011) begin
          window_q.onset <= s4_tag_q - TAG_QUARTER;
        end else if (window_q.active && window_q.ended && !finish_age[TAG_W-1] &&
                     finish_age >= close_age_q) begin
          window_q.active <= 1'b0;
          window_q.ended  <= 1'b0;
        end
      end
    end
  end

  assign fade_dp_window = window_q;
  assign fade_seq_open  = window_q.active && !window_q.ended;
  assign fade_seq_onset = onset_q;
  assign fade_seq_end   = end_q;

endmodule
