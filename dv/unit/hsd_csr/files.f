rtl/hsd_pkg.sv
rtl/hsd_csr_pkg.sv
rtl/hsd_csr_access.sv
rtl/hsd_csr_ctrl.sv
rtl/hsd_csr_counters.sv
rtl/hsd_csr_status.sv
rtl/hsd_csr_remote.sv
rtl/hsd_csr.sv
dv/unit/hsd_csr/tb_hsd_csr.sv
dv/unit/hsd_csr/tb_hsd_csr_bonded.sv
dv/unit/hsd_csr/tb_hsd_csr_regs.c
