nsy_csr.sv
