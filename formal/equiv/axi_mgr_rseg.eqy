# ============================================================================
# axi_mgr_rseg.eqy : registered R-segment state against the decoded one
# ============================================================================

# gold/ holds hsd_axi_mgr.sv as it was before seg_open_r and id_differs_r,
# and gate/ the current one, each with the packages and submodules of the
# current tree. The queues are black boxes, because their sources are the
# same in both copies. The R-segment state and the logic between its
# registers are left unmatched, so that one partition holds both copies of
# the loop and its proof can relate the new registers to the old ones.
# Every unmatched register starts at zero, its reset value or, for the two
# IDs, one that normal operation can load, so the proof covers the cycles
# after a reset.

[gold]
read_slang -D SYNTHESIS --blackboxed-module hsd_fifo --blackboxed-module hsd_axi_ramq --blackboxed-module hsd_axi_mwq --top hsd_axi_mgr gold/hsd_pkg.sv gold/hsd_axi_pkg.sv gold/hsd_ram_1r1w.sv gold/hsd_fifo.sv gold/hsd_axi_ramq.sv gold/hsd_axi_mwq.sv gold/hsd_axi_mgr.sv
prep -top hsd_axi_mgr
setattr -set init 5'b0 w:seg_beats_r
setattr -set init 16'b0 w:stage_id_r
setattr -set init 16'b0 w:seg_id_r

[gate]
read_slang -D SYNTHESIS --blackboxed-module hsd_fifo --blackboxed-module hsd_axi_ramq --blackboxed-module hsd_axi_mwq --top hsd_axi_mgr gate/hsd_pkg.sv gate/hsd_axi_pkg.sv gate/hsd_ram_1r1w.sv gate/hsd_fifo.sv gate/hsd_axi_ramq.sv gate/hsd_axi_mwq.sv gate/hsd_axi_mgr.sv
prep -top hsd_axi_mgr
setattr -set init 5'b0 w:seg_beats_r
setattr -set init 16'b0 w:stage_id_r
setattr -set init 16'b0 w:seg_id_r
setattr -set init 1'b0 w:seg_open_r
setattr -set init 1'b0 w:id_differs_r

[match hsd_axi_mgr]
gold-nomatch seg_beats_r
gold-nomatch stage_id_r
gold-nomatch seg_id_r
gold-nomatch stage_take
gold-nomatch beats_after
gold-nomatch seg_close
gold-nomatch id_switch
gold-nomatch seg_desc*
gold-nomatch r_hs
gate-nomatch seg_beats_r
gate-nomatch stage_id_r
gate-nomatch seg_id_r
gate-nomatch seg_open_r
gate-nomatch id_differs_r
gate-nomatch stage_take
gate-nomatch beats_after
gate-nomatch seg_close
gate-nomatch id_switch
gate-nomatch seg_desc*
gate-nomatch r_hs
gate-nomatch stage_load

# The loop needs an invariant that induction of a fixed depth does not find
[strategy pdr]
use sby
engine abc pdr
timeout 600
depth 10
