rtl/wb_engine/plc_wb_match.sv
rtl/wb_engine/plc_wb_engine.sv
