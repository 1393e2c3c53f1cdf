# ============================================================================
# M20.eqy : alignment comma counter counting down, against the design
# ============================================================================

# The comma counter is left unmatched, and both copies start it at its
# reset value of zero, so that the proof covers the cycles after a reset.

[gold]
read_slang -D SYNTHESIS --top hsd_align_lane gold/hsd_pkg.sv gold/hsd_align_lane.sv
prep -top hsd_align_lane
setattr -set init 2'b0 w:commas_r

[gate]
read_slang -D SYNTHESIS --top hsd_align_lane gate/hsd_pkg.sv gate/hsd_align_lane.sv
prep -top hsd_align_lane
setattr -set init 2'b0 w:commas_r

[match hsd_align_lane]
gold-nomatch commas_r
gate-nomatch commas_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
depth 10
