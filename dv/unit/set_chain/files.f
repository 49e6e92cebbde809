+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/miss_engine/plc_set_chain.sv
dv/unit/set_chain/tb.sv
