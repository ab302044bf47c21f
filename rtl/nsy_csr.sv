module nsy_csr
  import nsy_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [  APB_ADDR_W-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic        [  APB_DATA_W-1:0] pwdata,
    input  logic        [APB_DATA_W/8-1:0] pstrb,
    input  logic        [             2:0] pprot,
    output logic        [  APB_DATA_W-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           irq,
    output nsy_cfg_t                       csr_all_cfg,
    // status fields that no register shows are left unread
    // verilator lint_off UNUSEDSIGNAL
    input  ain_sts_t                       ain_sup_sts,
    input  ddc_sts_t                       ddc_sup_sts,
    input  pol_sts_t                       pol_sup_sts,
    input  tr_sts_t                        tr_sup_sts,
    input  eq_sts_t                        eq_sup_sts,
    input  cfe_sts_t                       cfe_sup_sts,
    input  cpe_sts_t                       cpe_sup_sts,
    input  fsy_sts_t                       fsy_sup_sts,
    input  llr_sts_t                       llr_sup_sts,
    input  sup_sts_t                       sup_csr_sts,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           ain_csr_valid,
    input  smp_beat_t                      ain_csr_beat,
    input  logic                           ddc_csr_valid,
    input  smp_beat_t                      ddc_csr_beat,
    input  logic                           pol_csr_valid,
    input  smp_beat_t                      pol_csr_beat,
    input  logic                           tr_csr_valid,
    input  t2_beat_t                       tr_csr_beat,
    input  logic                           cpe_csr_valid,
    input  sym_beat_t                      cpe_csr_beat,
    output eq_tap_req_t                    csr_eq_tap,
    input  eq_tap_rsp_t                    eq_csr_tap,
    input  logic                           sup_csr_eq_flush
);

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned IRQ_W = 12;
  localparam logic [WORD_W-1:0] BLOCK_ID = 32'h4E53_5944;
  localparam logic [WORD_W-1:0] BLOCK_VERSION = 32'h0001_0000;
  localparam logic [APB_ADDR_W-1:0] COMMAND_ADDR = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS_ADDR = 16'h0010;
  localparam int unsigned CAPTURE_INDEX_W = 13;
  localparam logic [7:0] TAPS_PAGE = 8'h10;
  localparam int unsigned TAPS_STRB_W = EQ_TAP_W / 8;

  // stored words, in any order
  typedef enum int unsigned {
    W_CTRL,
    W_IRQ_ENABLE,
    W_MODE,
    W_NCO_FREQ,
    W_TR_STEP,
    W_FRAME_LEN,
    W_PILOT,
    W_PATTERN_A_LO,
    W_PATTERN_A_HI,
    W_PATTERN_B_LO,
    W_PATTERN_B_HI,
    W_LLR_NCW,
    W_TR_STEP_RECIP,
    W_CFE_FRONT_SCALE,
    W_AIN_DESKEW,
    W_AIN_IQ_GAIN,
    W_AIN_IQ_PHASE,
    W_AIN_AGC,
    W_POL,
    W_TR_ACQ,
    W_TR_TRK,
    W_EQ,
    W_CFE,
    W_CPE,
    W_FSY,
    W_LLR,
    W_SUP_LOCK,
    W_SUP_TMO_AGC,
    W_SUP_TMO_SWEEP,
    W_SUP_TMO_TIMING,
    W_SUP_TMO_CMA,
    W_SUP_TMO_CARRIER,
    W_SUP_TMO_FRAME,
    W_SUP_THR_LOOP,
    W_SUP_THR_CARRIER,
    W_SUP_SWEEP_STEP,
    W_SUP_SWEEP_SPAN,
    W_SUP_SWEEP,
    W_SUP_FADE,
    W_SUP_FADE_WIN,
    W_SUP_HOLDOVER,
    W_SUP_HAND_THRESH,
    W_SUP_HAND_STEP,
    W_CAPTURE_CTRL,
    CFG_WORDS
  } cfg_index_e;

  // status words, in any order
  typedef enum int unsigned {
    S_ID,
    S_VERSION,
    S_SUP_STATE,
    S_SUP_FADE_COUNT,
    S_SUP_RELOCK_COUNT,
    S_SUP_LOSS_COUNT,
    S_SUP_TIMEOUT_COUNT,
    S_SUP_SWEEP_OFFSET,
    S_SUP_FREQ_REPORT,
    S_STAMP_FRAME,
    S_STAMP_TIME_LO,
    S_STAMP_TIME_HI,
    S_STAMP_FRAC,
    S_AIN_POWER,
    S_AIN_AGC_STATUS,
    S_DDC_FREQ,
    S_POL_EST,
    S_POL_FLAGS,
    S_POL_LAG_RE,
    S_POL_LAG_IM,
    S_TR_STEP_NOW,
    S_TR_STEP_LONG,
    S_TR_STATUS,
    S_EQ_STATUS,
    S_CFE_FREQ,
    S_CFE_STATUS,
    S_CPE_STATUS,
    S_FSY_STATUS,
    S_FSY_FNUM,
    S_LLR_SNR,
    S_LLR_DROP_COUNT,
    S_LLR_DISCARD_COUNT,
    S_LLR_CW_COUNT,
    S_TR_SLIP_COUNT,
    S_CPE_SLIP_COUNT,
    S_DDC_POWER,
    S_EQ_TAP_STATUS,
    S_STAT_FRAMES,
    S_STAT_ERASED_FRAMES,
    S_STAT_ERASED_SYMBOLS,
    S_STAT_CW_DROPS,
    S_STAT_CYCLE_SLIPS,
    S_STAT_FADES,
    S_STAT_REACQS,
    S_STAT_TIMEOUTS,
    S_STAT_GATE_DROPS,
    S_STAT_RELOADS,
    S_CAPTURE_STATUS,
    STS_WORDS
  } sts_index_e;

  localparam int CFG_N = int'(CFG_WORDS);
  localparam int STS_N = int'(STS_WORDS);

  typedef struct packed {
    logic [APB_ADDR_W-1:0] addr;
    logic mode;
    logic [WORD_W-1:0] mask;
    logic [WORD_W-1:0] reset;
  } cfg_word_t;

  // address, mode class, field mask and reset value of each stored word
  function automatic cfg_word_t cfg_word(input cfg_index_e index);
    case (index)
      W_CTRL: return '{16'h0008, 1'b0, 32'h0000_0003, 32'h0000_0003};
      W_IRQ_ENABLE: return '{16'h0014, 1'b0, 32'h0000_0FFF, 32'h0000_0000};
      W_MODE: return '{16'h0100, 1'b1, 32'h0000_0703, 32'h0000_0000};
      W_NCO_FREQ: return '{16'h0104, 1'b1, 32'hFFFF_FFFF, 32'h0000_0000};
      W_TR_STEP: return '{16'h0108, 1'b1, 32'hFFFF_FFFF, 32'h8000_0000};
      W_FRAME_LEN: return '{16'h010C, 1'b1, 32'h0007_FFFF, 32'h0000_0400};
      W_PILOT: return '{16'h0110, 1'b1, 32'h1FFF_0001, 32'h0040_0000};
      W_PATTERN_A_LO: return '{16'h0114, 1'b1, 32'hFFFF_FFFF, PATTERN_A_RESET[31:0]};
      W_PATTERN_A_HI: return '{16'h0118, 1'b1, 32'hFFFF_FFFF, PATTERN_A_RESET[63:32]};
      W_PATTERN_B_LO: return '{16'h011C, 1'b1, 32'hFFFF_FFFF, PATTERN_B_RESET[31:0]};
      W_PATTERN_B_HI: return '{16'h0120, 1'b1, 32'hFFFF_FFFF, PATTERN_B_RESET[63:32]};
      W_LLR_NCW: return '{16'h0124, 1'b1, 32'h0000_7FFF, 32'h0000_4000};
      W_TR_STEP_RECIP: return '{16'h0128, 1'b1, 32'h0007_FFFF, 32'h0002_0000};
      W_CFE_FRONT_SCALE: return '{16'h012C, 1'b1, 32'h000F_FFFF, 32'h0000_1000};
      W_AIN_DESKEW: return '{16'h0200, 1'b0, 32'h3F3F_3F3F, 32'h0000_0000};
      W_AIN_IQ_GAIN: return '{16'h0204, 1'b0, 32'hFFFF_FFFF, 32'h4000_4000};
      W_AIN_IQ_PHASE: return '{16'h0208, 1'b0, 32'hFFFF_FFFF, 32'h0000_0000};
      W_AIN_AGC: return '{16'h020C, 1'b0, 32'hFFFF_FFF1, 32'h2000_74A1};
      W_POL: return '{16'h0210, 1'b0, 32'hFFFF_03FF, 32'h0800_0064};
      W_TR_ACQ: return '{16'h0214, 1'b0, 32'h001F_1F1F, 32'h000E_1509};
      W_TR_TRK: return '{16'h0218, 1'b0, 32'h0000_1F1F, 32'h0000_1B0C};
      W_EQ: return '{16'h021C, 1'b0, 32'h1F1F_7F1F, 32'h1007_0005};
      W_CFE: return '{16'h0220, 1'b0, 32'h0FFF_FFFF, 32'h0490_C215};
      W_CPE: return '{16'h0224, 1'b0, 32'h0000_00FF, 32'h0000_0020};
      W_FSY: return '{16'h0228, 1'b0, 32'h003F_FFFF, 32'h0030_4260};
      W_LLR: return '{16'h022C, 1'b0, 32'h0000_000F, 32'h0000_0005};
      W_SUP_LOCK: return '{16'h0280, 1'b0, 32'h003F_FFFF, 32'h0020_4010};
      W_SUP_TMO_AGC: return '{16'h0284, 1'b0, 32'h000F_FFFF, 32'h0000_0200};
      W_SUP_TMO_SWEEP: return '{16'h0288, 1'b0, 32'h000F_FFFF, 32'h0000_0800};
      W_SUP_TMO_TIMING: return '{16'h028C, 1'b0, 32'h000F_FFFF, 32'h0000_0800};
      W_SUP_TMO_CMA: return '{16'h0290, 1'b0, 32'h000F_FFFF, 32'h0000_2000};
      W_SUP_TMO_CARRIER: return '{16'h0294, 1'b0, 32'h000F_FFFF, 32'h0000_0800};
      W_SUP_TMO_FRAME: return '{16'h0298, 1'b0, 32'h000F_FFFF, 32'h0001_0000};
      W_SUP_THR_LOOP: return '{16'h029C, 1'b0, 32'hFFFF_FFFF, 32'h0800_4000};
      W_SUP_THR_CARRIER: return '{16'h02A0, 1'b0, 32'hFFFF_FFFF, 32'h0200_FFFF};
      W_SUP_SWEEP_STEP: return '{16'h02A4, 1'b0, 32'hFFFF_FFFF, 32'h0400_0000};
      W_SUP_SWEEP_SPAN: return '{16'h02A8, 1'b0, 32'hFFFF_FFFF, 32'h2000_0000};
      W_SUP_SWEEP: return '{16'h02AC, 1'b0, 32'h000F_FFFF, 32'h0002_1937};
      W_SUP_FADE: return '{16'h02B0, 1'b0, 32'hFFFF_FFFF, 32'h2000_9000};
      W_SUP_FADE_WIN: return '{16'h02B4, 1'b0, 32'h0000_1F0F, 32'h0000_0A08};
      W_SUP_HOLDOVER: return '{16'h02B8, 1'b0, 32'h00FF_FFFF, 32'h0004_0000};
      W_SUP_HAND_THRESH: return '{16'h02BC, 1'b0, 32'hFFFF_FFFF, 32'h0800_0000};
      W_SUP_HAND_STEP: return '{16'h02C0, 1'b0, 32'h00FF_FFFF, 32'h0040_0000};
      W_CAPTURE_CTRL: return '{16'h0800, 1'b0, 32'h01FF_0317, 32'h0100_0000};
      CFG_WORDS: return '0;
      default: return '0;
    endcase
  endfunction

  // address of each status word
  function automatic logic [APB_ADDR_W-1:0] sts_addr(input sts_index_e index);
    case (index)
      S_ID: return 16'h0000;
      S_VERSION: return 16'h0004;
      S_SUP_STATE: return 16'h0400;
      S_SUP_FADE_COUNT: return 16'h0404;
      S_SUP_RELOCK_COUNT: return 16'h0408;
      S_SUP_LOSS_COUNT: return 16'h040C;
      S_SUP_TIMEOUT_COUNT: return 16'h0410;
      S_SUP_SWEEP_OFFSET: return 16'h0414;
      S_SUP_FREQ_REPORT: return 16'h0418;
      S_STAMP_FRAME: return 16'h041C;
      S_STAMP_TIME_LO: return 16'h0420;
      S_STAMP_TIME_HI: return 16'h0424;
      S_STAMP_FRAC: return 16'h0428;
      S_AIN_POWER: return 16'h0440;
      S_AIN_AGC_STATUS: return 16'h0444;
      S_DDC_FREQ: return 16'h0448;
      S_POL_EST: return 16'h044C;
      S_POL_FLAGS: return 16'h0450;
      S_POL_LAG_RE: return 16'h0454;
      S_POL_LAG_IM: return 16'h0458;
      S_TR_STEP_NOW: return 16'h045C;
      S_TR_STEP_LONG: return 16'h0460;
      S_TR_STATUS: return 16'h0464;
      S_EQ_STATUS: return 16'h0468;
      S_CFE_FREQ: return 16'h046C;
      S_CFE_STATUS: return 16'h0470;
      S_CPE_STATUS: return 16'h0474;
      S_FSY_STATUS: return 16'h0478;
      S_FSY_FNUM: return 16'h047C;
      S_LLR_SNR: return 16'h0480;
      S_LLR_DROP_COUNT: return 16'h0484;
      S_LLR_DISCARD_COUNT: return 16'h0488;
      S_LLR_CW_COUNT: return 16'h048C;
      S_TR_SLIP_COUNT: return 16'h0490;
      S_CPE_SLIP_COUNT: return 16'h0494;
      S_DDC_POWER: return 16'h0498;
      S_EQ_TAP_STATUS: return 16'h049C;
      S_STAT_FRAMES: return 16'h04A0;
      S_STAT_ERASED_FRAMES: return 16'h04A4;
      S_STAT_ERASED_SYMBOLS: return 16'h04A8;
      S_STAT_CW_DROPS: return 16'h04AC;
      S_STAT_CYCLE_SLIPS: return 16'h04B0;
      S_STAT_FADES: return 16'h04B4;
      S_STAT_REACQS: return 16'h04B8;
      S_STAT_TIMEOUTS: return 16'h04BC;
      S_STAT_GATE_DROPS: return 16'h04C0;
      S_STAT_RELOADS: return 16'h04C4;
      S_CAPTURE_STATUS: return 16'h0804;
      STS_WORDS: return 16'hFFFF;
      default: return 16'hFFFF;
    endcase
  endfunction

  logic [WORD_W-1:0] cfg_pend_q[CFG_N];
  // verilator lint_off UNUSEDSIGNAL
  // bits outside the field masks are constant zero and never mapped
  logic [WORD_W-1:0] cfg_act[CFG_N];
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_W-1:0] sts_word[STS_N];
  logic apb_unused;
  logic [APB_ADDR_W-1:0] apb_word_addr;

  logic [CFG_N-1:0] apb_cfg_hit;
  logic [STS_N-1:0] apb_sts_hit;
  logic apb_cmd_hit;
  logic apb_irq_hit;
  logic apb_mapped;
  logic apb_error;
  logic [WORD_W-1:0] apb_read_word;
  logic apb_capture;
  logic apb_done;
  logic apb_write_ok;
  logic [WORD_W-1:0] apb_byte_mask;

  logic apb_ready_q;
  logic apb_error_q;
  logic [WORD_W-1:0] apb_rdata_q;
  logic [CFG_N-1:0] apb_cfg_hit_q;
  logic apb_cmd_hit_q;
  logic apb_irq_hit_q;
  logic apb_stamp_lo_hit_q;
  logic [WORD_W-1:0] apb_stamp_hi_q;
  logic [WORD_W-1:0] csr_stamp_hold_q;

  logic csr_retune_d;
  logic csr_retune_q;
  logic csr_snapshot_d;
  logic csr_snapshot_q;
  logic csr_arm_q;
  logic csr_trigger_q;
  logic apb_ram_hit;
  logic apb_ram_hit_q;
  logic capture_read;
  logic [31:0] capture_rdata;
  logic capture_busy;
  logic [1:0] capture_state;
  logic [CAPTURE_INDEX_W-1:0] capture_start;
  logic capture_done;
  logic capture_half;
  logic apb_taps_hit;
  logic apb_taps_hit_q;
  logic apb_taps_read;
  logic apb_wait_q;
  logic [WORD_W-1:0] taps_rdata;
  logic taps_pending;
  logic taps_dropped;
  logic csr_apply_wait_q;
  logic csr_apply_hold_q;
  logic csr_apply_q;
  logic csr_tunable_apply;
  logic fsy_frame_start_q;
  logic [IRQ_W-1:0] irq_cause;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_q;
  logic irq_q;
  logic [31:0] llr_drop_count_q;
  logic llr_drop_seen_q;

  // setup decode
  always_comb begin
    apb_read_word = '0;
    for (int i = 0; i < CFG_N; i++) begin
      apb_cfg_hit[i] = apb_word_addr == cfg_word(cfg_index_e'(i)).addr;
      apb_read_word  = apb_read_word | (apb_cfg_hit[i] ? cfg_pend_q[i] : '0);
    end
    for (int i = 0; i < STS_N; i++) begin
      apb_sts_hit[i] = apb_word_addr == sts_addr(sts_index_e'(i));
      apb_read_word  = apb_read_word | (apb_sts_hit[i] ? sts_word[i] : '0);
    end
    apb_cmd_hit = apb_word_addr == COMMAND_ADDR;
    apb_irq_hit = apb_word_addr == IRQ_STATUS_ADDR;
    apb_ram_hit = paddr[APB_ADDR_W-1];
    apb_taps_hit = apb_word_addr[APB_ADDR_W-1:8] == TAPS_PAGE;
    apb_read_word = apb_read_word | (apb_irq_hit ? WORD_W'(irq_status_q) : '0);
    apb_mapped = |apb_cfg_hit || |apb_sts_hit || apb_cmd_hit || apb_irq_hit || apb_ram_hit;
    apb_mapped = apb_mapped || apb_taps_hit;
    apb_error = !apb_mapped || (pwrite && |apb_sts_hit) || (!pwrite && apb_cmd_hit);
    apb_error = apb_error || (apb_ram_hit && (pwrite || capture_busy));
    apb_error = apb_error || (apb_taps_hit && pwrite && !(&pstrb[TAPS_STRB_W-1:0]));
    apb_error = apb_error || (apb_taps_hit && pwrite && taps_pending);
  end

  // protection and byte offset are ignored
  assign apb_unused = ^{pprot, paddr[1:0]};
  assign apb_word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};

  assign apb_capture = psel && !apb_ready_q && !apb_wait_q;
  assign apb_taps_read = apb_capture && apb_taps_hit && !pwrite;
  assign apb_done = psel && penable && apb_ready_q;
  assign apb_write_ok = apb_done && pwrite && !apb_error_q;

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      apb_byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  // transfer state, a tap window read waits one clock for the registered entry of nsy_eq
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      apb_wait_q  <= 1'b0;
    end else begin
      apb_ready_q <= (apb_capture && !apb_taps_read) || apb_wait_q;
      apb_wait_q  <= apb_taps_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
      apb_cfg_hit_q <= '0;
      apb_cmd_hit_q <= 1'b0;
      apb_irq_hit_q <= 1'b0;
      apb_ram_hit_q <= 1'b0;
      apb_taps_hit_q <= 1'b0;
      apb_stamp_lo_hit_q <= 1'b0;
      apb_stamp_hi_q <= '0;
    end else if (apb_capture) begin
      apb_error_q <= apb_error;
      apb_rdata_q <= (apb_error || pwrite) ? '0 : apb_read_word;
      apb_cfg_hit_q <= apb_cfg_hit;
      apb_cmd_hit_q <= apb_cmd_hit;
      apb_irq_hit_q <= apb_irq_hit;
      apb_ram_hit_q <= apb_ram_hit;
      apb_taps_hit_q <= apb_taps_hit;
      apb_stamp_lo_hit_q <= apb_sts_hit[S_STAMP_TIME_LO];
      apb_stamp_hi_q <= sup_csr_sts.stamp_time[63:32];
    end
  end

  assign pready = apb_ready_q;
  // capture and tap reads take their data in the clock that completes the access
  always_comb begin
    prdata = apb_rdata_q;
    if (!apb_ready_q) begin
      prdata = '0;
    end else if (apb_ram_hit_q && !apb_error_q) begin
      prdata = capture_rdata;
    end else if (apb_taps_hit_q && !pwrite) begin
      prdata = taps_rdata;
    end
  end

  assign pslverr = apb_ready_q && apb_error_q;

  // stored words
  for (genvar i = 0; i < CFG_N; i++) begin : g_word
    localparam cfg_word_t Word = cfg_word(cfg_index_e'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_pend_q[i] <= Word.reset;
      end else if (apb_write_ok && apb_cfg_hit_q[i]) begin
        cfg_pend_q[i] <= ((cfg_pend_q[i] & ~apb_byte_mask) | (pwdata & apb_byte_mask)) & Word.mask;
      end
    end

    if (Word.mode) begin : g_mode
      logic [WORD_W-1:0] stage_q;
      logic [WORD_W-1:0] act_q;

      // taken in the clock after the pulse, so a later write waits for the next retune
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_q <= Word.reset;
        end else if (csr_apply_wait_q) begin
          stage_q <= cfg_pend_q[i];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_q <= Word.reset;
        end else if (csr_apply_q) begin
          act_q <= stage_q;
        end
      end

      assign cfg_act[i] = act_q;
    end else if (i == W_CTRL || i == W_IRQ_ENABLE || i == W_CAPTURE_CTRL) begin : g_direct
      assign cfg_act[i] = cfg_pend_q[i];
    end else begin : g_shadow
      logic [WORD_W-1:0] act_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_q <= Word.reset;
        end else if (csr_tunable_apply) begin
          act_q <= cfg_pend_q[i];
        end
      end

      assign cfg_act[i] = act_q;
    end
  end

  // tunables move at the rise of a frame start, held for a whole beat, or in every
  // clock while the flywheel is not locked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_frame_start_q <= 1'b0;
    end else begin
      fsy_frame_start_q <= fsy_sup_sts.frame_start;
    end
  end

  assign csr_tunable_apply = !fsy_sup_sts.locked || (fsy_sup_sts.frame_start && !fsy_frame_start_q);

  // Retune command. The mode words change two clocks after the flush begins, in the second
  // clock of the flush that the units register, because the units still run in the first
  // flush clock and nsy_sup takes their status of that clock with the old fields.
  assign csr_retune_d = apb_write_ok && apb_cmd_hit_q && pstrb[0] && pwdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_retune_q <= 1'b0;
      csr_apply_wait_q <= 1'b0;
      csr_apply_hold_q <= 1'b0;
      csr_apply_q <= 1'b0;
    end else begin
      csr_retune_q <= csr_retune_d;
      csr_apply_wait_q <= csr_retune_q;
      csr_apply_hold_q <= csr_apply_wait_q;
      csr_apply_q <= csr_apply_hold_q;
    end
  end

  // statistics snapshot, decoded in the setup clock so that it is taken at the end of the
  // completing clock and a read set up in the next clock already sees it
  assign csr_snapshot_d = apb_capture && pwrite && apb_cmd_hit && pstrb[0] && pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_snapshot_q <= 1'b0;
    end else begin
      csr_snapshot_q <= csr_snapshot_d;
    end
  end

  // capture commands, one clock after the completing clock like the retune
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_arm_q <= 1'b0;
      csr_trigger_q <= 1'b0;
    end else begin
      csr_arm_q <= apb_write_ok && apb_cmd_hit_q && pstrb[0] && pwdata[2];
      csr_trigger_q <= apb_write_ok && apb_cmd_hit_q && pstrb[0] && pwdata[3];
    end
  end

  assign capture_read = apb_capture && apb_ram_hit && !pwrite && !capture_busy;

  nsy_csr_capture u_capture (
      .clk                (clk),
      .rst_n              (rst_n),
      .ain_capture_valid  (ain_csr_valid),
      .ain_capture_beat   (ain_csr_beat),
      .ddc_capture_valid  (ddc_csr_valid),
      .ddc_capture_beat   (ddc_csr_beat),
      .pol_capture_valid  (pol_csr_valid),
      .pol_capture_beat   (pol_csr_beat),
      .tr_capture_valid   (tr_csr_valid),
      .tr_capture_beat    (tr_csr_beat),
      .cpe_capture_valid  (cpe_csr_valid),
      .cpe_capture_beat   (cpe_csr_beat),
      .csr_capture_tap    (cfg_act[W_CAPTURE_CTRL][2:0]),
      .csr_capture_stream (cfg_act[W_CAPTURE_CTRL][4]),
      .csr_capture_pre    (cfg_act[W_CAPTURE_CTRL][24:16]),
      .csr_capture_fade_en(cfg_act[W_CAPTURE_CTRL][8]),
      .csr_capture_loss_en(cfg_act[W_CAPTURE_CTRL][9]),
      .csr_capture_arm    (csr_arm_q),
      .csr_capture_trigger(csr_trigger_q),
      .sup_capture_fade   (sup_csr_sts.ev_fade_on),
      .sup_capture_loss   (sup_csr_sts.ev_loss),
      .sup_capture_flush  (sup_csr_eq_flush),
      .csr_capture_read   (capture_read),
      .csr_capture_index  (paddr[CAPTURE_INDEX_W+1:2]),
      .capture_csr_rdata  (capture_rdata),
      .capture_csr_busy   (capture_busy),
      .capture_csr_state  (capture_state),
      .capture_csr_start  (capture_start),
      .capture_csr_done   (capture_done),
      .capture_csr_half   (capture_half)
  );

  // equalizer tap window
  nsy_csr_taps u_taps (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_taps_setup  (apb_capture && apb_taps_hit),
      .apb_taps_index  (paddr[EQ_TAP_INDEX_W+2:3]),
      .apb_taps_rail   (paddr[2]),
      .apb_taps_write  (apb_write_ok && apb_taps_hit_q),
      .apb_taps_wdata  (pwdata[EQ_TAP_W-1:0]),
      .apb_taps_snap   (apb_write_ok && apb_cmd_hit_q && pstrb[0] && pwdata[4]),
      .apb_taps_load   (apb_write_ok && apb_cmd_hit_q && pstrb[0] && pwdata[5]),
      .eq_taps_response(eq_csr_tap),
      .sup_taps_flush  (sup_csr_eq_flush),
      .taps_eq_request (csr_eq_tap),
      .taps_apb_rdata  (taps_rdata),
      .taps_apb_pending(taps_pending),
      .taps_apb_dropped(taps_dropped)
  );

  // stamp time upper half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_stamp_hold_q <= '0;
    end else if (apb_done && !pwrite && apb_stamp_lo_hit_q) begin
      csr_stamp_hold_q <= apb_stamp_hi_q;
    end
  end

  // interrupts
  assign irq_cause = {
    sup_csr_sts.ev_reload,
    capture_done,
    sup_csr_sts.ev_reacq,
    tr_sup_sts.slip || cpe_sup_sts.slip,
    llr_drop_seen_q && (llr_sup_sts.drop_count != llr_drop_count_q),
    sup_csr_sts.ev_stamp,
    sup_csr_sts.ev_timeout,
    sup_csr_sts.ev_expire,
    sup_csr_sts.ev_fade_off,
    sup_csr_sts.ev_fade_on,
    sup_csr_sts.ev_loss,
    sup_csr_sts.ev_lock
  };
  assign irq_clear = (apb_write_ok && apb_irq_hit_q) ? (pwdata[IRQ_W-1:0] & apb_byte_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_drop_count_q <= '0;
      llr_drop_seen_q <= 1'b0;
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      llr_drop_count_q <= llr_sup_sts.drop_count;
      llr_drop_seen_q <= 1'b1;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_cause;
      irq_q <= |(irq_status_q & cfg_act[W_IRQ_ENABLE][IRQ_W-1:0]);
    end
  end

  assign irq = irq_q;

  // status words
  always_comb begin
    for (int i = 0; i < STS_N; i++) begin
      sts_word[i] = '0;
    end
    sts_word[S_ID] = BLOCK_ID;
    sts_word[S_VERSION] = BLOCK_VERSION;
    sts_word[S_SUP_STATE] = {
      14'd0,
      sup_csr_sts.hand_busy,
      sup_csr_sts.freq_held,
      2'd0,
      sup_csr_sts.locks,
      3'd0,
      sup_csr_sts.fade,
      sup_csr_sts.state
    };
    sts_word[S_SUP_FADE_COUNT] = sup_csr_sts.fade_count;
    sts_word[S_SUP_RELOCK_COUNT] = sup_csr_sts.relock_count;
    sts_word[S_SUP_LOSS_COUNT] = sup_csr_sts.loss_count;
    sts_word[S_SUP_TIMEOUT_COUNT] = sup_csr_sts.timeout_count;
    sts_word[S_SUP_SWEEP_OFFSET] = sup_csr_sts.sweep_offset;
    sts_word[S_SUP_FREQ_REPORT] = sup_csr_sts.freq_report;
    sts_word[S_STAMP_FRAME] = sup_csr_sts.stamp_frame;
    sts_word[S_STAMP_TIME_LO] = sup_csr_sts.stamp_time[31:0];
    sts_word[S_STAMP_TIME_HI] = csr_stamp_hold_q;
    sts_word[S_STAMP_FRAC] = {12'd0, sup_csr_sts.stamp_sidx, sup_csr_sts.stamp_frac};
    sts_word[S_AIN_POWER] = {8'd0, ain_sup_sts.power};
    sts_word[S_AIN_AGC_STATUS] = {15'd0, ain_sup_sts.agc_locked, ain_sup_sts.agc_gain};
    sts_word[S_DDC_FREQ] = ddc_sup_sts.freq;
    sts_word[S_POL_EST] = {pol_sup_sts.phi, pol_sup_sts.alpha};
    sts_word[S_POL_FLAGS] = {31'd0, pol_sup_sts.phi_frozen};
    sts_word[S_POL_LAG_RE] = unsigned'(pol_sup_sts.lag_re);
    sts_word[S_POL_LAG_IM] = unsigned'(pol_sup_sts.lag_im);
    sts_word[S_TR_STEP_NOW] = tr_sup_sts.step;
    sts_word[S_TR_STEP_LONG] = tr_sup_sts.step_long;
    sts_word[S_TR_STATUS] = {
      14'd0, tr_sup_sts.full, tr_sup_sts.step_long_valid, tr_sup_sts.ted_power
    };
    sts_word[S_EQ_STATUS] = {15'd0, eq_sup_sts.dispersion_valid, eq_sup_sts.dispersion};
    sts_word[S_CFE_FREQ] = unsigned'(cfe_sup_sts.freq);
    sts_word[S_CFE_STATUS] = {15'd0, cfe_sup_sts.freq_valid, cfe_sup_sts.variance};
    sts_word[S_CPE_STATUS] = {15'd0, cpe_sup_sts.resolved, cpe_sup_sts.vv_mag};
    sts_word[S_FSY_STATUS] = {
      25'd0,
      fsy_sup_sts.renumbered,
      fsy_sup_sts.degenerate,
      fsy_sup_sts.locked,
      2'd0,
      fsy_sup_sts.state
    };
    sts_word[S_FSY_FNUM] = fsy_sup_sts.fnum;
    sts_word[S_LLR_SNR] = {16'd0, llr_sup_sts.snr};
    sts_word[S_LLR_DROP_COUNT] = llr_sup_sts.drop_count;
    sts_word[S_LLR_DISCARD_COUNT] = llr_sup_sts.discard_count;
    sts_word[S_LLR_CW_COUNT] = llr_sup_sts.cw_count;
    sts_word[S_TR_SLIP_COUNT] = tr_sup_sts.slip_count;
    sts_word[S_CPE_SLIP_COUNT] = {16'd0, cpe_sup_sts.slip_count};
    sts_word[S_DDC_POWER] = {8'd0, ddc_sup_sts.beat_power};
    sts_word[S_EQ_TAP_STATUS] = {30'd0, taps_dropped, taps_pending};
    sts_word[S_STAT_FRAMES] = sup_csr_sts.stat_frames;
    sts_word[S_STAT_ERASED_FRAMES] = sup_csr_sts.stat_erased_frames;
    sts_word[S_STAT_ERASED_SYMBOLS] = sup_csr_sts.stat_erased_symbols;
    sts_word[S_STAT_CW_DROPS] = sup_csr_sts.stat_cw_drops;
    sts_word[S_STAT_CYCLE_SLIPS] = sup_csr_sts.stat_cycle_slips;
    sts_word[S_STAT_FADES] = sup_csr_sts.stat_fades;
    sts_word[S_STAT_REACQS] = sup_csr_sts.stat_reacqs;
    sts_word[S_STAT_TIMEOUTS] = sup_csr_sts.stat_timeouts;
    sts_word[S_STAT_GATE_DROPS] = sup_csr_sts.stat_gate_drops;
    sts_word[S_STAT_RELOADS] = sup_csr_sts.stat_reloads;
    sts_word[S_CAPTURE_STATUS] = {3'd0, capture_start, 13'd0, capture_half, capture_state};
  end

  // field map
  always_comb begin
    csr_all_cfg = '0;
    csr_all_cfg.retune = csr_retune_q;
    csr_all_cfg.stats_snapshot = csr_snapshot_q;
    csr_all_cfg.mode = mode_e'(cfg_act[W_MODE][1:0]);
    csr_all_cfg.ddc.dec_log2 = cfg_act[W_MODE][10:8];
    csr_all_cfg.nco_freq = cfg_act[W_NCO_FREQ];
    csr_all_cfg.tr.step_nominal = cfg_act[W_TR_STEP];
    csr_all_cfg.fsy.frame_len = cfg_act[W_FRAME_LEN][18:0];
    csr_all_cfg.llr.frame_len = cfg_act[W_FRAME_LEN][18:0];
    csr_all_cfg.cpe.pilots_on = cfg_act[W_PILOT][0];
    csr_all_cfg.fsy.pilots_on = cfg_act[W_PILOT][0];
    csr_all_cfg.llr.pilots_on = cfg_act[W_PILOT][0];
    csr_all_cfg.cpe.pilot_spacing = cfg_act[W_PILOT][28:16];
    csr_all_cfg.fsy.pilot_spacing = cfg_act[W_PILOT][28:16];
    csr_all_cfg.llr.pilot_spacing = cfg_act[W_PILOT][28:16];
    csr_all_cfg.fsy.pattern_a = {cfg_act[W_PATTERN_A_HI], cfg_act[W_PATTERN_A_LO]};
    csr_all_cfg.fsy.pattern_b = {cfg_act[W_PATTERN_B_HI], cfg_act[W_PATTERN_B_LO]};
    csr_all_cfg.llr.n_cw = cfg_act[W_LLR_NCW][14:0];
    csr_all_cfg.tr.step_recip = cfg_act[W_TR_STEP_RECIP][18:0];
    csr_all_cfg.cfe.front_scale = cfg_act[W_CFE_FRONT_SCALE][19:0];
    csr_all_cfg.ain.deskew[0] = cfg_act[W_AIN_DESKEW][5:0];
    csr_all_cfg.ain.deskew[1] = cfg_act[W_AIN_DESKEW][13:8];
    csr_all_cfg.ain.deskew[2] = cfg_act[W_AIN_DESKEW][21:16];
    csr_all_cfg.ain.deskew[3] = cfg_act[W_AIN_DESKEW][29:24];
    csr_all_cfg.ain.iq_gain[0] = cfg_act[W_AIN_IQ_GAIN][15:0];
    csr_all_cfg.ain.iq_gain[1] = cfg_act[W_AIN_IQ_GAIN][31:16];
    csr_all_cfg.ain.iq_phase[0] = cfg_act[W_AIN_IQ_PHASE][15:0];
    csr_all_cfg.ain.iq_phase[1] = cfg_act[W_AIN_IQ_PHASE][31:16];
    csr_all_cfg.ain.agc_en = cfg_act[W_AIN_AGC][0];
    csr_all_cfg.ain.dc_shift = cfg_act[W_AIN_AGC][7:4];
    csr_all_cfg.ain.agc_attack = cfg_act[W_AIN_AGC][11:8];
    csr_all_cfg.ain.agc_decay = cfg_act[W_AIN_AGC][15:12];
    csr_all_cfg.ain.agc_target = cfg_act[W_AIN_AGC][31:16];
    csr_all_cfg.pol.acc_log2 = cfg_act[W_POL][3:0];
    csr_all_cfg.pol.lpf_shift = cfg_act[W_POL][7:4];
    csr_all_cfg.pol.acc_stride = cfg_act[W_POL][9:8];
    csr_all_cfg.pol.alpha_min = cfg_act[W_POL][31:16];
    csr_all_cfg.tr.kp_acq = cfg_act[W_TR_ACQ][4:0];
    csr_all_cfg.tr.ki_acq = cfg_act[W_TR_ACQ][12:8];
    csr_all_cfg.tr.lw_shift = cfg_act[W_TR_ACQ][20:16];
    csr_all_cfg.tr.kp_trk = cfg_act[W_TR_TRK][4:0];
    csr_all_cfg.tr.ki_trk = cfg_act[W_TR_TRK][12:8];
    csr_all_cfg.eq.cma_step = cfg_act[W_EQ][4:0];
    csr_all_cfg.eq.cma_decim = cfg_act[W_EQ][11:8];
    csr_all_cfg.eq.cma_lane = cfg_act[W_EQ][14:12];
    csr_all_cfg.eq.dd_step = cfg_act[W_EQ][20:16];
    csr_all_cfg.eq.dd_decim = cfg_act[W_EQ][27:24];
    csr_all_cfg.eq.dd_lms = cfg_act[W_EQ][28];
    csr_all_cfg.cfe.win_log2 = cfg_act[W_CFE][3:0];
    csr_all_cfg.cfe.lpf_shift = cfg_act[W_CFE][7:4];
    csr_all_cfg.cfe.kf_acq = cfg_act[W_CFE][12:8];
    csr_all_cfg.cfe.kr_acq = cfg_act[W_CFE][17:13];
    csr_all_cfg.cfe.kf_trk = cfg_act[W_CFE][22:18];
    csr_all_cfg.cfe.kr_trk = cfg_act[W_CFE][27:23];
    csr_all_cfg.cpe.win_len = cfg_act[W_CPE][7:0];
    csr_all_cfg.fsy.thresh_mult = cfg_act[W_FSY][7:0];
    csr_all_cfg.fsy.verify_win = cfg_act[W_FSY][11:8];
    csr_all_cfg.fsy.miss_limit = cfg_act[W_FSY][15:12];
    csr_all_cfg.fsy.map_lead = cfg_act[W_FSY][21:16];
    csr_all_cfg.llr.noise_shift = cfg_act[W_LLR][3:0];
    csr_all_cfg.sup.acq_en = cfg_act[W_CTRL][0];
    csr_all_cfg.sup.sweep_en = cfg_act[W_CTRL][1];
    csr_all_cfg.sup.lock_dwell = cfg_act[W_SUP_LOCK][7:0];
    csr_all_cfg.sup.unlock_dwell = cfg_act[W_SUP_LOCK][15:8];
    csr_all_cfg.sup.loss_mask = cfg_act[W_SUP_LOCK][21:16];
    csr_all_cfg.sup.agc_timeout = cfg_act[W_SUP_TMO_AGC][19:0];
    csr_all_cfg.sup.sweep_timeout = cfg_act[W_SUP_TMO_SWEEP][19:0];
    csr_all_cfg.sup.timing_timeout = cfg_act[W_SUP_TMO_TIMING][19:0];
    csr_all_cfg.sup.cma_timeout = cfg_act[W_SUP_TMO_CMA][19:0];
    csr_all_cfg.sup.carrier_timeout = cfg_act[W_SUP_TMO_CARRIER][19:0];
    csr_all_cfg.sup.frame_timeout = cfg_act[W_SUP_TMO_FRAME][19:0];
    csr_all_cfg.sup.timing_thresh = cfg_act[W_SUP_THR_LOOP][15:0];
    csr_all_cfg.sup.cma_thresh = cfg_act[W_SUP_THR_LOOP][31:16];
    csr_all_cfg.sup.freq_thresh = cfg_act[W_SUP_THR_CARRIER][15:0];
    csr_all_cfg.sup.vv_thresh = cfg_act[W_SUP_THR_CARRIER][31:16];
    csr_all_cfg.sup.sweep_step = cfg_act[W_SUP_SWEEP_STEP];
    csr_all_cfg.sup.sweep_span = cfg_act[W_SUP_SWEEP_SPAN];
    csr_all_cfg.sup.sweep_tol = cfg_act[W_SUP_SWEEP][15:0];
    csr_all_cfg.sup.sweep_settle = cfg_act[W_SUP_SWEEP][19:16];
    csr_all_cfg.sup.fade_thresh = cfg_act[W_SUP_FADE][15:0];
    csr_all_cfg.sup.fade_hyst = cfg_act[W_SUP_FADE][31:16];
    csr_all_cfg.sup.fade_win = cfg_act[W_SUP_FADE_WIN][3:0];
    csr_all_cfg.sup.fade_ref_shift = cfg_act[W_SUP_FADE_WIN][12:8];
    csr_all_cfg.sup.holdover_max = cfg_act[W_SUP_HOLDOVER][23:0];
    csr_all_cfg.sup.hand_thresh = cfg_act[W_SUP_HAND_THRESH];
    csr_all_cfg.sup.hand_step = cfg_act[W_SUP_HAND_STEP][23:0];
  end

endmodule
