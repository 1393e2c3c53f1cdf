<!-- ======================================================================= -->
<!-- README.md : Hallstatt-D2D die-to-die link adapter                       -->
<!-- ======================================================================= -->

# Hallstatt-D2D

Hallstatt-D2D is a die-to-die link adapter for one module of 16 data lanes and
2 spare lanes, clock-forwarded and source-synchronous at 12.8 GT/s. It carries
AXI4, a four-class message interface and an AXI4-Stream channel over
256-byte CRC-protected flits with selective or go-back-N replay, at 192 Gb/s
of payload per direction. Each direction of the link enters a low-power idle
state on its own when it has nothing to send and leaves it in about 100
cycles. The whole block runs in one 400 MHz clock. Two identical instances,
one on each die, form a link.

```
            on-die fabric                                      PHY (18 lanes)
  +--------------------------------------------------------------------------+
  |  AXI4 sub/mgr ---+                                                       |
  |                  |   +---------+   +--------+   +-----------+   +------+  |
  |  messages  ------+-->| hsd_axi |-->|        |-->| hsd_tx    |-->| lane |--+--> TX words
  |                  |   | hsd_msg |   | credit |   | arbiter   |   | map  |  |
  |  AXI4-Stream ----+   +---------+   +--------+   | packer    |   +------+  |
  |                           ^            ^        | finisher  |      ^      |
  |                           |            |        +-----------+      |      |
  |                           |        +--------+        ^         +-------+  |
  |                           |        | replay |--------+         | align |<-+--- RX words
  |                           |        +--------+                  +-------+  |
  |                           |            ^         +--------+        ^      |
  |                           +------------+---------| hsd_rx |<-------+      |
  |                                                  +--------+               |
  |  APB4 ---> hsd_csr <---> hsd_sb <---> hsd_ltsm ---> hsd_dll_ctl ----------+--> DLL codes
  |                            ^ v            hsd_pm (idle, clock gates) -----+--> power signals
  |                            ^ v                                            |
  +----------------------------+-+--------------------------------------------+
                        sideband wires
```

## Features

- 16 data lanes and 2 spares, repair of up to two failed lanes by remapping,
  half-width operation beyond that.
- Lane FEC for standard-package reach, chosen by each receiver at training:
  a Reed-Solomon code over GF(2^8) with two check symbols per codeword,
  carried on a parity lane in place of one spare, which corrects one byte
  error in each of the two codewords of a cycle. It adds one cycle to the
  transmit lanes and two to the receive lanes and costs no slot bandwidth.
  With FEC a full-width link repairs one failed lane, and one failed lane in
  each half leaves it at half width with FEC. Eye training passes a step
  with up to a set number of mismatched words, so random bit errors inside
  the eye do not split it.
- Eye training of all 18 lanes in parallel by a sweep of 128 DLL codes,
  drift tracking with a monitor sampler during traffic, and a move of a lane
  to the eye copy 64 codes away, without a retrain or a lost word, when its
  eye drifts within 5 codes of the end of the DLL range. Lanes due together
  move nearest the range end first.
- Comma alignment at any bit offset and deskew of up to 8 words per lane.
- 256-byte flits with two CRC-32 fields, 8-bit sequence numbers, a 64-flit
  replay buffer and cumulative acks. Selective replay with a 32-flit reorder
  buffer is the default, and go-back-N replay serves as its fallback and as
  the mode when either die disables selective replay.
- Per-class slot credits with coalesced cumulative returns, and weighted
  round-robin arbitration of the three protocols.
- AXI4 subordinate and manager with 512-bit data, 64 reads and 64 writes
  outstanding, bursts up to 4 KB and response space reserved before a request
  leaves.
- 512-bit messages in four independently credited classes, and a 512-bit
  AXI4-Stream channel.
- Low-power idle of each direction, on after reset: two IDLE flits that
  carry the ack, NAK state and credit field of the entry decision, lane
  drivers and receive samplers off, clock gates on the lane stages, a
  refresh timer for drift tracking, and an exit by a few training blocks
  that frame the next flit without retraining. Sequence numbers, acks and credits carry on
  across the idle period. A receiver with an eye-copy move due sets the
  HOLD header bit, which keeps the partner's transmitter awake until its
  moves are done.
- A 100 Mb/s sideband with CRC-32 frames, retries and response caches, for
  training and remote register access.
- APB4 registers for lane status, eye codes, eye-copy moves, counters and
  interrupts, with a window onto the partner's registers. At a link-down each
  die counts per class the messages and stream beats it discards and the
  data flits that were not acknowledged.

The interface is specified in `doc/interface.rst`. Design review findings are
in `doc/design_review.rst` and the open items in `doc/known_issues.rst`.

## Using it

The RTL file list is `rtl/hsd.f`, with `hsd_top` as the top module. The C
register header is `sw/hsd_regs.h`. The tools that run each step, and their
versions, are described in `tools/README.rst`.

The checks run by continuous integration are

```
make ci
```

