rtl/hsd_pkg.sv
rtl/hsd_sync.sv
rtl/hsd_sb_tx.sv
rtl/hsd_sb_rx.sv
rtl/hsd_sb_req.sv
rtl/hsd_sb_rsp.sv
rtl/hsd_sb.sv
rtl/hsd_ltsm_pkg.sv
rtl/hsd_ltsm_report.sv
rtl/hsd_ltsm_lanes.sv
rtl/hsd_ltsm_ctrl.sv
rtl/hsd_ltsm.sv
dv/unit/hsd_ltsm/tb_hsd_ltsm_bonded.sv
