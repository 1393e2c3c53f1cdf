// ============================================================================
// files_flops.f : RAM wrappers on flop arrays
// ============================================================================

rtl/hsd_ram_1p.sv
rtl/hsd_ram_1r1w.sv
dv/unit/hsd_ram/tb_hsd_ram.sv
