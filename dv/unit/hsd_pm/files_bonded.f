rtl/hsd_pkg.sv
rtl/hsd_pm.sv
dv/unit/hsd_pm/tb_hsd_pm_bonded.sv
