nsy_ain_agc.sv
nsy_ain.sv
