nsy_pol_lut_pkg.sv
nsy_pol_pkg.sv
nsy_pol_comb.sv
nsy_pol_est.sv
nsy_pol_lag.sv
nsy_pol.sv
