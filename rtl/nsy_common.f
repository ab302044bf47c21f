nsy_sine_pkg.sv
nsy_sincos.sv
nsy_mpower.sv
nsy_rot.sv
nsy_cordic.sv
