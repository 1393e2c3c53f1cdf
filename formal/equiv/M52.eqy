# ============================================================================
# M52.eqy : near low edge taken on a tie, against the design
# ============================================================================

# The mutant differs only when both low edges are equal, where either
# operand gives the same code, so the registers match one to one.

[gold]
read_slang -D SYNTHESIS --top hsd_dll_ctl_lane gold/hsd_pkg.sv gold/hsd_dll_ctl_pkg.sv gold/hsd_dll_ctl_window.sv gold/hsd_dll_ctl_lane.sv
prep -top hsd_dll_ctl_lane

[gate]
read_slang -D SYNTHESIS --top hsd_dll_ctl_lane gate/hsd_pkg.sv gate/hsd_dll_ctl_pkg.sv gate/hsd_dll_ctl_window.sv gate/hsd_dll_ctl_lane.sv
prep -top hsd_dll_ctl_lane

[strategy sat]
use sat
depth 2
