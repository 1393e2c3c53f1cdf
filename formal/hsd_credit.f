// ============================================================================
// hsd_credit.f : unit testbench with its formal checker
// ============================================================================
rtl/hsd_pkg.sv
rtl/hsd_credit.sv
dv/unit/hsd_credit/tb_hsd_credit.sv
formal/hsd_credit_props.sv
