+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/sched/plc_far_sched.sv
dv/unit/far_sched/tb.sv
