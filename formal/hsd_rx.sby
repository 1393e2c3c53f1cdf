# ============================================================================
# hsd_rx.sby : receive order and release proof by induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hsd_rx hsd_pkg.sv hsd_tx_crc.sv hsd_ram_1r1w.sv hsd_fec_pkg.sv hsd_fec_dec.sv hsd_rx_fec.sv hsd_rx_frame.sv hsd_rx_reorder.sv hsd_rx.sv hsd_rx_props.sv
prep -top hsd_rx

[files]
../rtl/hsd_pkg.sv
../rtl/hsd_tx_crc.sv
../rtl/hsd_ram_1r1w.sv
../rtl/hsd_fec_pkg.sv
../rtl/hsd_fec_dec.sv
../rtl/hsd_rx_fec.sv
../rtl/hsd_rx_frame.sv
../rtl/hsd_rx_reorder.sv
../rtl/hsd_rx.sv
hsd_rx_props.sv
