# ============================================================================
# M09.eqy : sideband quiet counter counting down, against the design
# ============================================================================

# The submodules are black boxes, because their sources are the same in
# both copies. The quiet counter is left unmatched, and both copies start
# it at its reset value of zero, so that the proof covers the cycles after
# a reset.

[gold]
read_slang -D SYNTHESIS --top hsd_sb gold/hsd_pkg.sv gold/hsd_sync.sv gold/hsd_sb_tx.sv gold/hsd_sb_rx.sv gold/hsd_sb_req.sv gold/hsd_sb_rsp.sv gold/hsd_sb.sv
blackbox hsd_sync hsd_sb_tx hsd_sb_rx hsd_sb_req hsd_sb_rsp
prep -top hsd_sb
setattr -set init 12'b0 w:quiet_r

[gate]
read_slang -D SYNTHESIS --top hsd_sb gate/hsd_pkg.sv gate/hsd_sync.sv gate/hsd_sb_tx.sv gate/hsd_sb_rx.sv gate/hsd_sb_req.sv gate/hsd_sb_rsp.sv gate/hsd_sb.sv
blackbox hsd_sync hsd_sb_tx hsd_sb_rx hsd_sb_req hsd_sb_rsp
prep -top hsd_sb
setattr -set init 12'b0 w:quiet_r

[match hsd_sb]
gold-nomatch quiet_r
gate-nomatch quiet_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
depth 10
