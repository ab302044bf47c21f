nsy_sincos.sv
nsy_mpower.sv
nsy_rot.sv
nsy_cordic.sv
