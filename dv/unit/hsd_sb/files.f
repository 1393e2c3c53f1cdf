rtl/hsd_pkg.sv
rtl/hsd_sync.sv
rtl/hsd_sb_tx.sv
rtl/hsd_sb_rx.sv
rtl/hsd_sb_req.sv
rtl/hsd_sb_rsp.sv
rtl/hsd_sb.sv
dv/unit/hsd_sb/tb_hsd_sb.sv
