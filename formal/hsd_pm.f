// ============================================================================
// hsd_pm.f : unit testbench with the idle entry and exit checker
// ============================================================================
rtl/hsd_pkg.sv
rtl/hsd_pm.sv
dv/unit/hsd_pm/tb_hsd_pm.sv
formal/hsd_pm_props.sv
