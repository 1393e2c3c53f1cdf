# ============================================================================
# hsd_credit.sby : credit conservation by induction at narrow counts
# ============================================================================

[tasks]
class0
class1
class2
class3
class4
class5
class6
wrap

[options]
~wrap: mode prove
~wrap: depth 3
wrap: mode cover
wrap: depth 24

[engines]
smtbmc bitwuzla

[script]
class0: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=0 -G CNT_W=6 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
class1: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=1 -G CNT_W=6 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
class2: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=2 -G CNT_W=6 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
class3: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=3 -G CNT_W=6 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
class4: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=4 -G CNT_W=6 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
class5: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=5 -G CNT_W=6 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
class6: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=6 -G CNT_W=6 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
wrap: read_slang -D FORMAL -D SYNTHESIS -D PROVE_CLASS=6 -G CNT_W=4 --top hsd_credit_small hsd_pkg.sv hsd_credit.sv hsd_credit_small.sv hsd_credit_props.sv
setundef -anyseq
prep -top hsd_credit_small

[files]
../rtl/hsd_pkg.sv
../rtl/hsd_credit.sv
hsd_credit_small.sv
hsd_credit_props.sv
