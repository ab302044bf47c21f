nsy_cfe_est.sv
nsy_cfe_loop.sv
nsy_cfe.sv
