+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
-f rtl/miss_engine/miss_engine.f
dv/unit/miss_engine/tb.sv
