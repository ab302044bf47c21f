[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top nsy_tr_repack_formal nsy_tr_repack.sv repack_formal.sv
prep -top nsy_tr_repack_formal
async2sync

[files]
rtl/nsy_tr_repack.sv
dv/tr/repack_formal.sv