which runs `make lint` (Verilator and slang), `make test` (every unit and
top-level test of the test lists in the simulator), `make elab` (elaboration
check of the whole design), `make mutants` (the deliberate faults of
`dv/mutants/mutants.tsv`), `make coverage` (line, branch and cover point
coverage in Verilator of the tests chosen in `dv/coverage/tests.tsv`,
described in `dv/coverage/README.rst`) and `make formal` (the proofs of
`formal/README.rst`, with the same properties run in simulation). The tests
that it runs with a shorter window or not at all are listed in the next
section with the make targets that run them in full. `make model` runs the
Murphi models of the replay protocol (Debian package rumur), `make synth`
synthesizes the whole design, `make pnr` and `make equiv` lay out each unit
and prove the routed netlists, `make gate-basic`, `make gate-fec` and `make
gate-reset` run the synthesized netlist, and `make format` reports every
SystemVerilog file that the formatter would change.

### Continuous integration

`make ci` must finish within 120 minutes on a machine with two cores, so
its processor time is held under 12,000 s. It starts its six targets
together, and they share `JOBS` slots (all cores by default) through make's
job server. The runners of tests, mutants and proofs give each job one slot
for every process or thread that it runs, and give the slots back when the
job ends. Every simulator run is held to one simulation thread and bound to
a processor that no other simulator run holds, and takes one slot
(`SIM_SLOTS` and `SIM_ONE_CPU` in `tools/tools.mk`). Free to use a second
processor, the simulator starts a helper thread that costs more processor
time than it saves in wall time (one top-level test took 50 s of processor
time in place of 34 s). The Verilator models of the coverage run are built
without threads, so a coverage test takes one slot. A proof by k-induction
runs its base case and its induction step at once, each with its own
solver, and takes two slots. A runner that has had nothing running for five
seconds starts its next job on the slots that it holds, because two runners
that each hold one of two slots and wait for a second would wait for ever.
Verilator's compiles take one slot each from the same server. Each runner
starts its longest jobs first, by the processor times in `dv/costs.tsv`,
which `dv/costs.py` writes from the records that the runners and `make ci`
leave in `build/`. A job that runs for more than an hour is stopped and
fails, as a guard against a hang, and the cycle watchdogs of the testbenches
stop a stuck test long before that. Each target prints its output when it
ends, and a failed target fails `make ci`.

At the end `make ci` prints the wall time and the processor time (user and
system, with every child process) of each target, and their total. `make
ci-estimate` adds up the processor time of each target from `dv/costs.tsv`
and replays its jobs in the order of the runners on 2 and 8 quiet cores,
with the tests of `make formal` after its last proof, which gives the wall
time that a machine without other load would take. The targets are listed in
the table below, with the processor time of each in the last run of
`.ci/run` in a clean clone with an empty home directory on a shared 8-core
machine, from whose records `dv/costs.tsv` was written. That run passed in
1,689 s (28.2 minutes) of wall time and 12,679 s (211 minutes) of processor
time, with all 760 tests passing in the simulator and all 462 coverage tests
passing in Verilator. The processor time is over the 12,000 s held for two
cores, as listed in `doc/known_issues.rst`. `make ci-estimate` gives 114.8
minutes on 2 quiet cores and 27.6 minutes on 8.

| Target | Content | Processor time | Make target |
|---|---|---:|---|
| Lint | Verilator and slang on the whole design | 20 s | `make lint` |
| Simulation | Every test of the unit, PHY and top-level lists, with the windows of `dv/top/shorter.tsv` | 8,027 s | `make test` |
| Elaboration check | Both builds of the RAM wrappers | 2 s | `make elab` |
| Mutants | The deliberate faults of `dv/mutants/mutants.tsv` | 285 s | `make mutants` |
| Coverage | The tests of `dv/coverage/tests.tsv` in Verilator | 3,606 s | `make coverage` |
| Formal | The proof jobs, then the unit tests with the properties bound in | 739 s | `make formal` |

Some tests run in `make ci` with a shorter window, or not at all, because
their length serves only to measure a target or because they need the
synthesized netlist. The table below lists them with the make target that
runs each in full.

| Test | In `make ci` | Make target | Reason |
|---|---|---|---|
| `top_drift` | 200,000 drift cycles in place of 400,000 | `make drift` | Every eye-copy move of both directions ends in the first 200,000 cycles, and the rest of the window measures the drift figures |
| `top_throughput` | 20,000 measured cycles in place of 100,000 | `make throughput` | The slot use is checked in both windows, and the full one gives the measured figure |
| `top_idle_saturated` | 20,000 measured cycles in place of 100,000 | `make idle-saturated` | As for `top_throughput`, with idle enabled |
| `top_goodput_sel`, `top_goodput_gbn` | Not run | `make goodput` | Goodput of the two replay modes on the same traffic and errors over 500,000 cycles |
| `top_fec_throughput`, `top_fec_round_trip` | Not run | `make fec-throughput`, `make fec-round-trip` | Slot use and round trip with FEC in both directions, measured against the lane FEC targets |
| `top_fec_goodput`, `top_fec_goodput_off` | Not run | `make fec-goodput` | Goodput with and without FEC at 1e-5 per bit over 200,000 cycles |
| `top_fec_training` | Not run | `make fec-training` | Training with FEC under bit errors of 1e-5 on every lane from reset |
| `gate_top_basic`, `gate_reset`, `gate_top_fec` | Not run | `make gate-basic`, `make gate-reset`, `make gate-fec` | Both dies on the synthesized netlist and the cell models, from unknown register state |

