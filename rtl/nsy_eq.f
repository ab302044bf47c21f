nsy_eq_pkg.sv
nsy_eq_sym.sv
nsy_eq_err.sv
nsy_eq_phase.sv
nsy_eq_win.sv
nsy_eq_taps.sv
nsy_eq_disp.sv
nsy_eq_sep.sv
nsy_eq_degen.sv
nsy_eq_map.sv
nsy_eq.sv
