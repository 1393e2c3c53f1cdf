// ============================================================================
// entry.f : transmitter, replay and idle units with the egress queues
// ============================================================================
rtl/hsd_pkg.sv
rtl/hsd_slot_queue.sv
rtl/hsd_clk_gate.sv
rtl/hsd_ram_1p.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_fec_pkg.sv
rtl/hsd_fec_enc.sv
rtl/hsd_tx_crc.sv
rtl/hsd_tx_arb.sv
rtl/hsd_tx_lane.sv
rtl/hsd_tx.sv
rtl/hsd_replay.sv
rtl/hsd_pm.sv
dv/unit/hsd_tx/tb_hsd_entry.sv
