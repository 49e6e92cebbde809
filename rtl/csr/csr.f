rtl/csr/plc_csr.sv
