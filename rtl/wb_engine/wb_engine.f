rtl/wb_engine/plc_wb_engine.sv
