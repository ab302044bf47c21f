package nsy_sup_pkg;

  // lock flag numbering, shared with sup_sts_t.locks and sup_cfg_t.loss_mask
  localparam int unsigned LOCK_FLAGS = 6;
  localparam int unsigned LOCK_AGC = 0;
  localparam int unsigned LOCK_TIMING = 1;
  localparam int unsigned LOCK_CMA = 2;
  localparam int unsigned LOCK_FREQ = 3;
  localparam int unsigned LOCK_VV = 4;
  localparam int unsigned LOCK_FRAME = 5;

  // age of the symbols a status describes, base ticks plus symbol beats of S/2 ticks
  localparam int unsigned UNLOCK_AGE_TICKS = 22;

  function automatic int unsigned unlock_age_beats(input int unsigned flag);
    case (flag)
      LOCK_CMA:  return 9;
      LOCK_FREQ: return 20;
      LOCK_VV:   return 49;
      default:   return 0;
    endcase
  endfunction

  localparam int unsigned FLUSH_CLOCKS = 256;
  localparam int unsigned TIMEOUT_W = 20;
  localparam int unsigned HOLDOVER_W = 24;
  localparam int unsigned POWER_W = 24;
  localparam int unsigned FADE_GUARD_TICKS = 256;
  // ticks the carrier loop runs at its acquisition gains before its tracking gains,
  // 8,191 ticks or 4,095 to 8,191 beats
  localparam int unsigned CFE_SETTLE_W = 13;
  // settle detector, dispersion blocks of 2^EQ_BLOCK_W ticks and a run of 2^CARRIER_RUN_W
  // ticks of carrier lock
  localparam int unsigned EQ_BLOCK_W = 10;
  localparam int unsigned EQ_SETTLE_SHIFT = 4;
  localparam int unsigned CARRIER_RUN_W = 10;

  // front-NCO handover under lock
  localparam int unsigned HAND_STEP_W = 24;
  localparam int unsigned HAND_HOLD_TICKS = 256;
  // Rs/256 in cycles per symbol x 2^32
  localparam logic [31:0] HAND_THRESH_MIN = 32'h0100_0000;

  // statistics counters, in register order
  localparam int unsigned STATS = 10;
  localparam int unsigned STAT_W = 32;
  localparam int unsigned STAT_FRAMES = 0;
  localparam int unsigned STAT_ERASED_FRAMES = 1;
  localparam int unsigned STAT_ERASED_SYMBOLS = 2;
  localparam int unsigned STAT_CW_DROPS = 3;
  localparam int unsigned STAT_CYCLE_SLIPS = 4;
  localparam int unsigned STAT_FADES = 5;
  localparam int unsigned STAT_REACQS = 6;
  localparam int unsigned STAT_TIMEOUTS = 7;
  localparam int unsigned STAT_GATE_DROPS = 8;
  localparam int unsigned STAT_RELOADS = 9;
  localparam int unsigned CPE_SLIP_W = 16;

endpackage
