// ============================================================================
// files.f : RAM wrappers on the macro models
// ============================================================================

+define+HSD_RAM_MACROS
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/hsd_ram_1p.sv
rtl/hsd_ram_1r1w.sv
dv/unit/hsd_ram/tb_hsd_ram.sv
