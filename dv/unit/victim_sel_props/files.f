+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/victim_sel/victim_sel.f
dv/formal/plc_vsel_props_pkg.sv
dv/formal/plc_vsel_props_sva.sv
dv/formal/plc_vsel_stage_sva.sv
dv/unit/victim_sel_props/tb.sv
