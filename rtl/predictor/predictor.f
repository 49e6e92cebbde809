rtl/predictor/plc_predictor.sv
