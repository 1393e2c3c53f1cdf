# ============================================================================
# hsd_replay_bonded.sby : replay window proof at two modules
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hsd_replay -G NUM_MODULES=2 hsd_pkg.sv hsd_ram_1p_free.sv hsd_replay.sv hsd_replay_props.sv
setundef -undriven -anyseq
prep -top hsd_replay

[files]
../rtl/hsd_pkg.sv
../rtl/hsd_replay.sv
hsd_ram_1p_free.sv
hsd_replay_props.sv