The coverage run takes a chosen set of the tests, and `dv/coverage/README.rst`
names them and gives the reason for each.

## Release

This is release 1.3, and the VERSION register reads 0x00010003. Every
feature of the requirements is built and tested at the top level, with
selective replay, low-power idle and the lane FEC as the first three of the
later hardware features. Release 1.3 adds the lane FEC and the fixes to
idle made after release 1.2: the idle entry waits for a flit in progress,
HOLD keeps the partner awake for eye-copy moves, and a scan test-mode input
reaches both clock gates. In-band lane-rate change is not built.

Since release 1.3 the AXI manager registers its credit returns, events and
the link state of its response readies, so no unit layout has a path from an
input to an output that is not listed with its reason. The move sequencer no
longer starts a move once a retrain is requested, an idle transmitter leaves
idle for its own HOLD only when the HOLD is urgent (two due lanes in a
module, or an edge within 3 codes of the range end), and the register map
decodes the registers of the bonded link from 0x0260 on.

The aligner ends alignment once every enabled lane has measured its arrival,
or 256 cycles after the first lane did, and deskews the largest set of lanes
within 8 words of each other, so a lane beyond the deskew range or without
lock is repaired by the lane map instead of holding training in alignment.
The DLL controller calibrates each lane with two walks and keeps one whose
data and monitor edges agree, runs its first tracking update 512 cycles
after training and the next every 4,096 cycles, steps the data code to the
whole code nearest its target, and starts an eye-copy move only where even
the longest move ends before the next update. The transmitter bounds each
idle period by a budget counted down from the first flit after its last
exit, so that the partner's receiver, which tracks from its catch-up update
after that exit, wakes with edges less than one code of drift old; an idle
period that cannot rely on that lasts 3,072 cycles. The data code therefore
stays within two codes of an eye centre that drifts continuously at the
limit, in either direction and with any change of direction, from link-up on
and across low-power idle. A lane outside the receive good set is still tracked
but never falls due for a move, requests a retrain or raises HOLD. These
change the single-module build as the specification describes. Training from
reset takes some 2,600 cycles longer for the second walk.

Bonding of two modules into one 32-lane link is specified (Bonded Link
chapter of `doc/interface.rst`) and under construction. The replay models
were run at the bonded ratios. The lane map, the replay unit, the aligner
with its module delay line and skew measurement, the DLL controller with one
move unit per module, the two-grant arbiter, the training reports, the power
unit's masks and the register file take the build parameter `NUM_MODULES`
and pass their own tests at `NUM_MODULES` = 2, and each of them was proved
equal at `NUM_MODULES` = 1 to its RTL before the bonded work, as listed
under Equivalence of the single-module build, where the three units that
changed since are named. The credit unit runs unchanged
at the bonded flit rate. The transmitter, the receiver and the top level do
not yet take the parameter, so no bonded adapter can be built yet. The
open items, none of them a data corruption or a hang, are listed in
`doc/known_issues.rst`.

## Measured results

