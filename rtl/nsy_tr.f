nsy_tr_aaf_pkg.sv
nsy_tr_aaf.sv
nsy_tr_farrow.sv
nsy_tr_pos.sv
nsy_tr_loop.sv
nsy_tr_long.sv
nsy_tr_ted.sv
nsy_tr_gate.sv
nsy_tr_repack.sv
nsy_tr.sv
