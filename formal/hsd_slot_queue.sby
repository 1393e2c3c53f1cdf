# ============================================================================
# hsd_slot_queue.sby : slot queue proof at a depth of 16
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G DEPTH=16 --top hsd_slot_queue hsd_pkg.sv hsd_slot_queue.sv hsd_slot_queue_props.sv
prep -top hsd_slot_queue

[files]
../rtl/hsd_pkg.sv
../rtl/hsd_slot_queue.sv
hsd_slot_queue_props.sv
