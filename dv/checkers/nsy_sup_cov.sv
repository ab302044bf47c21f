module nsy_sup_cov
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input sup_state_e                  state_q,
    input sup_state_e                  state_d,
    input logic                        retune,
    input logic                        acq_en,
    input logic                        expire,
    input logic                        loss,
    input logic                        step_timeout,
    input logic                        restart,
    input logic                        dual,
    input logic       [LOCK_FLAGS-1:0] flags,
    input logic                        settle_equalizer,
    input logic                        settle_carrier
);

  // verilator lint_off SYNCASYNCNET
  // the cover points sample the asynchronous reset synchronously in disable iff

  // every state, one point each because verilator counts a generate loop as one
  c_state_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_IDLE);
  c_state_agc :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_AGC);
  c_state_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_SWEEP);
  c_state_timing :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_TIMING);
  c_state_cma :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_CMA);
  c_state_carrier :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_CARRIER);
  c_state_frame :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_FRAME);
  c_state_track :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_TRACK);
  c_state_holdover :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_HOLDOVER);

  // every transition of the sequencer table
  c_idle_agc :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_IDLE && state_d == SUP_AGC);
  c_agc_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_AGC && state_d == SUP_SWEEP);
  c_agc_timing :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_AGC && state_d == SUP_TIMING);
  c_sweep_timing :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SUP_SWEEP && state_d == SUP_TIMING);
  c_timing_cma :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_TIMING && state_d == SUP_CMA);
  c_cma_carrier :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_CMA && state_d == SUP_CARRIER);
  c_carrier_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SUP_CARRIER && state_d == SUP_FRAME);
  c_frame_track :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SUP_FRAME && state_d == SUP_TRACK);
  c_track_holdover :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SUP_TRACK && state_d == SUP_HOLDOVER);
  c_holdover_track :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SUP_HOLDOVER && state_d == SUP_TRACK);

  // restart from every state but idle, and every restart cause
  c_restart_agc :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_AGC);
  c_restart_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_SWEEP);
  c_restart_timing :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_TIMING);
  c_restart_cma :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_CMA);
  c_restart_carrier :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_CARRIER);
  c_restart_frame :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_FRAME);
  c_restart_track :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_TRACK);
  c_restart_holdover :
  cover property (@(posedge clk) disable iff (!rst_n) restart && state_q == SUP_HOLDOVER);

  c_restart_retune :
  cover property (@(posedge clk) disable iff (!rst_n) restart && retune);
  c_restart_acq_off :
  cover property (@(posedge clk) disable iff (!rst_n) restart && !retune && !acq_en);
  c_restart_expire :
  cover property (@(posedge clk) disable iff (!rst_n) restart && acq_en && !retune && expire);
  c_restart_loss :
  cover property (@(posedge clk) disable iff (!rst_n)
      restart && acq_en && !retune && !expire && loss);
  c_restart_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      restart && acq_en && !retune && !expire && !loss && step_timeout);

  // settle waits, a DP mode in SUP_CMA with the CMA flag and SUP_FRAME with the frame flag
  c_cma_settle_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SUP_CMA && dual && flags[LOCK_CMA] && !settle_equalizer);
  c_frame_carrier_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SUP_FRAME && flags[LOCK_FRAME] && settle_equalizer && !settle_carrier);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_sup_seq nsy_sup_cov u_nsy_sup_seq_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_q         (state_q),
    .state_d         (state_d),
    .retune          (csr_seq_cfg.retune),
    .acq_en          (cfg.acq_en),
    .expire          (expire),
    .loss            (loss),
    .step_timeout    (step_timeout),
    .restart         (restart),
    .dual            (dual),
    .flags           (lock_seq_flags),
    .settle_equalizer(settle_seq_equalizer),
    .settle_carrier  (settle_seq_carrier)
);