The figures below were measured in simulation of two instances joined by the
channel model, on the fixed seeds of the test lists. Each names the make
target that measured it. The specification's target is given beside it. The
distance of the data code from the eye centre in the drift rows is taken
against the continuous eye centre of the channel model in every cycle in
which a lane's word arrives valid at an active receiver. The rows of
training, the deskew range, throughput, goodput, drift, idle, HOLD, exit
latency and the lane FEC, and the unit rows of the drift testbench of
`hsd_dll_ctl`, were measured on the RTL of this release. Coverage, mutants
and proofs come from the last run of continuous integration, on the same
RTL. The round trip without FEC,
the losses at a link-down and the sweep of `top_fec_goodput` over 12 error
seeds are those of release 1.3 and were not run again in full, except as the
tests of `make test`, which check their targets on shorter windows where
`dv/top/shorter.tsv` says so.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Training, reset to active, random skew up to 200 UI and random eyes | 31,979 cycles (both dies) | at most 60,000 cycles | `make training-time` |
| Training with one lane beyond the deskew range: 308 UI late (`top_skew_late`, `top_skew_late_ba` at 330 UI) or one lane 291 to 310 UI early (`top_skew_early`), the other lanes within 20 UI | active in 31,877 cycles with the odd lane left out, repaired and reported in LANE_FAIL, full width on the other 17 lanes; with the late lane at exactly 8 words (`top_skew_8_words`) every lane deskewed | at most 60,000 cycles, full width | `make test ONLY=top_skew_` |
| The late lane of `top_skew_late` drifting at one code per 8,192 cycles past its range end, with traffic (`top_skew_late_drift`) and on a quiet link with idle (`top_skew_late_idle`) | no retrain, no flit with `hold` set, residency 79.2% in both directions of the quiet link | no retrain, residency at least 75% | `make test ONLY=top_skew_late_` |
| Slot use, all protocols saturated, random sizes, 100,000 cycles | 99.89% and 99.83% of slot capacity | at least 97% | `make throughput` |
| User data in the same run | 162.7 and 161.5 Gb/s | reported only | `make throughput` |
| Goodput at a flit error rate of 1e-3, selective replay (`top_goodput_sel`), against an error-free run of the same traffic over 500,000 cycles | 99.76% and 99.81%, 2.34 and 2.13 flits lost per error (0.24% and 0.19%), 126 and 110 errors, 126 and 109 retransmissions, no replay or fallback, nothing lost or duplicated | at least 95% (budget about 0.2 to 0.3% lost) | `make goodput` |
| Goodput at a flit error rate of 1e-3, go-back-N replay (`top_goodput_gbn`), same traffic and error positions as `top_goodput_sel` | 98.61% and 98.74%, 13.74 and 14.35 flits lost per error (1.39% and 1.26%), 126 and 110 errors, 123 and 110 replays, nothing lost or duplicated | at least 95% (budget about 1.4% lost) | `make goodput` |
| Goodput at a flit error rate of 1e-3, default settings (`top_goodput`, selective), against an error-free run of the same traffic over 500,000 cycles | 99.81% and 99.79%, 2.10 and 2.05 flits lost per error, 113 and 131 errors, nothing lost or duplicated | at least 95% | `make test ONLY=top_goodput` |
| Drift of up to one code per 8,192 cycles on every lane, all three protocols saturated, 400,000 active cycles | worst distance from the eye centre 0.94 codes in both directions, no CRC error, 18 eye-copy moves in each direction (9 to each copy), no failed move, no retrain, no cycle out of the active state, nothing lost | below 2 codes, no CRC error | `make drift` |
| Exit latency from low-power idle, from the first request taken at a fabric port of the idle transmitting die to the first data flit delivered at the partner, default exit of 5 blocks, 42 exits (`top_idle_exit_latency`) | worst 157 cycles, median 127 (first data flit on the wire: worst 132, median 103) | at most 256 cycles | `make exit-latency` |
| Data code against an eye centre that drifts continuously at one code per 8,192 cycles, in the unit testbench of `hsd_dll_ctl`: lane centres spread over one code and drift from reset (`dll_drift_link_up`), and random eyes with idle periods up to the refresh bound (`dll_drift_idle`, four seeds) | worst distance of the applied data code from the eye centre 0.92 codes from link-up, 1.46 codes across idle | within 2 codes | `make test ONLY='^dll_drift_(link|idle)'` |
| The same with a drift that turns just after an update, eyes of even and odd width, and idle outside the refresh budget with the longest exit entered at every phase of the update period (`dll_drift_turn`, `dll_drift_turn_fine`) or after the last move of a batch (`dll_drift_turn_move`), and again at the refresh limit of `PM_TIMERS` with the default exit (`dll_drift_turn_limit`, `dll_drift_turn_move_limit`) | worst distance 1.96 codes within 1,000 cycles of a wake-up (1.46 on lanes of odd width) and 1.51 elsewhere, 1.96 after the move (1.51 elsewhere); at the refresh limit 1.94 and 1.94 | within 2 codes | `make test ONLY='^dll_drift_turn'` |
| The same with idle entered inside the refresh budget after an exit: 1,536 cycles after the first flit (`dll_drift_stay`), at the end of the budget (`dll_drift_stay_budget`, `dll_drift_stay_budget_limit`, `dll_drift_stay_budget_default`), in the last cycle of the walks of the update after the catch-up update (`dll_drift_stay_late`, `dll_drift_stay_late_default`), and with REFRESH at 8,000 or 65,535 cycles or rewritten during idle (`dll_drift_stay_refresh`, `dll_drift_stay_refresh_max`, `dll_drift_stay_refresh_write`) | worst distance 1.972 codes on a lane of even width, 1.472 on one of odd width | within 2 codes | `make test ONLY='^dll_drift_stay'` |
| Idle residency with no traffic and drift of one code per 8,192 cycles on every lane, 100,000 cycles (`top_idle_residency`) | 78.8% and 78.8% of cycles with the transmit lanes in electrical idle, every exit a refresh, data code at most 1.41 codes from the eye centre in both directions | at least 75% per direction | `make idle-residency` |
| Idle, refreshes and sparse traffic with drift of one code per 8,192 cycles on every lane, 210,730 cycles (`top_idle_drift`) | worst distance from the eye centre 1.45 and 1.46 codes, no CRC error, no retrain, 45 idle periods and 18 eye-copy moves in each direction | below 2 codes, no CRC error, no retrain | `make idle-drift` |
| HOLD on a quiet link with the default idle timers, every lane of both directions drifting towards one range end at one code per 8,192 cycles, 400,000 cycles (`top_idle_hold_one_end`) | no retrain, no CRC error, 18 moves in each direction, worst distance from the eye centre 0.97 and 0.96 codes, nearest edge 4 codes from the range end, residency 74.2% and 74.3%, below the target and listed in `doc/known_issues.rst` (67.7% and 67.8% in the 100,000-cycle window of the batch of moves) | below 2 codes, no CRC error, no retrain (residency reported beside the 75% target) | `make idle-hold` |
| The same with half of the lanes drifting to each end (`top_idle_hold_both_ends`) | no retrain, no CRC error, 9 moves down and 9 up in each direction, worst distance from the eye centre 0.99 and 0.98 codes, nearest edge 4 codes from the range end, residency 74.2% in both directions (68.5% and 68.6% in the window of the batch of moves), below the target and listed in `doc/known_issues.rst` | below 2 codes, no CRC error, no retrain (residency reported beside the 75% target) | `make idle-hold` |
| Drift from reset at one code per 8,192 cycles on every lane of direction A to B, eyes 24 codes wide with centres spread over one code, all protocols saturated, 40,000 cycles from link-up (`top_drift_link_up`) | worst distance from the eye centre 0.94 codes, no CRC error, nothing lost | below 2 codes, no CRC error | `make test ONLY=top_drift_link_up` |
| Drift from reset at one code per 8,192 cycles on every lane of both directions, up or down at random, eyes 20 to 40 codes wide, monitor offsets of -4 to 4, idle at its defaults and sparse traffic, 150,000 cycles from link-up on five seeds (`top_drift_idle`, `top_drift_idle_s132` to `top_drift_idle_s135`) | worst distance from the eye centre 1.27 to 1.29 codes, no CRC error, no retrain, nothing lost | below 2 codes, no CRC error, no retrain | `make test ONLY=top_drift_idle` |
| The same channel with a drift that turns: lane 0 of direction A to B (lanes 10, 15 and 7 in the variants) has an eye 30 codes wide and a monitor offset of -2, drifts down until the first tracking update after link-up steps its data code down and up from then on, each die sends one message, stream beat and AXI access per 20 cycles or so until 3,800 cycles after the start of the next update, and the first idle period then lasts 3,072 cycles (`top_drift_turn`, `top_drift_turn_s146`, `top_drift_turn_s147`, `top_drift_turn_s149`) | worst distance from the eye centre 1.37 to 1.40 codes, no CRC error, no retrain, nothing lost | below 2 codes, no CRC error, no retrain | `make test ONLY=top_drift_turn` |
| All protocols saturated with idle enabled, 100,000 cycles (`top_idle_saturated`) | no idle entry in the window, 99.84% and 99.89% of slot capacity | throughput unchanged | `make idle-saturated` |
| Losses at a link-down, per message class and for the stream, in `top_retrain_fail`, `top_retrain_fail_slow`, `top_reset_a`, `top_reset_b` and `top_reset_b_slow` | items lost equal the sender's and receiver's discard counts plus at most 5 per unacknowledged flit, in every class | counted as specified | `make test ONLY='^top_(retrain_fail\|reset_)'` |
| Round trip, data flit to covering ack | 28 and 26 cycles mean at full width, 35 at half width | about 48 (budget) | `make test ONLY=top_round_trip` and `ONLY=top_half_width` |
| Slot use with FEC in both directions, all protocols saturated, 100,000 cycles (`top_fec_throughput`) | 99.90% and 99.90% of slot capacity, user data 162.0 and 161.9 Gb/s, FEC counters zero as predicted | at least 97% | `make fec-throughput` |
| Goodput with FEC at 1e-5 per bit on all 18 lanes, all protocols saturated, 200,000 cycles, against an error-free run of the same traffic (`top_fec_goodput`) | 99.93% and 100.04%, 1,122 and 1,149 bit errors, FEC_CORRECTED 1,036 and 1,060, FEC_UNCORRECTABLE 5 and 4 (1.27 expected per run from independent bit errors), both equal to the prediction, 5 and 5 CRC errors recovered by selective retransmission, no retrain, nothing lost or duplicated. Over the same run with 12 error seeds, 34 uncorrectable codewords in 24 directions against 30.5 expected (Poisson range 20 to 42) | at least 99%, no retrain, counters equal to the prediction | `make fec-goodput` |
| The same run without FEC (`top_fec_goodput_off`), reported beside it | Failed, with no figure: the link went down in the run with errors, and the run stopped on its delivery watchdog before it reported goodput (`doc/known_issues.rst`) | reported only | `make fec-goodput` |
| Training with FEC requested and 1e-5 per bit on every lane from reset (`top_fec_training`) | active in 31,949 and 31,953 cycles with all 18 lanes, FEC on at full width in both directions, then 5 idle entries and 6 exits per die with no failed exit and an eye-copy move of lane 3 with no retrain, FEC counters equal to the prediction | at most 60,000 cycles, every good lane, idle exits and moves working | `make fec-training` |
| Round trip with FEC in both directions, data flit to covering ack (`top_fec_round_trip`) | 30.9 and 27.0 cycles mean, worst 32 and 28 | about 56 (budget) | `make fec-round-trip` |
| Line and branch coverage of `rtl/`, the 462 tests of `dv/coverage/tests.tsv` in Verilator | 99.0% of line points (2,332 of 2,356) and 98.1% of branches (1,872 of 1,908), every test passing | at least 90% each | `make coverage` |
| Cover points of the test plan, the same tests | 107 of 107 hit | every point | `make coverage` |
| Deliberate one-line faults (mutants) | 92 of 95 killed, 2 proved equivalent by `make equiv-mutants` (M20, M52), 1 waived (M09, argued) | at most 2 waived | `make mutants` |
| Formal proofs | 22 of 22 jobs proved (k-induction, credit counts at 6 bits, receive proof over the reorder buffer and its release with the FEC decoder in front, idle proof at full size and with short timers, with the flit in flight, both HOLDs and the urgent HOLD rule, the FEC decoder's correction of every single-symbol error and its bound to the codeword at both widths, the idle entry only after framing, and the two-bank replay unit at a window of 128 flits), and 164 tests with the properties bound in | every job proved | `make formal` |

Each goodput run records the traffic of an error-free run and offers the
same items in the same order in a second run with errors, drawn from a random
stream of their own, and compares the bytes delivered in the same window of
500,000 cycles. Each direction must see at least 100 errors. With no errors
the method gives 100.0% in both directions. Selective replay loses about a
sixth of what go-back-N loses. Go-back-N loses 1.39% in one direction,
at its budget of about 1.4%, as listed in `doc/known_issues.rst`.
Repeated runs vary by one or two flits per error.


### Synthesis

The whole design was synthesized at the ASAP7 slow corner and 400 MHz
(`make synth`), with every array over 4,096 bits in PDK macros and the clock
gates on the PDK's integrated clock-gate cell. It has 445,764 cells, 95,962
registers and 87,711 um2, and no path has negative setup slack (worst
+141.9 ps, from `chunk_tag_r` of `hsd_rx` to the header state of the stream
unpacker of `hsd_msg`). No input port reaches an output port through logic. The figures
per unit are listed below, with the worst setup slack of paths ending in the
unit and of those starting at a register. They are those of the
single-module build of this release, whose units take `NUM_MODULES` = 1.

| Unit | Cells | Registers | RAM macros | Area (um2) | Worst slack (ps) | From registers (ps) |
|---|---:|---:|---:|---:|---:|---:|
| `hsd_sb` | 3,165 | 836 | 0 | 460 | 1410.1 | 1410.1 |
| `hsd_ltsm` | 1,542 | 363 | 0 | 210 | 962.7 | 962.7 |
| `hsd_dll_ctl` | 46,970 | 9,465 | 0 | 6,675 | 293.4 | 293.4 |
| `hsd_align` | 40,775 | 10,353 | 0 | 5,795 | 850.6 | 850.6 |
| `hsd_lane_map` | 6,103 | 1,417 | 0 | 907 | 470.6 | 470.6 |
| `hsd_tx` | 23,923 | 4,300 | 0 | 3,532 | 856.7 | 856.7 |
| `hsd_rx` | 32,427 | 6,144 | 8 | 6,834 | 221.4 | 221.4 |
| `hsd_replay` | 2,785 | 648 | 2 | 5,890 | 340.5 | 340.5 |
| `hsd_credit` | 3,517 | 664 | 0 | 485 | 845.8 | 845.8 |
| `hsd_pm` | 1,014 | 144 | 0 | 123 | 680.5 | 680.5 |
| `hsd_axi` | 194,503 | 44,960 | 51 | 37,404 | 168.5 | 222.3 |
| `hsd_msg` | 71,973 | 13,472 | 42 | 17,133 | 141.9 | 141.9 |
| `hsd_csr` | 16,981 | 3,182 | 0 | 2,251 | 749.6 | 749.6 |
| `hsd_top` (reset copies and glue) | 86 | 14 | 0 | 12 | | |

The DLL controller grew by some 4,700 cells with the second calibration
walk, the lean of the data step and the lanes in use. Its lanes lost one
register each when every eye-copy move came to end before the next update,
and the power unit gained 26 for the budget count and the cap of the refresh
interval and then 21 with the entry that waits for the receiver's framing.
The event counters of the register file decide saturation from
their upper bits and the carry of the low add of the increment, not from the
carry of the whole 32-bit add. The worst path of release 1.3 ran from
`release_r[0]` to `wr_busy_r` in the reorder buffer of `hsd_rx`, at
+81.0 ps, with 443,978 cells in all.

Synthesis is repeatable. The run for the gate-level netlist, on one thread
and without the unit groups, writes the same netlist and the same timing
report as `make synth` on four threads. An edit in one unit still changes
the cell choices elsewhere, and the worst slack of a unit can move by about
100 ps in either direction with an edit elsewhere.

### Layout

Each unit is placed and routed on its own by `make pnr` at 400 MHz, with the
slow corner (WC) for setup and the fast corner (BC) for hold, and `make equiv`
proves each routed netlist equal to its RTL. `hsd_axi`, `hsd_msg`,
`hsd_dll_ctl` and `hsd_align` are over the 40,000 cells of one run and are
laid out as the parts listed in the Makefile (`PNR_PARTS_hsd_axi`,
`PNR_PARTS_hsd_msg`, `PNR_PARTS_hsd_dll_ctl` and `PNR_PARTS_hsd_align`). One
lane of `hsd_dll_ctl` stands for its 18. Parameters are shown where a part is
laid out at a smaller size than in the adapter. `hsd_align` has 40,621 cells
at full size in whole-design synthesis and is laid out whole with a deskew
depth (`MAX_DELAY`) of 7 words in place of 8, which gives 38,224 cells after
synthesis. In `hsd_tx`
and `hsd_align` the clock tree of the lane stages runs through the PDK's
clock-gate cell, whose enable is timed as a clock-gating check.

Every layout top reads the constraints of `hsd_top` (`syn/hsd_top.sdc`),
which give the ports of each top their share of the cycle by the top's
name. A path from a register of one unit to a register of another is split
at the boundary, and the output delay of the launching unit and the input
delay of the capturing unit add up to at least the period less the setup
uncertainty (2,400 ps). Most unit ports have 1,200 ps. Each of the 57 paths
from an input port to an output port of a unit shares one cycle with the
units on either side (four units on the grant path through `hsd_credit`),
and the ports along them have budgets that leave each unit 600 to 800 ps of
its own, as the constraints list. A port that reaches only the
fabric or the PHY keeps the block budget of 1,000 ps that `hsd_top` has at
every port. The minimum delays (30 ps in, -10 ps out) add up to no more than
the hold uncertainty of 20 ps. Every output drives 4.5 fF and every input
switches in 40 ps. Port delays are given against a virtual clock that
follows the unit's own clock tree, for the reason stated in the constraints.

The budgets were checked against every connection between two layout tops,
and between a layout top and a port of `hsd_top`, when they were written
(676 connections between units and 221 to the fabric and the PHY), by a
script that is not kept in the repository. A unit layout that
meets its constraints therefore closes each of its boundaries within its
share of the cycle. The unit layouts do not time:

- the wires between units, for which the budgets leave no room of their own,
- the clock tree between units, which must keep the skew between any two
  units within the hold uncertainty,
- the glue outside the layout tops (the reset copies of `hsd_top`, about 300
  cells of `hsd_axi` and `hsd_msg`, and the training sequencer of
  `hsd_dll_ctl`), whose registers start or end 1,373 connections and whose
  gates lie on 65 of the connections between units,
- the whole adapter at once, and the parts at full size where a part is laid
  out smaller.

Whole-design synthesis (`make synth`) times the glue and the paths between
units, without wires or a clock tree.

The table below gives the figures of `make pnr` (cells, area, slack and
router DRC violations) and `make equiv` (equivalence) on these constraints.
Every layout top was laid out and proved again on the RTL of this release.
The tracking update period, the first update and the window for moves lie in
the training sequencer of `hsd_dll_ctl`, which no layout top holds, and are
timed by whole-design synthesis only, as is the rest of the glue. The lane
of `hsd_dll_ctl` (without its sit-out register), its move part, `hsd_pm`
(with the refresh cap and the entry that waits for framing) and `hsd_csr`
(with the saturation of its counters)
were laid out and proved again on the final RTL by new runs of `make pnr`
and `make equiv`; no ECO or metal change was used, and none is kept in the
tree. Cells include the buffers added in layout, and area includes the RAM
macros. The targets are no DRC violation
and no negative slack, and every row meets them. The RAM macros of the parts
that hold `fakeregfile_128x64` are placed by `syn/macro_columns.tcl` in
columns, with each pin edge between two M5 tracks and the M5 track over the
pins blocked.

| Layout top | Part of | Parameters | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Equivalent |
|---|---|---|---:|---:|---:|---:|---:|---|
| `hsd_sb` |  |  | 5,326 | 682 | 492.7 / 791.6 | 26.1 / 13.9 | 0 | yes |
| `hsd_ltsm` |  |  | 2,448 | 282 | 505.6 / 687.7 | 11.8 / 14.2 | 0 | yes |
| `hsd_dll_ctl_lane` | hsd_dll_ctl |  | 3,061 | 397 | 326.2 / 522.7 | 15.4 / 10.7 | 0 | yes |
| `hsd_dll_ctl_move` | hsd_dll_ctl |  | 4,945 | 536 | 223.8 / 495.2 | 12.5 / 9.5 | 0 | yes |
| `hsd_align` |  | MAX_DELAY=7 | 49,443 | 6,478 | 274.8 / 694.1 | 26.8 / 9.3 | 0 | yes |
| `hsd_lane_map` |  |  | 14,523 | 1,549 | 202.9 / 456.4 | 7.9 / 18.0 | 0 | yes |
| `hsd_tx` |  |  | 47,555 | 5,654 | 151.1 / 437.7 | 38.4 / 10.0 | 0 | yes |
| `hsd_rx` |  |  | 43,686 + 8 RAM | 7,996 | 200.0 / 472.0 | 33.5 / 12.8 | 0 | yes |
| `hsd_replay` |  |  | 5,203 + 2 RAM | 6,164 | 331.0 / 522.0 | 16.6 / 15.1 | 0 | yes |
| `hsd_credit` |  |  | 4,467 | 598 | 208.2 / 388.3 | 13.9 / 13.7 | 0 | yes |
| `hsd_pm` |  |  | 1,408 | 155 | 500.3 / 698.6 | 15.6 / 17.4 | 0 | yes |
| `hsd_csr` |  |  | 19,569 | 2,434 | 359.2 / 518.4 | 14.5 / 12.3 | 0 | yes |
| `hsd_axi_parse` | hsd_axi |  | 35,359 | 4,224 | 149.5 / 620.2 | 16.9 / 15.0 | 0 | yes |
| `hsd_axi_sub_wr` | hsd_axi |  | 46,400 + 12 RAM | 6,946 | 211.7 / 317.1 | 27.4 / 13.7 | 0 | yes |
| `hsd_axi_sub_rd` | hsd_axi |  | 45,482 + 18 RAM | 10,594 | 194.2 / 311.4 | 3.0 / 11.9 | 0 | yes |
| `hsd_axi_mgr` | hsd_axi | AXI_ID_W=4, AXI_ADDR_W=12 | 61,326 + 22 RAM | 11,658 | 37.4 / 214.7 | 25.4 / 13.0 | 0 | yes |
| `hsd_axi_mwq` | hsd_axi |  | 32,420 | 4,691 | 532.6 / 797.3 | 38.6 / 18.5 | 0 | yes |
| `hsd_axi_egress` | hsd_axi | QUEUE_DEPTH=16 | 35,738 | 4,610 | 192.2 / 354.5 | 25.7 / 11.9 | 0 | yes |
| `hsd_slot_queue` | hsd_axi, hsd_msg |  | 34,463 | 4,354 | 186.1 / 410.6 | 46.7 / 15.0 | 0 | yes |
| `hsd_msg_tx` | hsd_msg |  | 4,618 + 12 RAM | 1,649 | 170.2 / 452.4 | 21.7 / 15.3 | 0 | yes |
| `hsd_msg_stx` | hsd_msg |  | 6,580 + 12 RAM | 1,922 | 50.4 / 364.3 | 26.6 / 13.9 | 0 | yes |
| `hsd_msg_rx` | hsd_msg |  | 3,621 + 8 RAM | 2,563 | 430.8 / 570.7 | 24.4 / 15.4 | 0 | yes |
| `hsd_msg_srx` | hsd_msg |  | 5,741 + 10 RAM | 3,243 | 173.9 / 326.5 | 42.0 / 13.8 | 0 | yes |
| `hsd_msg_unpack` | hsd_msg |  | 14,146 | 1,790 | 175.7 / 641.4 | 16.4 / 11.1 | 0 | yes |

`make port-paths` synthesizes every layout top and fails on a path from an
input port to an output port that `syn/unit_port_paths.txt` does not list,
and the synthesis step of `make pnr` runs the same check. That list holds
the 57 paths that remain between units, each with its reason. Every one is
driven by a register or a fabric input and ends in a register or the
fabric.

The proof of `hsd_axi_egress` lets unknown RTL values take any value, for
the reason given in `doc/known_issues.rst`. A unit is laid out again and
proved after a change to its RTL by one make call, for example
`make -k pnr equiv PNR_UNITS='hsd_axi hsd_msg hsd_csr hsd_credit'`.

### Equivalence of the single-module build

Each unit that takes `NUM_MODULES` is proved equal at `NUM_MODULES` = 1 to
its RTL before the bonded work by `tools/equiv_split.sh`, which synthesizes
both versions and proves each netlist against the reference of the other.
The table below gives the proofs of the bonded work. Inputs that
the single-module build never reads and outputs that it ties to a constant
are taken off both sides, and the script stops if either is used. Every
excerpt in `tools/` also holds a control run with a planted difference, in
which both jobs failed.

| Unit | Compared with | Ports taken off | Both directions |
|---|---|---|---|
| `hsd_lane_map` | release 1.3 | the two range inputs | equal |
| `hsd_tx_arb` | release 1.3 | none | equal |
| `hsd_ltsm` | release 1.3 | the modules-in-use and range inputs, the transmit range output | equal |
| `hsd_replay` | release 1.3, RAMs as macros | none | equal |
| `hsd_align` | release 1.3, RAMs as macros | the four module skew outputs | equal |
| `hsd_pm` | its RTL with the urgent HOLD rule, before the 36-lane masks | none | equal |
| `hsd_dll_ctl` | its RTL with the urgent HOLD rule and the bar on moves after a retrain request, before the move unit per module | none (the move unit's instance renamed) | equal |
| `hsd_csr` | release 1.3, with every address from 0x0260 on sent to an unmapped address in both and the urgent HOLD bit held at 0, in mode reset | none | equal |

The register file decodes the addresses from 0x0260 on in both builds, so
it differs from release 1.3 there by design, and `hsd_dll_ctl` and `hsd_pm`
changed in the single-module build for the rules listed under Release.
`hsd_align`, `hsd_dll_ctl` and `hsd_pm` changed after their proofs, for
the end of alignment, the tracking and lanes in use, and the refresh budget
of an idle period listed there, so their rows give their RTL before those
changes, and no proof covers their final RTL at one module.
`hsd_credit` needs no change for the bonded rate and is unchanged.

### Gate level

`make gate-basic` runs `top_basic` with both dies on the synthesized
full-size netlist, `make gate-fec` runs `top_fec_both` (FEC in both
directions with random bit errors) on the same netlist, and `make
gate-reset` holds one die in reset from unknown register state and checks
every output that is not data, the lane power outputs `o_phy_tx_elec_idle`
and `o_phy_rx_low_power` among them, in each of the 2,000 cycles that
follow, with `i_phy_rx_elec_idle` high as for undriven lanes. Every register
of the netlist starts unknown in all three. All pass on the netlist of this
release: 601,956 checks of `top_basic`, 818,278 of `top_fec_both` (15,389
and 15,390 parity words checked, 57 and 63 corrected codewords and no
uncorrectable codeword, equal to the prediction) and all 48,000 of the reset
test. RTL simulation of the two traffic tests on the seeds of the
gate-level runs gives the same counts. The
macro models check their controls from the fourth clock edge, once the
reset has reached the registers that drive them.

What was not run or failed is listed in `doc/known_issues.rst`.
