nsy_csr_capture.sv
nsy_csr.sv
