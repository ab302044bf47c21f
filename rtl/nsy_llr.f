nsy_llr_calc.sv
nsy_llr_est.sv
nsy_llr_frame.sv
nsy_llr_ring.sv
nsy_llr_fifo.sv
nsy_llr_count.sv
nsy_llr.sv
