.. ============================================================================
.. design_review.rst : review findings of the architecture
.. ============================================================================

=============
Design Review
=============

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only the
requirements and the architecture. They worked concrete cases through it
(operations that meet on the same state, full queues, errors and resets in
mid-operation) and recomputed its budgets. A second reading of the plan and
the requirements added the cases S-1 to S-5. The cases R-1 to R-5 were found
by synthesis and by the top-level tests when the reset of the block was
changed from one input to registered copies per unit. The table below lists each
failing case with its severity, the fix made to the architecture and the test
or run that covers it. Tests are named as in their ``tests.list`` files.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run

   * - DR-1
     - A write waits in the ingress for credits when the partner resets. It is completed with SLVERR, yet its queued AW and W leave after link-up, so it executes later and a stale OKAY is matched to the next write of the same ID.
     - Serious
     - Every egress slot queue is cleared at link-down, and every trace of a transaction completed with SLVERR is removed.
     - axi_reset_credit_wait, axi_die_reset, axi_die_reset_random, top_reset_a, top_reset_b

   * - DR-2
     - The manager has issued an AW and 24 of 64 beats when the partner resets and the receive queues are cleared. The fabric waits for WLAST forever and every later write hangs.
     - Serious
     - The manager finishes a cut-off write with WSTRB-zero beats up to WLAST, drains issued reads and discards their responses.
     - axi_link_down_mid_write, axi_die_reset_long, axi_link_down_slow_fabric

   * - DR-3
     - The partner resets and its hello carries the tag of its last request. The responder answers from its cache, never learns of the reset, and the dies train into inconsistent sequence state. A training request could also overwrite the cached response of a lost register read.
     - Serious
     - A hello bypasses and clears the caches. One cached response per request kind, matched on the whole message.
     - sb_random, sb_random_long, ltsm_train_retrain, train_reset_one

   * - DR-4
     - An eye 40 to 60 codes wide sits near one end of the range and drifts past code 0 or 127. The monitor loses the edge, the data code lags by more than two codes and no retrain fires before CRC errors.
     - Serious
     - Training picks the eye copy whose centre is nearest code 64. A measured edge within 2 codes of the range end requests a retrain.
     - dll_near_ends, dll_wide_eye_retrain, train_eye_low, train_eye_high, train_drift_edge, top_drift

   * - DR-5
     - The monitor's delay line differs from the data sampler's by 3 codes. Tracking moves the data code 3 codes off centre with no drift at all.
     - Serious
     - The monitor is calibrated on the chosen eye at the end of training, and tracking works on the difference from that calibration.
     - dll_static_exact, dll_drift, train_drift, top_drift

   * - DR-6
     - The stream is saturated with full chunks. A lone AR never wins the arbiter because a full chunk beats a partial one, so the AXI master hangs.
     - Serious
     - A round-robin turn goes to any protocol with a slot ready, and a partial chunk is never skipped.
     - tx_lone_axi_request, top_axi_latency

   * - DR-7
     - The master issues three AWs and then the data of the first. The remote fabric takes one write at a time, the third AW blocks the data in one in-order queue, and every write deadlocks.
     - Serious
     - The manager keeps AW, AR and W in separate queues and issues each channel in its own order.
     - axi_one_write_slave, axi_aw_ahead_of_w, top_axi_order

   * - DR-8
     - A legal INCR read of 256 narrow beats needs 256 entries in a 128-beat read-data buffer, so ARREADY stays low forever.
     - Serious
     - The read-data buffer holds 256 beats.
     - axi_narrow256, top_axi_bursts

   * - DR-9
     - A bit error in one marker leaves the descramblers out of step for 256 flits, fires the CRC burst detector and costs a retrain.
     - Moderate
     - The receiver keeps the marker position by counting and reseeds whether or not the marker matched.
     - link_marker_errors, top_goodput

   * - DR-10
     - A class waits for credits whose last report was in a corrupted flit while other classes fill both credit entries, so it is never refreshed and stalls.
     - Moderate
     - The second credit entry rotates over all seven classes, so every class is refreshed within seven flits.
     - credit_busy_lost_reports, credit_lossy, top_goodput

   * - DR-11
     - Segments of at most 4 beats carry at most 16 data slots in 17, or 94% user data, below 97% if payload meant user bytes.
     - Moderate
     - Payload is defined as the 240 slot bytes of a flit, so the target is a slot count. Segments hold up to 16 beats, and the user-data rate is reported beside the slot rate.
     - top_throughput, axi_throughput_write

   * - DR-12
     - Two lanes exactly 8 words apart show the same comma arrival modulo 16, so the latest lane is ambiguous at 256 UI.
     - Minor
     - Deskew compares the block count in word 1 of the training block.
     - align_skew_eight_late, align_skew_eight_early, train_skew8

   * - DR-13
     - The single-port replay RAM cannot read the first replay beat in the cycle it writes the last beat of a new flit.
     - Minor
     - A replay starts one flit later than the next boundary, behind a null flit.
     - replay_nak_phases, replay_nak_phases_half

   * - S-1
     - Die A sends the data of a write before its address. The partner's manager passes the data to its fabric, then die A resets before the address crosses. After link-up the fabric joins the next address to the old data, and every later write shifts by one burst with OKAY responses.
     - Serious
     - The subordinate sends each AW before its W data. The manager asserts WVALID for a burst only after its AWVALID, and keeps that AW asserted through a link-down.
     - axi_one_write_slave, axi_die_reset, axi_link_down_mid_write (each with the manager check that WVALID never precedes the AWVALID of its burst), top_reset_a, top_reset_b

   * - S-2
     - Lanes 0, 1, 9 and 10 die under traffic, so no lane map exists. Every retrain fails, the sideband still works and neither side is reset, so no link-down ever happens and outstanding AXI transactions hang.
     - Serious
     - A retrain that fails a programmable number of times in a row (default 3) is a link-down event. That side clears its link state and sends a fresh hello, which clears the partner too.
     - ltsm_train_retrain, ltsm_train_retrain_s5, top_retrain_fail

   * - S-3
     - A 100-beat stream frame is cut by a link-down after 48 beats were delivered. The consumer sees those 48 beats joined to the next frame, or the frame with its middle missing, as one well-formed frame.
     - Serious
     - The receiver ends an open frame with an abort beat (TLAST with TKEEP zero), and the sender discards the rest of a cut frame up to its TLAST.
     - msg_link_down, msg_link_down_s6, msg_reset, top_retrain_fail

   * - S-4
     - One lost sideband frame lets a die start its eye sweep while the partner still sends nothing. The silent codes fail or pass falsely, so the data code is set off centre or a good lane is failed.
     - Serious
     - Each die sends PRBS on entry to eye training and starts its sweep only after the partner has reported over the sideband that its own PRBS is running.
     - ltsm_sideband_errors, ltsm_sideband_heavy, train_sideband

   * - S-5
     - The eye drifts one code per 8,192 cycles during training. The drift between the sweep passing the centre and the monitor calibration becomes a permanent offset of about 1.5 codes, and with the update interval and rounding the data code leaves the two-code limit.
     - Serious
     - After the sweep both edges of the chosen eye are measured again with the data sampler, in the same pass as the monitor calibration, and the trained centre is taken from that measurement.
     - dll_wide_eye_retrain, train_drift_edge, top_drift

   * - R-1
     - ``i_rst_n`` reaches about 87,000 flops and the AXI ready outputs use it as logic. A reset that arrives 1,000 ps into the cycle misses 400 MHz by 175 ps, and the block has a combinational path from an input port to its output ports.
     - Serious
     - The reset is registered once at the top and copied per unit. Every ready, credit and PREADY output is qualified by a port-enable register that the unit's own reset clears, and synthesis fails on any path from an input port to an output port.
     - make synth, top_first_access, axi_first_access, msg_first_access, csr_first_access

   * - R-2
     - With the reset registered, a request presented in the first cycle after ``i_rst_n`` rises is taken at edge R+1, while the AXI unit is still in reset, and is lost.
     - Serious
     - The port enables leave reset one edge after the units, so the first transfer on any port completes at edge R+3.
     - top_first_access, top_first_access_mid_a, top_first_access_mid_b, axi_first_access

   * - R-3
     - The fabric is reset by the same ``i_rst_n`` and drops AWVALID or presents a B response without a request at edge F, two edges before the units are reset. The design's protocol assertions report a fault that the specification allows.
     - Minor
     - The specification lets the fabric abandon its protocol from edge F, and every input-protocol assertion is excused when a unit reset follows within two edges.
     - axi_fabric_reset_lead, csr_abandon, msg_first_access, top_reset_a, top_reset_b

   * - R-4
     - A message presented before the fabric's first credit is queued, and the fabric still receives 8 credits of its class, so 9 messages meet 8 entries and the order of that class breaks.
     - Serious
     - A message of a class without a held credit is dropped and counted in MSG_DISCARD.
     - msg_first_access, top_first_access_mid_a

   * - R-5
     - An egress credit pulse sampled at edge R+1 is counted, so the fabric's credit count and the adapter's differ by one after every reset.
     - Moderate
     - Credit pulses count from edge R+2, when the message unit leaves reset, and the specification says so.
     - top_first_access, msg_first_access

Budgets
=======

The reviewers recomputed and found sound the marker overhead (0.1%), the slot
use under saturation, the credit pools against the credit loop, the goodput at
a flit error rate of 1e-3 (about 1.4% loss), the false rate of the CRC burst
trigger (about 6e-7 per window), the training time (about 26,000 cycles), the
sideband frame time (416 cycles), the replay window, the flit and header field
sizes, and the 400 MHz timing of the named logic with registered boundaries.
