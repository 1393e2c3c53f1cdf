# ============================================================================
# hsd_fec.sby : lane FEC encoder and decoder proof by induction
# ============================================================================

[tasks]
single_full0
single_full1
single_half0
single_half1
bound_full
bound_half
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
single_full0: read_slang -D FORMAL -D SYNTHESIS -D FEC_SINGLE --top hsd_fec_pair hsd_pkg.sv hsd_fec_pkg.sv hsd_fec_enc.sv hsd_fec_dec.sv hsd_fec_pair.sv hsd_fec_props.sv
single_full1: read_slang -D FORMAL -D SYNTHESIS -D FEC_SINGLE -D FEC_WORD1 --top hsd_fec_pair hsd_pkg.sv hsd_fec_pkg.sv hsd_fec_enc.sv hsd_fec_dec.sv hsd_fec_pair.sv hsd_fec_props.sv
single_half0: read_slang -D FORMAL -D SYNTHESIS -D FEC_SINGLE -D FEC_HALF --top hsd_fec_pair hsd_pkg.sv hsd_fec_pkg.sv hsd_fec_enc.sv hsd_fec_dec.sv hsd_fec_pair.sv hsd_fec_props.sv
single_half1: read_slang -D FORMAL -D SYNTHESIS -D FEC_SINGLE -D FEC_HALF -D FEC_WORD1 --top hsd_fec_pair hsd_pkg.sv hsd_fec_pkg.sv hsd_fec_enc.sv hsd_fec_dec.sv hsd_fec_pair.sv hsd_fec_props.sv
bound_full: read_slang -D FORMAL -D SYNTHESIS --top hsd_fec_pair hsd_pkg.sv hsd_fec_pkg.sv hsd_fec_enc.sv hsd_fec_dec.sv hsd_fec_pair.sv hsd_fec_props.sv
bound_half: read_slang -D FORMAL -D SYNTHESIS -D FEC_HALF --top hsd_fec_pair hsd_pkg.sv hsd_fec_pkg.sv hsd_fec_enc.sv hsd_fec_dec.sv hsd_fec_pair.sv hsd_fec_props.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D FEC_COVER --top hsd_fec_pair hsd_pkg.sv hsd_fec_pkg.sv hsd_fec_enc.sv hsd_fec_dec.sv hsd_fec_pair.sv hsd_fec_props.sv
prep -top hsd_fec_pair

[files]
../rtl/hsd_pkg.sv
../rtl/hsd_fec_pkg.sv
../rtl/hsd_fec_enc.sv
../rtl/hsd_fec_dec.sv
../dv/unit/hsd_fec/hsd_fec_pair.sv
hsd_fec_props.sv
