yosys read_slang -F rtl/nsy_top.f --top nsy_top
yosys hierarchy -check -top nsy_top
yosys proc
yosys flatten
yosys opt_clean

# no latch is intended anywhere in the design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# combinational loops, undriven and multiply driven nets
yosys check -assert -initdrv
yosys tee -q -o $::env(ELAB_DIR)/stat.txt stat
