rtl/hsd_pkg.sv
dv/common/hsd_tb_lfsr_pkg.sv
rtl/hsd_clk_gate.sv
rtl/hsd_fec_pkg.sv
rtl/hsd_fec_enc.sv
rtl/hsd_tx_crc.sv
rtl/hsd_tx_arb.sv
rtl/hsd_tx_lane.sv
rtl/hsd_tx.sv
dv/unit/hsd_tx/tb_hsd_tx.sv
