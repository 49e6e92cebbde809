rtl/victim_sel/plc_vsel_sort.sv
rtl/victim_sel/plc_vsel_place.sv
rtl/victim_sel/plc_vsel_bm.sv
rtl/victim_sel/plc_victim_sel.sv
