+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/front_end/plc_find_first.sv
rtl/front_end/plc_decode.sv
rtl/front_end/plc_resp_order.sv
rtl/front_end/plc_resp_sched.sv
dv/unit/resp_sched/tb.sv
