nsy_fsy_pkg.sv
nsy_fsy_corr.sv
nsy_fsy_det.sv
nsy_fsy_win.sv
nsy_fsy_pil.sv
nsy_fsy_fly.sv
nsy_fsy_out.sv
nsy_fsy_rep.sv
nsy_fsy.sv
