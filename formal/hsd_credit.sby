# ============================================================================
# hsd_credit.sby : credit conservation proof, one class per task
# ============================================================================

[tasks]
class0
class6

[options]
mode bmc
class0: depth 10
class6: depth 9

[engines]
smtbmc yices

[script]
class0: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=0 --top hsd_credit hsd_pkg.sv hsd_credit.sv hsd_credit_props.sv
class6: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=6 --top hsd_credit hsd_pkg.sv hsd_credit.sv hsd_credit_props.sv
setundef -anyseq
prep -top hsd_credit

[files]
../rtl/hsd_pkg.sv
../rtl/hsd_credit.sv
hsd_credit_props.sv
