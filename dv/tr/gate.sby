[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang --top nsy_tr_gate_formal nsy_tr_gate.sv nsy_tr_repack.sv gate_formal.sv
prep -top nsy_tr_gate_formal
async2sync

[files]
rtl/nsy_tr_gate.sv
rtl/nsy_tr_repack.sv
dv/tr/gate_formal.sv
