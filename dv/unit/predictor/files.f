+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
-f rtl/predictor/predictor.f
dv/unit/predictor/tb.sv
rtl/tag_pipe/plc_tag_updates.sv
