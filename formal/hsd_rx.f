// ============================================================================
// hsd_rx.f : link testbench with the receive sequence checker
// ============================================================================
rtl/hsd_pkg.sv
dv/common/hsd_tb_lfsr_pkg.sv
rtl/hsd_slot_queue.sv
rtl/hsd_clk_gate.sv
rtl/hsd_fec_pkg.sv
rtl/hsd_fec_enc.sv
rtl/hsd_tx_crc.sv
rtl/hsd_tx_arb.sv
rtl/hsd_tx_lane.sv
rtl/hsd_tx.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_fec_pkg.sv
rtl/hsd_fec_dec.sv
rtl/hsd_rx_fec.sv
rtl/hsd_rx_frame.sv
rtl/hsd_rx_reorder.sv
rtl/hsd_rx.sv
dv/unit/hsd_rx/tb_hsd_link.sv
formal/hsd_rx_props.sv
