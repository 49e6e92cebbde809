+incdir+rtl/include
rtl/pkg/plc_pkg.sv
-f rtl/ram/ram.f
rtl/csr/plc_regs_pkg.sv
rtl/csr/plc_csr.sv
dv/unit/csr/tb.sv
