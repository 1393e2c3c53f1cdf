rtl/hsd_pkg.sv
rtl/hsd_csr_counters.sv
rtl/hsd_csr.sv
dv/unit/hsd_csr/tb_hsd_csr.sv
