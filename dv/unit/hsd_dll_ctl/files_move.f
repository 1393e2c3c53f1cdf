rtl/hsd_pkg.sv
rtl/hsd_dll_ctl_pkg.sv
rtl/hsd_dll_ctl_move.sv
dv/unit/hsd_dll_ctl/tb_hsd_dll_ctl_move.sv
