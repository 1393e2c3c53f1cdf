// Hallstatt-D2D RTL, package first
rtl/hsd_pkg.sv
// wrappers
rtl/hsd_reset.sv
rtl/hsd_sync.sv
rtl/hsd_clk_gate.sv
rtl/hsd_ram_1p.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_fifo.sv
rtl/hsd_slot_queue.sv
// hsd_sb
rtl/hsd_sb_tx.sv
rtl/hsd_sb_rx.sv
rtl/hsd_sb_req.sv
rtl/hsd_sb_rsp.sv
rtl/hsd_sb.sv
// hsd_ltsm
rtl/hsd_ltsm_pkg.sv
rtl/hsd_ltsm_report.sv
rtl/hsd_ltsm_lanes.sv
rtl/hsd_ltsm_ctrl.sv
rtl/hsd_ltsm.sv
// hsd_dll_ctl
rtl/hsd_dll_ctl_pkg.sv
rtl/hsd_dll_ctl_window.sv
rtl/hsd_dll_ctl_lane.sv
rtl/hsd_dll_ctl_move.sv
rtl/hsd_dll_ctl.sv
// hsd_align
rtl/hsd_align_lane.sv
rtl/hsd_align_module.sv
rtl/hsd_align.sv
// hsd_lane_map
rtl/hsd_lane_map.sv
// lane FEC
rtl/hsd_fec_pkg.sv
rtl/hsd_fec_enc.sv
rtl/hsd_fec_dec.sv
// hsd_tx
rtl/hsd_tx_crc.sv
rtl/hsd_tx_arb.sv
rtl/hsd_tx_lane.sv
rtl/hsd_tx.sv
// hsd_rx
rtl/hsd_rx_fec.sv
rtl/hsd_rx_frame.sv
rtl/hsd_rx_reorder.sv
rtl/hsd_rx.sv
// hsd_replay
rtl/hsd_replay.sv
// hsd_credit
rtl/hsd_credit.sv
// hsd_pm
rtl/hsd_pm.sv
// hsd_axi
rtl/hsd_axi_pkg.sv
rtl/hsd_axi_ramq.sv
rtl/hsd_axi_mwq.sv
rtl/hsd_axi_parse.sv
rtl/hsd_axi_sub_wr.sv
rtl/hsd_axi_sub_rd.sv
rtl/hsd_axi_mgr.sv
rtl/hsd_axi_egress.sv
rtl/hsd_axi.sv
// hsd_msg
rtl/hsd_msg_pkg.sv
rtl/hsd_msg_unpack.sv
rtl/hsd_msg_tx.sv
rtl/hsd_msg_rx.sv
rtl/hsd_msg_stx.sv
rtl/hsd_msg_srx.sv
rtl/hsd_msg.sv
// hsd_csr
rtl/hsd_csr_pkg.sv
rtl/hsd_csr_access.sv
rtl/hsd_csr_ctrl.sv
rtl/hsd_csr_counters.sv
rtl/hsd_csr_status.sv
rtl/hsd_csr_remote.sv
rtl/hsd_csr.sv
// top
rtl/hsd_top.sv
