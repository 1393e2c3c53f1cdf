rtl/hsd_pkg.sv
rtl/hsd_dll_ctl_pkg.sv
rtl/hsd_dll_ctl_window.sv
rtl/hsd_dll_ctl_lane.sv
rtl/hsd_dll_ctl_move.sv
rtl/hsd_dll_ctl.sv
dv/unit/hsd_dll_ctl/tb_hsd_dll_ctl_drift.sv
