nsy_sup_pkg.sv
nsy_sup_lock.sv
nsy_sup_sweep.sv
nsy_sup_check.sv
nsy_sup_hand.sv
nsy_sup_fade.sv
nsy_sup_settle.sv
nsy_sup_seq.sv
nsy_sup_freq.sv
nsy_sup_stamp.sv
nsy_sup_stats.sv
nsy_sup.sv
