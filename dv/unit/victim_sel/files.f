+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
-f rtl/victim_sel/victim_sel.f
dv/unit/victim_sel/tb.sv
dv/refmodel/plc_ref.c
