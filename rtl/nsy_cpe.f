nsy_cpe_prefix.sv
nsy_cpe_unwrap.sv
nsy_cpe.sv
