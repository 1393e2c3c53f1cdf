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

Changes after Release 1.0
=========================

The eye-copy move, selective replay and the counts of losses at a link-down
changed the architecture after release 1.0. The changes were reviewed in the
same way by a reviewer who had only the requirements, the architecture and
the specification. The findings are listed in the table below, with DR-21,
which the top-level tests found after the logic was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run

   * - DR-14
     - An eye drifts up and the lane moves to the copy 64 codes lower. Bit 31 of every data word then comes from the next monitor word, so a switch in front of the aligner either corrupts bit 31 or makes the lane one word late, and every flit fails its CRC until the move ends.
     - Serious
     - The aligner keeps a two-word window of the monitor beside the data window of the moving lane and takes the monitor window at offset k+1 or k-1.
     - align_move_offsets, align_move_random, dll_move_down, dll_move_up, dll_move_both, top_drift

   * - DR-15
     - After a move only the monitor's calibration is shifted by 64 codes. The tracked data edge stays near the range end, and the next update either asks for a move out of range or walks the data code out of the eye.
     - Serious
     - The calibrated data edges move by the same 64 codes as the monitor's.
     - dll_move_down, dll_move_up, dll_move_both, top_drift

   * - DR-16
     - Flit 100 is corrupted and 101 to 113 are held. The retransmission arrives, E jumps to 114 and the partner frees 100 to 113 on the ack, but release runs at link rate, so the flits are still in the buffer when a retrain starts. Discarding held flits then loses 14 acknowledged flits.
     - Serious
     - A release pointer R stands beside E. Accepted flits (R to E-1) are never discarded, drain in every link state, and a link-down clear waits for them. Fit is judged against R.
     - link_sel_retrain_drain, link_sel_down_drain, top_sel_retrain

   * - DR-17
     - An upward move returns to the data sampler at the new offset while the older word of the data window is still a monitor word, so one word per move is shifted by a bit. At an offset wrap the deskew buffer repeats one word or loses one.
     - Moderate
     - The return waits until both words of the data window come from the new copy, and at a wrap the deskew buffer takes two words or none in that cycle.
     - align_move_wraps, align_move_offsets, dll_move_verify_error, top_drift

   * - DR-18
     - The receiving die's fabric is slow and 32 acknowledged class-2 messages wait in its receive queue when a link-down clears it. The sender has nothing unacknowledged, neither side counts them, and the scoreboard cannot account for them.
     - Moderate
     - Senders and receivers count per class what they discard, and the data flits sent and not acknowledged are counted apart. The messages lost equal the two discard counts plus at most what the unacknowledged flits can carry.
     - msg_loss_places, msg_loss_slow_fab, msg_loss_stream, csr_discards, csr_unacked, top_retrain_fail, top_retrain_fail_slow, top_reset_a, top_reset_b, top_reset_b_slow

   * - DR-19
     - A selective NAK before the first acceptance after link-up has its ack-valid bit clear and ack 0, so the sender would retransmit flit 1 instead of flit 0.
     - Minor
     - A selective NAK with ack-valid clear names the first flit sent after link-up.
     - link_sel_first_flit, link_sel_first_flit_down, replay_sel_first, replay_sel_first_half, top_sel_first

   * - DR-20
     - The budget said that retrains in place of moves would keep the link down nearly half the time. A retrain re-centres every lane, so the loss would be 15 to 25%.
     - Minor
     - The budget was corrected. A move still must not stop traffic.
     - top_drift (make drift) reports moves, failed moves, retrains and inactive cycles

   * - DR-21
     - After a hole, a go-back-N replay follows a gap null flit that names the sender's next new number. E then stays below that number while the replay delivers flit after flit, and the rule that NAKs a further hole at once as E passes the last one sends a selective NAK for every replayed flit. Nothing is lost, but every replayed flit is also retransmitted (194 selective NAKs for 2 CRC errors in one run).
     - Moderate
     - When E passes a NAKed hole, a further hole is NAKed at once only when a flit above it is held. A hole known only from a null flit waits for the NAK timer, which restarts whenever E advances. Found by the top-level tests, not by the reviewer, and checked again in the selective message model.
     - link_sel_gap_fallback, link_sel_gap_retrain, link_sel_gap_errors, link_sel_null_run_timer, top_sel_retrain

Changes after Release 1.1
=========================

