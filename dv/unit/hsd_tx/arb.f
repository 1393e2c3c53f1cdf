rtl/hsd_pkg.sv
rtl/hsd_tx_arb.sv
dv/unit/hsd_tx/tb_hsd_tx_arb.sv
