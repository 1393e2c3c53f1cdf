.. ============================================================================
.. known_issues.rst : known issues, missed targets and missing features
.. ============================================================================

============
Known Issues
============

.. sectnum::

Failing Tests
=============

Every test of the simulator suites passes (``make test``, and outside
continuous integration ``make gate-basic`` and ``make gate-reset``). A test
that fails is listed in the table below with its reason. It stays in its list
and is reported by its make target, but it does not fail that target or
continuous integration.

=====================================  ======================================
Test                                   Reason
=====================================  ======================================
(none)                                 No test fails.
=====================================  ======================================

Open Items
==========

The items below are known weaknesses, checks not yet built and features not
yet built. Each has a line and its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Selective replay, bonding of two modules, a low-power idle state, a
       lightweight FEC and in-band lane-rate change are not built.
     - The requirements list them as later hardware features.
   * - Routing of ``hsd_axi_sub_rd`` and ``hsd_msg_srx`` ends with 3 and 87
       DRC violations (``make pnr``).
     - Both parts hold ``fakeregfile_128x64`` macros, whose signal pins end
       0.024 um short of their M4 power pins. Where an M5 track crosses such
       a pin, the router reaches it by a via that lands too near the power
       pin. Two further attempts were made. Macros in back-to-back columns on
       the M4 pitch made it worse (2,298 violations in ``hsd_axi_sub_rd``).
       Columns with every pin edge between two M5 tracks
       (``syn/macro_columns.tcl``) took the two parts down from 1,570 and
       2,119 violations to 3 and 87 and let ``hsd_axi_mgr`` and
       ``hsd_msg_rx`` route clean. Neither part has a timing result.
   * - Hold of ``hsd_axi_mgr`` at the fast corner is met by 8.5 ps, under
       the 10 ps that hold repair aims at (``make pnr``).
     - The first hold repair stops at its buffer limit after some 10,000
       buffers, and the second pass closes the rest. A layout of the same
       part with one RAM macro fewer failed hold by 8.3 ps on the path from
       ``i_rvalid`` to ``o_evt_add[0]``, so the margin depends on placement.
   * - ``hsd_axi`` and ``hsd_msg`` are laid out as their parts, not whole.
     - Each is over the 40,000 cells of one layout run. The parts and their
       parameters are listed in the README. The manager of ``hsd_axi`` is
       laid out at reduced ID and address widths and the egress with queues
       of 16 slots, and the glue logic of the two units outside their parts
       (about 300 cells) is not laid out.
   * - Unit layouts take the top-level clock tree to reach neighbouring
       units within the hold uncertainty of 20 ps.
     - Port delays are timed against a virtual clock that follows the
       earliest clock arrival at the unit's own registers. No layout of the
       whole adapter checks that the tree between units is balanced that
       well.
   * - The equivalence proof of ``hsd_axi_egress`` lets unknown RTL values
       take any value (``make equiv``).
     - Synthesis reports that a value left unset on some path of the packer
       (``carry_r``) can reach the slot queue, and without the option the
       proof ends undecided. In simulation ``carry_r`` is read only where
       ``carry_count_r`` says that it holds a slot.
   * - The reset copies start asserted in simulation only.
     - ``hsd_reset`` gives its registers an initial value outside synthesis.
       Without it the assertions of every unit judge the unknown or random
       state of the two edges before the reset copies reach the units, which
       the hardware is allowed to have. The netlist runs from unknown state
       in ``make gate-basic`` and ``make gate-reset`` without this value.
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
       ``dv/mutants/waivers.tsv``. ``make equiv-mutants`` proves M20
       equivalent but leaves M09 undecided, because the sideband quiet
       counter counts 2,048 cycles before it is read.
   * - In Verilator a test from random register state starts the whole model
       from random values.
     - Verilator has no random start for one module, so ``make coverage``
       randomizes the testbench's own variables as well. The simulator's run
       of the same test starts only the named module from random state.
   * - Range-end retrains under drift keep the link out of the active state
       for long stretches.
     - In ``top_drift`` (``make drift``) the eyes of every lane moved by up
       to one code per 8,192 cycles in random directions, and two range-end
       retrains of about 27,000 cycles each left the link inactive for
       54,240 of 254,671 cycles. Nothing was lost and no CRC error was
       counted. Moving to the eye copy 64 codes away without a retrain would
       avoid the loss of time.
   * - A lane whose eye centre is near code 32 during a retrain can keep the
       eye copy that is about to reach the range end.
     - The sweep prefers copies clear of the range ends and then the centre
       nearest code 64, but drift between the sweep and the calibration can
       move the chosen copy towards an end. In ``train_drift_edge`` this costs
       a second retrain of about 27,000 cycles soon after the first. No check
       fails.
   * - Messages and stream beats already in an egress slot queue or on the
       link at a link-down are lost without being counted.
     - The discard counters count what the protocol units drop from their
       own queues and packets only. In ``top_retrain_fail`` 45 and 47
       messages were lost against a MSG_DISCARD of 28.
   * - ``AXI_ID_W`` is limited to 8.
     - The subordinate keeps a response count for every ID value, and
       elaboration stops above 8 bits.
   * - The AXI unit testbench reads signals inside ``hsd_axi_egress``.
     - Its packer check (four slots written whenever four are at hand) is a
       white-box check, so it must follow changes of that module.
   * - The pipeline model of the replay unit runs at 4 sequence numbers.
     - At 8 sequence numbers it runs past five minutes. What each model
       leaves out is listed in ``model/README.rst``. On a heavily loaded
       machine the pipeline model has taken longer than the five-minute limit
       of ``make model``.
