rtl/hsd_pkg.sv
dv/phy/hsd_tb_channel.sv
dv/phy/tb_channel.sv