Low-power idle changed the architecture and the replay rules after release
1.1. The change was reviewed in the same way, with the specification of the
PHY power signals, and the go-back-N message model was extended before the
logic was written. DR-22 to DR-26 are the reviewer's findings and DR-27 was
found from the specification's own PHY timing. DR-28 to DR-31 were found by
the top-level tests after the logic was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run

   * - DR-22
     - No traffic and drift at one code per 8,192 cycles. Each idle period of 8,192 cycles and about 1,350 cycles out of idle allows one tracking update of one step while the eye drifts 1.17 codes, so the error grows by 0.17 code per period and passes two codes after about 65,000 cycles.
     - Serious
     - The refresh timer ends every idle period after 6,144 cycles, or sooner where the budget counted from the first flit after the last exit runs out, but never before 3,072 cycles, and the stay time keeps the link out of idle for 1,536 cycles. After every wake the receiver runs its catch-up updates at once, one when fewer than 8,192 cycles have passed since the start of its last completed update and one more for each further 4,096 cycles, each one step.
     - pm_refresh_stay, dll_idle_catch_up, dll_idle_stop_update, top_idle_drift (make idle-drift), top_idle_residency (make idle-residency)

   * - DR-23
     - A die decides to enter idle and then accepts a flit while its second IDLE flit is built. The partner entered idle on the first IDLE flit and drops the second, so the ack is never seen, the partner times out twice and retrains. A credit return or a NAK in that window is lost the same way.
     - Serious
     - Both IDLE flits carry the ack, NAK state and credit field latched at the entry decision, and anything newer is owed and ends the idle. A CRC-good duplicate data flit makes an ack owed.
     - pm_exit_in_entry, tx_idle_entry_exit, tx_idle_entry_exit_half, link_dup_owed, link_sel_dup_owed, top_idle_entry_cause

   * - DR-24
     - Go-back-N on a quiet link. One corrupted null flit opens a NAK episode that only a data flit can close, so a NAK is owed every 256 cycles and both directions stay awake until the next data.
     - Moderate
     - Null flits carry the next sequence number in both modes. A CRC-good null flit naming E closes the episode, one naming a higher number is a gap, and a NAK with nothing outstanding starts no replay. The go-back-N message model was extended first.
     - make model (message model with idle, cases I1 to I5), link_null_crc_closed, link_null_crc_defaults, link_idle_null_crc, link_null_gap, replay_nak_empty, replay_nak_idle, replay_sel_nak_idle, top_idle_gbn_null, top_idle_gbn_idle

   * - DR-25
     - One bit error during an exit, in the block count or the marker, would request a retrain, because the next marker is 256 flits away.
     - Moderate
     - Exit blocks carry the blocks left before the marker. The receiver frames on the first good block, drops the word at the marker position and reseeds whether or not it matched. Only a wrong comma offset on two blocks in a row or no good block in time retrains.
     - align_idle_bit_errors, align_idle_offset, align_idle_counts, top_idle_exit_errors

   * - DR-26
     - A lane dies under traffic and its RX valid falls. If every flit with an invalid word were exempt from the CRC error count, the burst detector would never fire and the link would wait for timeouts or missed markers.
     - Minor
     - Only a flit invalid on every lane of the map is exempt. A flit with some invalid lanes counts as a CRC error.
     - link_dead_flits, link_part_invalid, link_part_burst, link_sel_dead_part, top_idle_death_traffic

   * - DR-27
     - With the 4 exit blocks of the plan, the receiver sees electrical idle clear 16 cycles after the exit starts (the transmitter's wake time and the detection time) and its samplers deliver valid words 16 cycles after the wake, so only the last block can be framed on and one bit error in it requests a retrain.
     - Moderate
     - The default exit length is 5 blocks, which leaves two blocks to frame on. Found by the specification's own timing of the PHY power signals.
     - align_idle_exit, chan_power, top_idle_exit_errors

   * - DR-28
     - Both IDLE flits of an entry are broken on the wire. The receiver counted its eight invalid cycles on the PHY valid, which runs ahead of the flit pipeline, so it entered idle before the second broken flit reached the CRC check and dropped it uncounted. A good second IDLE flit could be dropped the same way, with its ack and credit field.
     - Moderate
     - The invalid cycles are counted on the valid after the lane deskew, so every flit received ahead of the invalid words is judged before the entry.
     - pm_rx_invalid, top_idle_flits_lost (CRC_ERR 2)

   * - DR-29
     - Electrical idle started in the cycle after the last word of the second IDLE flit. The aligner builds a word from two received words, so on every lane with a bit offset other than 0 that last word took bits of the first undriven word. An intact second IDLE flit was counted as a CRC error and the receiver entered idle by its invalid cycles.
     - Moderate
     - The transmitter drives one pad word after the second IDLE flit and then electrical idle. The receiver drops a flit whose last beat is invalid on every lane of the map without a CRC error.
     - tx_idle_entry_exit, link_dead_flits, chan_monitor_idle, top_idle_gbn_idle (CRC_ERR 1), top_idle_exit_errors

   * - DR-30
     - An exit of two or three blocks can never be framed. The transmitter's wake and the detection take the first block, the samplers' wake the second, and a lane at a bit offset other than 0 loses the comma of the third.
     - Moderate
     - The shortest exit is 4 blocks. A smaller PM_CTRL.EXIT_BLOCKS is used and advertised as 4.
     - csr_pm_regs, ltsm_pm_param, align_idle_exit

   * - DR-31
     - A quiet link with every lane drifting towards the end of the DLL range at one code per 8,192 cycles. A receiver moves lanes only while the partner's transmitter is awake, which with the default timers gives about one eye-copy move per direction in each idle round of 7,936 cycles. When most lanes fall due together, an edge reaches the range end before its move and the DLL requests a retrain (EYE_EDGE).
     - Moderate
     - Fixed after release 1.2 by HOLD (DR-35). A receiver with a move due or in progress sets the ``hold`` header bit, which keeps the partner's transmitter out of idle.
     - train_drift_edge_move (long stay), train_drift_edge_move_idle (default timers), top_idle_hold_one_end, top_idle_hold_both_ends

Changes after Release 1.2
=========================

Lane FEC, HOLD for eye-copy moves in idle and a corrected idle entry rule
were reviewed in the same way, from the requirements and the plan with the
three changes. DR-32 to DR-35 are the reviewer's findings. The lane FEC of
DR-33 and DR-34 was built after HOLD and the entry rule.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run

   * - DR-32
     - The entry rule counts a new flit as unacknowledged from its first chunk. Read as a rule of the replay window, a retrain one beat into flit 40 would replay slot 40 with beats 1 to 3 left from flit 232, and the partner would deliver them twice.
     - Serious
     - The rule holds for the idle entry only (``o_pm_flit_busy`` of the transmitter). The replay window still counts a new flit once its last beat is written, and a flit in progress at a retrain completes or is dropped as before. No chunk is taken from the cycle after the entry decision until the IDLE flits have started.
     - tx_entry_offsets, tx_entry_offsets_half, tx_entry_offsets_gbn, tx_entry_offsets_gbn_half, tx_entry_retrain, tx_entry_retrain_half, tx_entry_retrain_gbn, tx_entry_retrain_gbn_half, link_sweep_retrain, link_sweep_retrain_half, link_sweep_clear, link_sweep_clear_half, link_sel_sweep_retrain, link_sel_sweep_both_half, top_retrain_offsets, top_retrain_offsets_half, top_retrain_offsets_gbn, top_retrain_offsets_half_gbn, top_idle_entry_window, top_idle_entry_window_gbn, top_idle_entry_window_half, top_idle_entry_window_half_gbn, top_idle_sparse, hsd_pm proof (p_flit_acked)

   * - DR-33
     - A standard package at 1e-5 per bit with FEC requested. A retrain runs the sweep, whose code passes only with no mismatch in 128 words, so about 4% of codes inside the eye fail, windows split, about 1% of lanes fail per training and others start 1 to 3 codes off centre. Tests that inject errors only in the active state never see it.
     - Serious
     - The sweep, the tracking walks and the move compares pass with up to a programmable number of mismatched words (default 0, 4 with FEC). The FEC tests inject errors from reset on.
     - dll_ber_train, dll_ber_train_harsh, dll_ber_train_no_limit, dll_ber_train_no_limit_harsh, dll_ber_track, dll_ber_move, dll_valid_gap_limit, dll_move_valid_gap_limit, dll_rule_sweep_l0, dll_rule_sweep_l4, dll_rule_track_l0, dll_rule_track_l4, dll_move_park_words_l4, dll_move_verify_words_l4, top_fec_training (make fec-training), top_fec_goodput (make fec-goodput)

   * - DR-34
     - FEC requested, lane 3 dies, then lane 12. Sixteen lanes are good and neither half has nine, so the rule fell back to full width without FEC, and the link would retrain on CRC bursts again and again.
     - Moderate
     - Half width with FEC uses the eight data lanes of half width and the parity lane on lane 8 or 17, whichever is good and carries no data.
     - lane_map_all_sets (every set of up to two failed lanes with each pair of requests), ltsm_fec, top_fec_two_dead, top_fec_half

   * - DR-35
     - HOLD with all 18 lanes due at once. A lane found due at a wake may have drifted 1.25 codes since its last update and waits 17 moves of about 490 cycles (1.02 codes) for its turn, 2.27 codes in all against the 2-code guard, so its edge can reach the range end and retrain.
     - Moderate
     - A lane falls due at 5 codes from the range end and a batch moves the lane nearest its end first. A lane falls due only when the move leaves it farther from the range ends, so a wide eye does not move back and forth between its copies with HOLD set.
     - dll_due_distance, dll_due_order, dll_due_batch, dll_move_hold, pm_hold, link_hold_flits, link_sel_hold_flits, link_hold_idle, top_idle_hold_one_end, top_idle_hold_both_ends (make idle-hold), top_idle_hold_entry, train_drift_edge_move_idle, hsd_pm proof (p_own_hold_entry, p_partner_hold_entry, p_partner_hold_exit)

   * - DR-36
     - Module 0's lanes at 0 to 40 UI and module 1's at 200 to 400 UI. Each module's spread is within 8 words, but the latest lanes are 11.25 words apart, past a module delay of 8 words, so module 1 fails deskew and the link trains at 16 lanes.
     - Moderate
     - The module delay line covers a gap of up to 16 words between the two modules' latest lanes, measured from the block counts so that 16 words is told from 0.
     - align_bonded_offset0_skew0, align_bonded_offset0_skew8, align_bonded_offset8_skew0, align_bonded_offset8_skew8, align_bonded_offset8_skew8_m0, align_bonded_gap16, align_bonded_gap16_m0, align_bonded_apart, align_bonded_apart_m0. The bonded top-level training run is not yet written, because the bonded top level is not yet built.

   * - DR-37
     - Module 0 is lost whole under traffic, sideband wires included. Every training step needs the sideband, so the link goes down and the unacknowledged flits are lost, where recovery on the other module was promised.
     - Moderate
     - The claim covers the loss of a module's data lanes or forwarded clock. The sideband is module 0's and is not moved, and its loss is a link-down event as in one module (Bonded Link, Reset, Retrain and Module Loss).
     - Not yet tested. The top-level tests of a module's lanes lost and of the sideband lost need the bonded top level.

   * - DR-38
     - Module 0 with three failed lanes (half), module 1 full, modules 9 words apart. Module 1 was always the one dropped, so the link ran at 8 lanes where module 1 alone gives 16.
     - Minor
     - When the modules are beyond the deskew range, lane repair uses the module that the width rule would pick.
     - lane_map_bonded_beyond, lane_map_bonded_mixed (every failure pattern of up to three lanes in each module, within and beyond the range). The top-level test of a gap beyond the range needs the bonded top level.

   * - DR-39
     - Weights 4:1:1 with all protocols saturated. Two protocols per cycle cap AXI at half of the link, so the shares are 50/25/25, and the rule cannot be dropped at 16 lanes because a flit stored then may be replayed at 32.
     - Minor
     - A protocol's share is at most half of the bonded link at every width, and weights that ask for more give the excess to the others, by the rule and share formula of Bonded Link, Two-Beat Arbitration.
     - tx_arb_bonded_table, tx_arb_bonded_weights, tx_arb_bonded_zero_weights, tx_arb_bonded_random, tx_arb_bonded_busy_random, tx_arb_bonded_two_busy, tx_arb_bonded_wait

   * - DR-40
     - 36 lanes at maximum drift make a move due about every 14,600 cycles. Each HOLD pulls the receiver's own idle transmitter out for an exit and a stay, and residency falls to about 75.2% against the 75% target.
     - Minor
     - In both builds an idle transmitter leaves idle for its own HOLD only when it is urgent: two or more lanes of one module due, or a due lane's edge within 3 codes of the range end. Otherwise the move waits for the partner's next exit or refresh.
     - dll_move_urgent, pm_hold_urgent, hsd_pm proof (p_own_urgent_exit, p_exit_cause), top_idle_hold_one_end and top_idle_hold_both_ends in the single-module build (make idle-hold). The residency run of the bonded build needs the bonded top level.

Changes after Release 1.3
=========================

The return of the tracking update period to 4,096 cycles, the moves that end
before the next update and the budget that bounds an idle period were
reviewed from the specification and the RTL of the change. The budget of
DR-22 was set by that review. DR-41 and DR-42 are its further findings.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run

   * - DR-41
     - Sideband errors delay die A in parameter exchange by about 16,000 cycles after die B is active. B's transmitter enters idle, A's tracking updates walk lanes with no valid word, every step fails, each update narrows the eye by 4 codes on each side, and after link-up A's catch-up update finds the eyes gone and retrains.
     - Serious
     - A transmitter decides to enter idle only once its own receiver has framed the partner's flits, which it can only after the partner has left parameter exchange.
     - train_sideband, pm_entry_framed, pm_random_framed, hsd_pm proof (p_entry_framed)

   * - DR-42
     - A catch-up update that idle stops restarts the period count from its own start, so a wake 8,192 to 12,287 cycles after the last completed update runs one catch-up update where the table of Tracking around idle gives two.
     - Minor
     - None. It needs the partner's PM_TIMERS.STAY below about 350 cycles, outside the limit of 1,024 that Low-Power Idle states, and it is listed in the known issues.
     - A directed run of the unit testbench of ``hsd_dll_ctl``, not in the test lists

Budgets
=======

The reviewers recomputed and found sound the marker overhead (0.1%), the slot
use under saturation, the credit pools against the credit loop, the goodput at
a flit error rate of 1e-3 (about 1.4% loss), the false rate of the CRC burst
trigger (about 6e-7 per window), the training time (about 26,000 cycles), the
sideband frame time (416 cycles), the replay window, the flit and header field
sizes, and the 400 MHz timing of the named logic with registered boundaries.

For the changes after release 1.0 the reviewer recomputed and found sound the
sequence space (a 64-flit sender window, a 32-flit reorder window, 8-bit
numbers and a slot index modulo 32), one write and one read per cycle on the
reorder buffer, 12 to 16 flits per hole, goodput at a flit error rate of 1e-3
(about 0.25 to 0.3% lost with selective replay against 1.3 to 1.4% with
go-back-N), recovery from a lost selective NAK or retransmission through the
fallback, a mode change at a retrain, the drift budget of the move (one move
in about 29,000 cycles, a few hundred cycles each), the copy check for eyes up
to about 55 codes with the monitor offset (wider eyes fall back to a retrain),
the deskew range and the 400 MHz timing of the new paths.

For low-power idle the reviewer recomputed and found sound the exit latency
(about 90 cycles, about 145 when the cause arises during an entry, against
256), the round trip of an ack through two exits (about 150 to 180 cycles,
against the NAK timer of 256 and the replay timeout of 512) and the residency
(about 79% with the refresh and stay times of DR-22, against 75%). With the
five exit blocks of DR-27 an exit takes about 16 cycles more.

For the changes after release 1.2 the reviewer recomputed and found sound the
round trip in FEC mode (about 56 cycles, within the replay and reorder
buffers), the credit loop, the FEC error rates at 1e-5 per bit (about 3.7e-6
uncorrectable per codeword and 3e-5 of flits replayed), the idle exit and the
ack round trip over an idle link, and the idle residency with HOLD (about 77%,
or about 72% when a batch of 18 moves falls within the 100,000-cycle window).

For the bonded link the reviewer recomputed and found sound 384 Gb/s of
payload with markers at 0.2%, three saturated protocols filling both chunks of
every cycle, one CRC half per cycle (about 10 XOR levels over 1,024 bits, one
register stage), the buffer sizes (128 and 64 flits) and their drain at
link-down, the sequence space (every data flit within 128 below or 127 above
the expected number), the reorder window for round trips up to 32 flits,
goodput at 1e-3 (go-back-N about 2.8 to 3.5%, selective about 0.2%), the
training time, drift and the HOLD batch per module, the credit pools, the FEC
error rates, the idle exit with 16 words of skew and the NAK round trip, and
the timing of the two-grant arbiter, lane maps and dispatch at 400 MHz.
