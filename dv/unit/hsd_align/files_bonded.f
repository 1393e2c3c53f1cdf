rtl/hsd_pkg.sv
rtl/hsd_clk_gate.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_align_lane.sv
rtl/hsd_align_module.sv
rtl/hsd_align.sv
dv/unit/hsd_align/tb_hsd_align_bonded.sv
