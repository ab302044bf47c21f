nsy_csr_capture.sv
nsy_csr_taps.sv
nsy_csr.sv
