+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tb/tests
-f rtl/plc_slice.f
-f dv/cover/cover.f
dv/tb/tb_axi_if.sv
dv/tb/tb_apb_if.sv
dv/tb/tb_slice_if.sv
dv/tb/tb_pkg.sv
dv/tb/tests/tb_test_pkg.sv
dv/tb/tb_top.sv
dv/refmodel/plc_ref.c
