.. ============================================================================
.. known_issues.rst : known issues, missed targets and missing features
.. ============================================================================

============
Known Issues
============

.. sectnum::

Failing Tests
=============

No test is known to fail. A test that fails is listed in a table here with
its reason. It stays in its list and is reported by its make target, but it
does not fail that target or continuous integration.

Open Items
==========

The items below are known weaknesses, checks not yet built and features not
yet built. Each has a line and its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make ci`` takes more processor time than the 12,000 s held so that
       it finishes within 120 minutes on two cores.
     - The last run of ``.ci/run`` in a clean clone took 12,679 s on a shared
       8-core machine, 8,027 s of them in ``make test`` and 3,606 s in
       ``make coverage``. ``make ci-estimate`` replays its jobs in 114.8
       minutes on 2 quiet cores, within the 120 minutes, but a busier machine
       can take longer.
   * - The bonded build of two modules is not complete, and in-band
       lane-rate change is not built.
     - The requirements list them as later hardware features. Selective
       replay, low-power idle and the lane FEC are built. Of the bonded
       build, the specification, the replay models at the bonded ratios and
       the units named in the README take ``NUM_MODULES`` and pass their own
       tests at 2. ``hsd_tx``, ``hsd_rx`` and ``hsd_top`` do not take it
       yet, so the bonded top-level testbench, its tests and
       targets, the bonded synthesis and layout, and the top-level runs of
       the review findings DR-36 to DR-40 are not yet done.
   * - The selective model of the bonded ratios takes 211 s of the five
       minutes allowed to a model.
     - It ran in 211 s at a load average of 13 to 21 on 8 cores (``make
       model``). On a busier machine it may pass five minutes and fail. At
       the bonded ratio no flit is held above E after an advance, so the
       NAK raised on an advance is checked at the single-module ratio only,
       and the next larger size does not finish in five minutes.
   * - The run without FEC of ``make fec-goodput`` (``top_fec_goodput_off``)
       is reported, not judged, and it fails.
     - At 1e-5 per bit without FEC the CRC burst detector retrains the link
       again and again, as the Lane FEC chapter expects. In the last run
       (seed 93) the link went down in cycle 271,769, early in the window
       with errors, and stayed down while the errors were on, so the
       delivery watchdog of the testbench ended the run 80,000 cycles later,
       before the window closed and before any goodput figure was printed.
       Its 5,039,522 checks up to then found no failure. The target applies
       to the run with FEC, which passes.
   * - At 1e-4 per bit from reset, a limit of 4 mismatched words can still
       lose a lane in training.
     - One bit error can cost two words of the PRBS check, so three errors in
       one 32-word step of the calibration walk exceed the limit. In a run of
       ``dll_ber_track`` at 1e-4 from reset (seed 65), both samplers of lane
       12 failed sweep code 66 and the calibration dropped the lane. That is
       about one training in ten at 1e-4. At 1e-5, the rate of the
       specification, the risk is negligible (``make fec-training``), and the
       tests train at 1e-5 and raise the rate to 1e-4 once traffic runs.
   * - The error streams of the goodput and FEC tests repeat between
       neighbouring seeds.
     - Direction *d* of a run with seed *s* draws its errors from a stream
       seeded by *s* XOR *d*, so direction 1 of seed *s* has the errors of
       direction 0 of seed *s* XOR 1. A sweep over neighbouring seeds
       therefore repeats streams, so a sweep of seeds must skip the partner
       of every seed it uses. Changing the seeding would move every goodput
       figure of the README, so it is left as it is.
   * - A credit field taken in two consecutive cycles makes the rotation of
       the second entry pass over one class.
     - The field is sent twice with the same rotate class, and the rotation
       advances twice, so the next class waits a whole round, 14 flits in
       place of seven (Reliability, Credit Returns). The transmitter can
       take the field in this way when an idle entry follows the last beat
       of a flit. Credits are still exact, because the counts are
       cumulative, and only the refresh of a lost report is delayed.
   * - A move cut by the partner's idle entry clears the due flag of its
       lane, so HOLD can fall while the receiver is idle.
     - The partner can decide to enter idle in the cycles before the first
       flit with HOLD reaches it. The cut lane falls due again at the first
       catch-up update after the next exit, so when it was the only lane
       due its move waits one idle round of the partner (about 7,900 cycles,
       one code of drift at the limit). The nearest edge stayed 4 codes from
       the range end in both ``top_idle_hold_one_end`` and
       ``top_idle_hold_both_ends`` (``make idle-hold``). Keeping the cut lane
       due would hold the partner awake.
   * - In the HOLD runs each direction spends 74.2% to 74.3% of the cycles in
       idle, below the 75% of the residency target.
     - ``top_idle_hold_one_end`` and ``top_idle_hold_both_ends`` report the
       residency beside the target and do not check it (``make idle-hold``).
       With the budget that bounds each idle period, the 400,000 cycles hold
       57 idle periods in each direction, and the first 100,000-cycle window,
       which holds the batch of moves, is at 67.7% to 68.6%. The residency
       target itself is measured without moves by ``top_idle_residency``
       (78.8% in both directions).
   * - The exit latency target of 256 cycles holds at the default exit length
       of 5 blocks, not at the longest.
     - With PM_CTRL.EXIT_BLOCKS at 15 an exit took up to 317 cycles to the
       first delivered flit in a run of ``top_idle_exit_latency``, because
       each block adds 16 cycles. The default gives a worst case of 157.
   * - After a retrain, a link-down or a reset of one die, a partner whose
       receiver is in low-power idle records RETRAIN_CAUSE IDLE_EXIT and
       counts a failed exit, not PARTNER.
     - The departing die sends no exit blocks, so the partner's receiver
       fails its exit about 320 cycles later, before the RETRAIN report
       crosses the sideband. The specification gives this order of events,
       and the link trains again as for any retrain.
   * - The single-module equivalence proofs of ``hsd_align``,
       ``hsd_dll_ctl`` and ``hsd_pm`` are of their RTL before the present
       end of alignment, the present tracking and the refresh budget.
     - The single-module build now differs by design in the end of
       alignment and the choice of the deskewed lanes, in the two
       calibration walks, the tracking from the end of training, the lean
       of the data step and the lanes in use, and in the budget that bounds
       an idle period, so the split proofs no longer apply to the final RTL
       of these three units and need new references.
   * - Hold is met by less than the 10 ps that hold repair aims at in
       ``hsd_axi_sub_rd`` (3.0 ps) and ``hsd_lane_map`` (7.9 ps) at the
       slow corner, and in ``hsd_align`` (9.3 ps) and ``hsd_dll_ctl_move``
       (9.5 ps) at the fast corner (``make pnr``).
     - The first two take most of their data inputs straight to RAM macro
       pins or registers, and the input minimum delay of 30 ps leaves those
       paths to be padded with hold buffers. The first hold repair stops at
       its buffer limit, and the second pass of ``syn/hold_repair.tcl``
       closes every path but stops short of the margin (from ``i_r_data``
       to a macro of the read data buffer, and from ``i_tx_logical`` to
       ``tx_word_r``). The other layout tops keep the margin at both
       corners.
   * - Unit layouts keep 57 paths from an input port to an output port.
     - They are listed with their reasons in ``syn/unit_port_paths.txt``, and
       ``make port-paths`` fails on any other. The port budgets split the
       cycle of each such path between the three or four units along it, so
       each of those units has only 600 to 800 ps of its own for the path.
   * - A response that the AXI manager takes between the fall of
       ``i_link_active`` and a link clear is dropped at the clear without
       being counted as a drain discard.
     - BREADY and RREADY follow ``i_link_active`` one cycle late, so one more
       response can enter the staging queues before a link clear empties
       them. A response taken in the cycle before the fall was already
       dropped the same way. Nothing is lost that the fabric of the
       requesting die waits for, because every request outstanding at a
       link-down is completed there with SLVERR.
   * - ``hsd_axi``, ``hsd_msg`` and ``hsd_dll_ctl`` are laid out as their
       parts, not whole, and ``hsd_align`` at a reduced deskew depth.
     - Each is over the 40,000 cells of one layout run. The parts and their
       parameters are listed in the README. The manager of ``hsd_axi`` is
       laid out at reduced ID and address widths and the egress with queues
       of 16 slots, one lane of ``hsd_dll_ctl`` stands for its 18, and the
       glue logic of the units outside their parts (about 300 cells in
       ``hsd_axi`` and ``hsd_msg``, and the training sequencer of
       ``hsd_dll_ctl``) is not laid out. ``hsd_align`` (40,863 cells) is
       laid out whole with delay lines of 7 words in place of 8, so each
       lane has one word of delay line fewer, a delay of 3 bits in place of
       4 and a word selection with one input fewer than in the adapter.
   * - No layout times the units put together, so the wires and the clock
       tree between units and the glue outside the layout tops are not laid
       out.
     - Each unit is laid out against port budgets that add up to the period
       less the setup uncertainty at every boundary,
       which leaves no time for a wire between units. Port delays are timed
       against a virtual clock that follows the earliest clock arrival at
       the unit's own registers, so the tree between units must keep their
       skew within the hold uncertainty of 20 ps. Whole-design synthesis
       times the glue and the paths between units, without wires or a clock
       tree.
   * - The equivalence proof of ``hsd_axi_egress`` lets unknown RTL values
       take any value (``make equiv``).
     - Synthesis reports that a value left unset on some path of the packer
       (``carry_r``) can reach the slot queue, and without the option the
       proof ends undecided. In simulation ``carry_r`` is read only where
       ``carry_count_r`` says that it holds a slot.
   * - The top-level testbench turns the assertions of both dies off for the
       first three clock edges.
     - The reset input reaches the units through two registers, which start
       from their power-up state. In the simulator's runs from random
       register state the copies can start high, so for two edges the units
       run from random state, which the hardware is allowed to do. Every
       unit assertion is also disabled while its reset is low or unknown.
   * - The macro branch of the RAM wrappers is simulated only with models
       written for the purpose.
     - The platform's simulation models of the macros do not follow their
       one-cycle read with held data, so the team's own models stand in for
       them. From unknown state the gate-level tests start their check of
       unknown macro controls at the fourth edge, when the reset has reached
       the registers that drive them.
   * - Formal proofs (``make formal``) cover four units, and the credit unit
       only at narrow counts.
     - The credit proof runs at 6-bit counts rather than 13, one class per
       task, and its cover of a count wrap at 4 bits, because wider counts
       did not finish within the five-minute limit. The slot queue, the
       replay unit and the receive sequence logic of ``hsd_rx`` are proved
       at full size. The other units have no formal properties.
   * - Mutant M09 is waived without a proof.
     - It is equivalent to the design by the argument in
       ``dv/mutants/waivers.tsv``. ``make equiv-mutants`` proves M20 and
       M52 equivalent (``dv/mutants/equivalent.tsv``) but leaves M09
       undecided, because the sideband quiet counter counts 2,048 cycles
       before it is read. The proofs run outside continuous integration, so
       ``make mutants`` accepts M20 and M52 from that table without proving
       them again.
   * - In Verilator a test from random register state starts the whole model
       from random values.
     - Verilator has no random start for one module, so ``make coverage``
       randomizes the testbench's own variables as well. The simulator's run
       of the same test starts only the named module from random state.
   * - Training can still choose the eye copy that drift then takes towards
       the range end.
     - The sweep prefers copies clear of the range ends and then the centre
       nearest code 64, but drift between the sweep and the calibration can
       move the chosen copy towards an end. That copy is now left by an
       eye-copy move without stopping traffic. In ``train_drift_edge`` 18
       lanes per die moved with no retrain, and in
       ``train_drift_edge_retrain`` the link left the active state once, for
       the forced retrain only.
   * - A catch-up update that idle stops counts the next catch-up from its
       own start, not from the start of the last completed update.
     - The DLL controller restarts its period count at the start of every
       update and counts a stopped update as one missed period. When the
       stopped update is itself a catch-up, the next wake can run one
       catch-up update fewer than the table of Eye Training, Tracking around
       idle gives (one in place of two for 8,192 to 12,287 cycles). It needs
       idle to return within the walks of a catch-up update, which only a
       partner with PM_TIMERS.STAY below about 350 cycles gives, outside the
       limit of 1,024 that Low-Power Idle states. It was found by reasoning
       and shown in a directed run of the unit testbench that is not in the
       test lists.
   * - The HOLD tests do not expect the MOVE_FAIL retrain of a lane that
       the aligner cannot move.
     - ``test_idle_drift`` and ``test_drift`` predict from the channel which
       lanes have no room for a move in the direction of their drift and
       accept only their MOVE_FAIL retrain, but ``test_idle_hold`` still
       expects no retrain at all. On seed 10, which is not in the lists,
       ``top_idle_hold_entry`` fails in this way: lane 14 of direction B to
       A, whose skew of 192 UI is the largest of the run, fails its move and
       the link retrains with cause MOVE_FAIL, the specified outcome. The
       listed seeds are not affected.
   * - The room check of the drift tests cannot tell that it judged no
       jump.
     - The check fails only when a lane moves without room in the aligner,
       and in the listed seeds every moving lane has a deskew delay of 2 or
       3 words, far from the limit. With the check planted in a copy to see
       no jump, or to look up the wrong direction, ``top_drift``,
       ``top_idle_drift`` and ``top_idle_drift_s116`` still passed. A count
       of the jumps judged, compared with the moves of the move watcher,
       would catch it.
   * - ``AXI_ID_W`` is limited to 8.
     - The subordinate keeps a response count for every ID value, and
       elaboration stops above 8 bits.
   * - The AXI unit testbench reads signals inside ``hsd_axi_egress``.
     - Its packer check (four slots written whenever four are at hand) is a
       white-box check, so it must follow changes of that module.
   * - The pipeline model of the replay unit runs at 4 sequence numbers, and
       the selective message model at 6 numbers with a reorder window of 3.
     - Larger sizes run past five minutes. What each model leaves out is
       listed in ``model/README.rst``. On a heavily loaded machine the
       pipeline model has taken 338 s, over the five-minute limit of ``make
       model``. The selective model does not count NAKs, so the rule that a
       go-back-N replay costs at most one selective NAK is checked only in
       simulation (``link_sel_gap_fallback``, ``link_sel_gap_retrain``).
   * - Go-back-N replay loses 1.40% of goodput from die A to die B at a
       flit error rate of 1e-3, at the budget of about 1.4% with no margin
       (``make goodput``, ``top_goodput_gbn``).
     - That is 13.9 flits per error in one direction and 14.3 in the other
       (1.26%), within the 12 to 16 flits per hole that the budget gives for
       one round trip, so the round trip is at the upper end. Both are far
       above the target of 95% of the error-free goodput, and selective
       replay, the default, loses 0.19% to 0.23%.
   * - A move that a retrain or a sweep cuts after the data code has jumped
       leaves the lane's aligned words wrong for about four cycles.
     - The aligner cannot tell which copy the data sampler is on until the
       code is back. It happens only when the link leaves the active state,
       and the search that follows aligns the lane again. A cut in the very
       cycle of a completing return leaves the aligner at the new offset and
       the data code on the old copy until that search.
   * - A die that is reset loses its own discard counts.
     - The counters of the reset die are cleared with it, so for the
       directions that involve a reset die the tests check the partner's
       counts against the scoreboard only as a lower bound.
   * - The elaboration check warns that six registers clock a block whose
       registers they read (``make elab``, warning SV-258).
     - Each of them drives the enable of a clock gate, and the check takes
       the gate wrapper as a black box, whose output may follow its enable
       at once. The wrapper's latch holds the enable while the clock is high,
       so the gated registers take the values of the edge before, as the
       netlist with the PDK's gate cell does. The warnings do not fail the
       check.
   * - ``top_irq`` runs in go-back-N mode only.
     - Its REPLAY interrupt check needs a go-back-N replay, which a single
       CRC error gives only in that mode. In selective mode the same error
       gives a retransmission.
