rtl/ram/plc_ram_1p.sv
rtl/ram/plc_ram_1r1w.sv
