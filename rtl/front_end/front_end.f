rtl/front_end/plc_find_first.sv
rtl/front_end/plc_decode.sv
rtl/front_end/plc_resp_order.sv
rtl/front_end/plc_front_end.sv
rtl/front_end/plc_resp_sched.sv
