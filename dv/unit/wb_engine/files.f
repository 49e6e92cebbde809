+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
-f rtl/wb_engine/wb_engine.f
dv/unit/wb_engine/tb.sv
