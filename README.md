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
| Drift of one code per 8,192 cycles over 104,000 cycles | worst data code error 1, no CRC error | within 2 codes, no CRC error | `make drift` |
| Round trip, data flit to covering ack | 28 and 26 cycles mean at full width, 35 at half width | about 48 (budget) | `make test ONLY=top_round_trip` and `ONLY=top_half_width` |
| Line and branch coverage of `rtl/`, all tests in Verilator | 99.7% of lines, 98.7% of branches | at least 90% each | `make coverage` |
| Cover points of the test plan, top-level suite | 55 of 55 hit | every point | `make coverage` |

Synthesis of the whole design at the ASAP7 slow corner and 400 MHz
(`make synth`), with every array over 4,096 bits in PDK macros, gave 396,618
cells, 87,040 registers and 78,841 um2. The worst setup slack between
registers is -2.6 ps, and -175.6 ps on paths from the reset input, both in
`hsd_axi`. Every other unit meets the clock. Layout of single units
(`make pnr`) routed ltsm, sb, credit, csr, tx, rx, align and dll_ctl with no
router DRC violation and positive setup and hold slack at both corners.
What failed or was not run is listed in
`doc/known_issues.rst`.
