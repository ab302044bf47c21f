# cell functions from the liberty files, macros kept as black boxes for their own model
yosys -import
foreach lib $::env(CELL_LIBS) {
  read_liberty -overwrite -ignore_miss_func $lib
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty -lib -overwrite $lib
}
read_verilog $::env(NETLIST)
hierarchy -check -top nsy_csr
flatten
opt_clean
write_verilog -noattr $::env(MODEL)
