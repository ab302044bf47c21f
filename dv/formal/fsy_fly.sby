[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top nsy_fsy_fly_formal nsy_pkg.sv nsy_fsy_pkg.sv nsy_fsy_win.sv nsy_fsy_pil.sv nsy_fsy_fly.sv fsy_fly_formal.sv
prep -top nsy_fsy_fly_formal
async2sync

[files]
rtl/nsy_pkg.sv
rtl/nsy_fsy_pkg.sv
rtl/nsy_fsy_win.sv
rtl/nsy_fsy_pil.sv
rtl/nsy_fsy_fly.sv
dv/formal/fsy_fly_formal.sv
