[tasks]
bpsk
qpsk

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
bpsk: read_slang --top nsy_cpe_unwrap_formal -G QPSK=0 nsy_pkg.sv nsy_cpe_unwrap.sv cpe_unwrap_formal.sv
qpsk: read_slang --top nsy_cpe_unwrap_formal -G QPSK=1 nsy_pkg.sv nsy_cpe_unwrap.sv cpe_unwrap_formal.sv
prep -top nsy_cpe_unwrap_formal
async2sync

[files]
rtl/nsy_pkg.sv
rtl/nsy_cpe_unwrap.sv
dv/formal/cpe_unwrap_formal.sv
