rtl/sched/plc_near_sched.sv
rtl/sched/plc_far_sched.sv
rtl/sched/plc_attach.sv
