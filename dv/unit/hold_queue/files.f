+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/miss_engine/plc_hold_queue.sv
dv/unit/hold_queue/tb.sv
