[options]
mode prove
depth 4
timeout {timeout}

[engines]
smtbmc yices

[script]
read_slang --top nsy_cpe {rtl}/nsy_pkg.sv {rtl}/nsy_rst_sync.sv {rtl}/nsy_ram_sp.sv {rtl}/nsy_ram_1r1w.sv -F {rtl}/nsy_common.f -F {rtl}/nsy_cpe.f {proofs}/nsy_cpe_prefix_env_chk.sv
prep -top nsy_cpe
async2sync
