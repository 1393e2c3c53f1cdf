# ============================================================================
# hsd_pm.sby : idle entry and exit proof of the transmitter by induction
# ============================================================================

[tasks]
small
full
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -D SYNTHESIS -D PM_NARROW -G MIN_HOLD=4 -G MIN_QUIET=2 -G REFRESH_BUDGET=252 -G REFRESH_FLOOR=6 --top hsd_pm hsd_pkg.sv hsd_pm.sv hsd_pm_props.sv
full: read_slang -D FORMAL -D SYNTHESIS --top hsd_pm hsd_pkg.sv hsd_pm.sv hsd_pm_props.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D PM_NARROW -D PM_COVER -G MIN_HOLD=4 -G MIN_QUIET=2 -G REFRESH_BUDGET=252 -G REFRESH_FLOOR=6 --top hsd_pm hsd_pkg.sv hsd_pm.sv hsd_pm_props.sv
setundef -anyseq
prep -top hsd_pm

[files]
../rtl/hsd_pkg.sv
../rtl/hsd_pm.sv
hsd_pm_props.sv
