rtl/csr/plc_regs_pkg.sv
rtl/csr/plc_csr.sv
