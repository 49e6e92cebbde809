+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/sched/plc_near_sched.sv
dv/unit/near_sched/tb.sv
