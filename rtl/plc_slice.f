+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
-f rtl/front_end/front_end.f
-f rtl/csr/csr.f
-f rtl/tag_pipe/tag_pipe.f
-f rtl/victim_sel/victim_sel.f
-f rtl/predictor/predictor.f
-f rtl/miss_engine/miss_engine.f
-f rtl/wb_engine/wb_engine.f
-f rtl/sched/sched.f
rtl/top/plc_reset_sync.sv
rtl/top/plc_slice.sv
