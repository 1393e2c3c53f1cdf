<!-- ======================================================================= -->
<!-- README.md : Hallstatt-D2D die-to-die link adapter                       -->
<!-- ======================================================================= -->

# Hallstatt-D2D

Hallstatt-D2D is a die-to-die link adapter for one module of 16 data lanes and
2 spare lanes, clock-forwarded and source-synchronous at 12.8 GT/s. It carries
AXI4, a four-class message interface and an AXI4-Stream channel over
256-byte CRC-protected flits with go-back-N replay, at 192 Gb/s of payload per
direction. The whole block runs in one 400 MHz clock. Two identical instances,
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
  |                            ^ v                                            |
  +----------------------------+-+--------------------------------------------+
                        sideband wires
```

## Features

- 16 data lanes and 2 spares, repair of up to two failed lanes by remapping,
  half-width operation beyond that.
- Eye training of all 18 lanes in parallel by a sweep of 128 DLL codes, and
  drift tracking with a monitor sampler during traffic.
- Comma alignment at any bit offset and deskew of up to 8 words per lane.
- 256-byte flits with two CRC-32 fields, 8-bit sequence numbers, a 64-flit
  replay buffer, cumulative acks, NAKs and go-back-N replay.
- Per-class slot credits with coalesced cumulative returns, and weighted
  round-robin arbitration of the three protocols.
- AXI4 subordinate and manager with 512-bit data, 64 reads and 64 writes
  outstanding, bursts up to 4 KB and response space reserved before a request
  leaves.
- 512-bit messages in four independently credited classes, and a 512-bit
  AXI4-Stream channel.
- A 100 Mb/s sideband with CRC-32 frames, retries and response caches, for
  training and remote register access.
- APB4 registers for lane status, eye codes, counters and interrupts, with a
  window onto the partner's registers.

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
top-level test in the simulator), `make elab` (elaboration check of the whole
design), `make mutants` and `make formal` (the proofs of `formal/README.rst`,
with the same properties run in simulation). `make model` runs the Murphi
models of the replay protocol.
design), `make mutants` and `make coverage` (line, branch and cover point
coverage of every test in Verilator, described in `dv/coverage/README.rst`).
`make model` runs the Murphi models of the replay protocol.

## Measured results

The figures below were measured in simulation of two instances joined by
the channel model, on the fixed seeds of the test lists. Each names the make
target that measured it. The specification's target is given beside it.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Training, reset to active | 29,368 cycles (both dies) | at most 60,000 | `make training-time` |
| Slot use, all protocols saturated, 100,000 cycles | 99.87% and 99.88% of slot capacity | at least 97% | `make throughput` |
| User data in the same run | 161.4 and 163.1 Gb/s | reported only | `make throughput` |
| Goodput at a flit error rate of 1e-3 | 98.8% and 97.7% of the error-free run, nothing lost or duplicated | at least 95% | `make goodput` |
| Drift of up to one code per 8,192 cycles on every lane, all three protocols running, 200,000 active cycles | worst data code error 2, no CRC error, 3 range-end retrains with nothing lost | within 2 codes, no CRC error | `make drift` |
| Round trip, data flit to covering ack | 28 and 26 cycles mean at full width, 35 at half width | about 48 (budget) | `make test ONLY=top_round_trip` and `ONLY=top_half_width` |
| Line and branch coverage of `rtl/`, all tests in Verilator | 99.7% of lines, 98.7% of branches | at least 90% each | `make coverage` |
| Cover points of the test plan, top-level suite | 59 of 59 hit | every point | `make coverage ONLY='^top_'` |

Synthesis of the whole design at the ASAP7 slow corner and 400 MHz
(`make synth`), with every array over 4,096 bits in PDK macros, gave 395,842
cells, 87,225 registers and 78,713 um2. The worst setup slack is -252.9 ps on
paths from the AXI input ports and -173.8 ps between registers, both in
`hsd_axi`. Every other unit meets the clock, and no input port reaches an
output port through logic. Layout of single units
(`make pnr`) routed ltsm, sb, credit, csr, tx, rx, align and dll_ctl with no
router DRC violation and positive setup and hold slack at both corners.
What failed or was not run is listed in
(`make synth`), with every array over 4,096 bits in PDK macros, gave 394,796
cells, 87,040 registers and 78,758 um2. The worst setup slack is -45.5 ps at
268 endpoints, all in `hsd_axi`, on paths between registers from the ring
head of `hsd_axi_sub_rd` to its per-ID counts. Every other unit meets the
clock. What failed or was not run is
listed in `doc/known_issues.rst`.

### Layout

Each unit is placed and routed on its own by `make pnr` at 400 MHz, with the
slow corner (WC) for setup and the fast corner (BC) for hold, and `make equiv`
proves each routed netlist equal to its RTL. Port delays are given against a
virtual clock that follows the unit's own clock tree, for the reason stated in
`syn/hsd_top.sdc`. `hsd_axi` and `hsd_msg` are over the 40,000 cells of one
run and are laid out as the parts listed in the Makefile (`PNR_PARTS_hsd_axi`
and `PNR_PARTS_hsd_msg`). Parameters are shown where a part is laid out at a
smaller size than in the adapter.

The table below gives the figures of `make pnr` (cells, area, slack and router
DRC violations) and `make equiv` (equivalence). Cells include the buffers
added in layout, and area includes the RAM macros. The targets are no DRC
violation and no negative slack. `hsd_axi_sub_rd` and `hsd_msg_srx` fail
routing, so their runs stop before the final timing. The RAM macros of the
parts that hold `fakeregfile_128x64` are placed by `syn/macro_columns.tcl`
in columns, with each pin edge between two M5 tracks.

| Layout top | Part of | Parameters | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Equivalent |
|---|---|---|---:|---:|---:|---:|---:|---|
| `hsd_sb` |  |  | 4,374 | 597 | 673.5 / 985.6 | 26.5 / 11.5 | 0 | yes |
| `hsd_ltsm` |  |  | 1,913 | 229 | 730.7 / 1038.0 | 14.0 / 17.0 | 0 | yes |
| `hsd_dll_ctl` |  |  | 44,511 | 5,949 | 962.8 / 1083.0 | 23.2 / 9.0 | 0 | yes |
| `hsd_align` |  |  | 42,244 | 5,646 | 861.0 / 1059.4 | 20.1 / 8.7 | 0 | yes |
| `hsd_lane_map` |  |  | 10,915 | 1,260 | 204.5 / 749.2 | 26.2 / 16.4 | 0 | yes |
| `hsd_tx` |  |  | 27,500 | 3,526 | 158.3 / 227.3 | 37.4 / 11.3 | 0 | yes |
| `hsd_rx` |  |  | 27,982 | 3,942 | 652.4 / 959.1 | 30.4 / 11.5 | 0 | yes |
| `hsd_replay` |  |  | 4,618 + 2 RAM | 6,108 | 176.3 / 271.1 | 19.2 / 13.2 | 0 | yes |
| `hsd_credit` |  |  | 4,352 | 585 | 70.3 / 222.7 | 18.3 / 13.4 | 0 | yes |
| `hsd_csr` |  |  | 7,431 | 880 | 552.9 / 949.0 | 23.2 / 17.6 | 0 | yes |
| `hsd_axi_parse` | hsd_axi |  | 27,586 | 3,570 | 371.4 / 831.4 | 38.4 / 17.2 | 0 | yes |
| `hsd_axi_sub_wr` | hsd_axi |  | 43,472 + 12 RAM | 6,700 | 40.8 / 165.6 | 26.5 / 13.8 | 0 | yes |
| `hsd_axi_sub_rd` | hsd_axi |  | | | not reached | not reached | 3 | yes |
| `hsd_axi_mgr` | hsd_axi | AXI_ID_W=4, AXI_ADDR_W=12 | 55,494 + 22 RAM | 11,263 | 23.7 / 147.3 | 26.7 / 8.5 | 0 | yes |
| `hsd_axi_mwq` | hsd_axi |  | 31,816 | 4,644 | 680.5 / 965.6 | 35.6 / 15.8 | 0 | yes |
| `hsd_axi_egress` | hsd_axi | QUEUE_DEPTH=16 | 33,094 | 4,389 | 110.9 / 217.1 | 29.1 / 13.6 | 0 | yes |
| `hsd_slot_queue` | hsd_axi, hsd_msg |  | 32,042 | 4,170 | 464.8 / 861.7 | 61.4 / 16.2 | 0 | yes |
| `hsd_msg_tx` | hsd_msg |  | 4,721 + 12 RAM | 1,649 | 165.2 / 241.0 | 19.2 / 15.1 | 0 | yes |
| `hsd_msg_stx` | hsd_msg |  | 7,504 + 12 RAM | 1,986 | 65.5 / 181.8 | 29.3 / 14.4 | 0 | yes |
| `hsd_msg_rx` | hsd_msg |  | 3,317 + 8 RAM | 2,538 | 754.8 / 1042.4 | 20.8 / 16.7 | 0 | yes |
| `hsd_msg_srx` | hsd_msg |  | | | not reached | not reached | 87 | yes |
| `hsd_msg_unpack` | hsd_msg |  | 10,008 | 1,351 | 458.2 / 881.9 | 26.1 / 9.1 | 0 | yes |

The proof of `hsd_axi_egress` lets unknown RTL values take any value, for
the reason given in `doc/known_issues.rst`. A unit is laid out again and
proved after a change to its RTL by one make call, for example
`make -k pnr equiv PNR_UNITS='hsd_axi hsd_msg hsd_csr hsd_credit'`.

### Gate level

`make gate-basic` runs `top_basic` with both dies on the synthesized
full-size netlist, and `make gate-reset` holds one die in reset from unknown
register state and checks every output that is not data in each of the
2,000 cycles that follow. Every register of the netlist starts unknown in
both. All 557,804 checks of `top_basic` and all 44,000 of the reset test
passed, but both runs fail because the RAM macro models report unknown
enables at the first clock edge of reset, as listed in
`doc/known_issues.rst`.
