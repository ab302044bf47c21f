nsy_ddc_coef_pkg.sv
nsy_ddc_mix.sv
nsy_ddc_hb.sv
nsy_ddc_gear.sv
nsy_ddc.sv
