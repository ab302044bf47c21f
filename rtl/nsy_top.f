nsy_pkg.sv
nsy_rst_sync.sv
nsy_ram_sp.sv
nsy_ram_1r1w.sv
-F nsy_common.f
-F nsy_ain.f
-F nsy_ddc.f
-F nsy_pol.f
-F nsy_tr.f
-F nsy_eq.f
-F nsy_cfe.f
-F nsy_cpe.f
-F nsy_fsy.f
-F nsy_llr.f
-F nsy_sup.f
-F nsy_csr.f
nsy_top.sv
