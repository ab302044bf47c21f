[options]
mode prove
depth 4
timeout {timeout}

[engines]
smtbmc yices

[script]
read_slang --top nsy_sup {rtl}/nsy_pkg.sv {rtl}/nsy_rst_sync.sv {rtl}/nsy_ram_sp.sv {rtl}/nsy_ram_1r1w.sv -F {rtl}/nsy_common.f -F {rtl}/nsy_sup.f {proofs}/nsy_sup_flush_chk.sv
prep -top nsy_sup
async2sync
