-f rtl/hsd.f
+incdir+dv/top
dv/phy/hsd_tb_channel.sv
dv/top/hsd_tb_top_ifs.sv
dv/top/hsd_tb_top_pkg.sv
dv/top/tb_top.sv
