[options]
mode prove
depth 2
timeout {timeout}

[engines]
smtbmc yices

[script]
read_slang --top nsy_cfe {rtl}/nsy_pkg.sv {rtl}/nsy_rst_sync.sv {rtl}/nsy_ram_sp.sv {rtl}/nsy_ram_1r1w.sv -F {rtl}/nsy_common.f -F {rtl}/nsy_cfe.f {proofs}/nsy_cfe_valid_chk.sv
prep -top nsy_cfe
async2sync
