-f rtl/hsd.f
dv/phy/hsd_tb_channel.sv
dv/phy/tb_train.sv
