rtl/miss_engine/plc_set_chain.sv
rtl/miss_engine/plc_hold_queue.sv
rtl/miss_engine/plc_hazard_cam.sv
rtl/miss_engine/plc_mshr_setup.sv
rtl/miss_engine/plc_mshr_far.sv
rtl/miss_engine/plc_mshr_fill.sv
rtl/miss_engine/plc_mshr_near.sv
rtl/miss_engine/plc_mshr_fail.sv
rtl/miss_engine/plc_miss_engine.sv
