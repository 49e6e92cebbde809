+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/sched/plc_attach.sv
dv/unit/attach/tb.sv
