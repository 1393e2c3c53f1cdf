// ============================================================================
// hsd_replay_bonded.f : bonded unit testbench with its formal checker
// ============================================================================
rtl/hsd_pkg.sv
rtl/hsd_ram_1p.sv
rtl/hsd_replay.sv
dv/unit/hsd_replay/tb_hsd_replay.sv
dv/unit/hsd_replay/tb_hsd_replay_bonded.sv
formal/hsd_replay_props.sv
