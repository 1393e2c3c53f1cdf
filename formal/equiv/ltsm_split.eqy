# ============================================================================
# ltsm_split.eqy : split training controller against the single module
# ============================================================================

# gold/ holds hsd_pkg.sv and hsd_ltsm.sv as they were before the split, and
# gate/ the current hsd_pkg.sv and hsd_ltsm*.sv. The gate is flattened, and
# each register of a submodule is matched to the register of the same name
# in the gold design. The step code of the state machine is left unmatched,
# because only its value with a step request is used.

[gold]
read_slang -D SYNTHESIS --top hsd_ltsm gold/hsd_pkg.sv gold/hsd_ltsm.sv
prep -top hsd_ltsm

[gate]
read_slang -D SYNTHESIS --top hsd_ltsm gate/hsd_pkg.sv gate/hsd_ltsm_pkg.sv gate/hsd_ltsm_report.sv gate/hsd_ltsm_lanes.sv gate/hsd_ltsm_ctrl.sv gate/hsd_ltsm.sv
prep -top hsd_ltsm
flatten
opt_clean

[match hsd_ltsm]
gate-nomatch step_code
gate-nomatch u_ctrl.step_code
gate-match /u_[a-z]+\.([a-z_]+_r)/ \1

[strategy sat]
use sat
depth 5
