// ============================================================================
// hsd_slot_queue.f : unit testbench with its formal checker
// ============================================================================
rtl/hsd_pkg.sv
rtl/hsd_slot_queue.sv
dv/unit/hsd_slot_queue/tb_hsd_slot_queue.sv
formal/hsd_slot_queue_props.sv
