rtl/hsd_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_slot_queue.sv
rtl/hsd_msg_pkg.sv
rtl/hsd_msg_unpack.sv
rtl/hsd_msg_tx.sv
rtl/hsd_msg_rx.sv
rtl/hsd_msg_stx.sv
rtl/hsd_msg_srx.sv
rtl/hsd_msg.sv
dv/unit/hsd_msg/tb_hsd_msg_first.sv
