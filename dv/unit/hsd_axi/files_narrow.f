rtl/hsd_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_fifo.sv
rtl/hsd_slot_queue.sv
rtl/hsd_axi_pkg.sv
rtl/hsd_axi_ramq.sv
rtl/hsd_axi_mwq.sv
rtl/hsd_axi_parse.sv
rtl/hsd_axi_sub_wr.sv
rtl/hsd_axi_sub_rd.sv
rtl/hsd_axi_mgr.sv
rtl/hsd_axi_egress.sv
rtl/hsd_axi.sv
dv/unit/hsd_axi/hsd_axi_tb_if.sv
dv/unit/hsd_axi/hsd_axi_tb_pkg.sv
dv/unit/hsd_axi/tb_hsd_axi.sv
dv/unit/hsd_axi/tb_hsd_axi_narrow.sv
