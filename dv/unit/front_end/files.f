+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/front_end/plc_find_first.sv
rtl/front_end/plc_decode.sv
rtl/front_end/plc_front_end.sv
dv/unit/front_end/tb.sv
