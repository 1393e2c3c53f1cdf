// ============================================================================
// files.f : synthesized netlist with cell and macro models
// ============================================================================

-f build/gate/cells.f
build/gate/hsd_top_netlist.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/hsd_pkg.sv
+incdir+dv/top
dv/phy/hsd_tb_channel.sv
dv/top/hsd_tb_top_ifs.sv
dv/top/hsd_tb_top_pkg.sv
dv/top/tb_top.sv
dv/gate/tb_gate_reset.sv
