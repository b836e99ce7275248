# Aegirine-SF

Aegirine-SF is a region-granular, inclusive snoop filter and coherence bridge
for a two-to-four-socket packet processor. One bridge sits in each socket
between the last-level cache (LLC), the memory homed on that socket and up to
three 256-bit links to the other sockets. Its filter tracks 8,192 regions of
4 KB (32 MB of locally cached address space). Misses to regions that no other
socket holds go to their home socket with no snoops, and the others snoop only
the sockets named in the region's sharer vector.

```
                 llc_req  llc_wb  llc_rsp        llc_snp  llc_snp_rsp
                    |       |       ^               ^         |
                    v       v       |               |         v
              +---------------------------+   +-----------------------+
              | aeg_rqt                   |   | aeg_snp               |
              | 96 requester trackers,    |<--| 48 snoop trackers     |
              | line/region CAMs, replay, |   +-----------------------+
              | line buffers              |     ^   ^        |  BackInv
              +---------------------------+     |   |        v
                 | ops   ^ results,pins         |   |   +-------------+
                 v       |                      |   +---| aeg_biv     |
              +---------------------------+     |       | 4 slots,    |
  APB4 -->    | aeg_rfa + aeg_rse         |-----+------>| sweeps      |
  aeg_cfg --> | 4 banks x 256 sets x 8    |  result bus +-------------+
  (modes,     | ways, P0-P3, write bufs,  |
   epoch,irq) | set reservations          |
              +---------------------------+
                 requests, acks | ^ fills, WbGo       snoops | ^ responses
                                v |                          v |
              +-------------------------------------------------------+
              | aeg_lnk: message switch, local request queues,        |
              | credits, flit packing and unpacking                   |
              +-------------------------------------------------------+
                   ^ |            lnk_tx[3] / lnk_rx[3]            ^ |
                   | v                                             | v
              +---------------------------+
              | aeg_hom: 48 read + 16     |--> mem_req
              | writeback home trackers,  |<-- mem_rsp
              | blocked-line table        |
              +---------------------------+
```

## Features

- Filter of 4 banks, 256 sets and 8 ways, built from single-port 256x256
  macros, with a four-stage read-modify-write pipeline, one op per clock,
  per-bank write buffers with forwarding and a same-set wait. Background
  sweeps yield to foreground ops and are granted within 24 cycles.
- Region states Invalid, Unknown, Shared and Private, 64 line-presence bits
  and a 3-bit remote-sharer vector per entry. Private is relearned from the
  region-present bits of snoop responses, and in filtered mode a read of an
  Unknown region waits for the merge of the read that is learning it, so a
  stream of reads through a new private region snoops once.
- Replacement among the active, unpinned ways that favours entries with few
  lines present. Reads and sweeps refused by a pinned set wait in arrival
  order, four set reservations pass to the oldest waiter, and free
  back-invalidation slots go first to a waiting holder, so every wait has the
  bound stated in the specification.
- 96 requester trackers with per-line and per-region CAMs, replay of a request
  that observes a snoop of its region while unsnooped, epoch tags, Retry with
  parking and wake-up, and one request head per home so that a home without
  credits holds back no other.
- Home serializer with 48 read and 16 writeback trackers, per-line blocking,
  a 64-entry blocked-line table, and dirty data always written to memory. A
  read that arrives on an idle memory port is sent to memory at once and read
  again if its line turns out to be held.
- Snoop responder that answers absent lines without the LLC, and a
  back-invalidation engine with 4 slots of 64 lines for inclusive victims and
  sweeps.
- Link layer with REQ, SNP, RSP and DAT classes, per-class credits for each
  remote socket and 256-bit flits carrying up to three messages.
- APB4 registers with a home map, shadow and active modes applied at an epoch
  boundary, socket leave and join, 13 event counters, error capture
  (malformed flits, credit errors and unexpected messages) and an interrupt.
  The C register header `sw/aeg_regs.h` is checked against the register map
  by `make lint`.

The specification is `doc/interface.rst`. The design review table is in
`doc/design_review.rst`, the microarchitecture notes in
`doc/microarchitecture.rst`, the protocol models in `doc/protocol_model.rst`,
the testbenches, coverage, formal proofs and netlist checks in
`doc/verification.rst` and `doc/verification_units.rst`, and the planted
faults in `doc/mutants.rst`.

## Building and testing

```
make lint test elab coverage formal mutants planted
```

This is the command that CI runs. `make lint` runs Verilator `-Wall` and
slang on the design, slang on every bench and the register-header check.
`make test` runs every test of `dv/tests/tests.txt` on its fixed seed under
the team simulator, and `make elab` runs the synthesis lint. `make coverage`
runs the same list under Verilator with line, branch and cover-point
coverage, and fails below 90% of lines or branches in any unit or overall,
or on a cover point that no test hits. `make formal` runs the SymbiYosys
proofs and fails on any proof that fails, times out or is undecided.
`make mutants` runs the planted one-line faults of `dv/mutants/mutants.tsv`
that the tests catch, and `make planted` the deliberate test bugs.

The targets are measured by tests of the list and can be run alone with
`make latency`, `make throughput`, `make snoop_ratio` and `make mode_stop`.
Outside CI, `make model` runs the protocol models, `make mutant_proofs` the
equivalence proofs of the planted faults that no test can catch,
`make formal_faults` the proofs against faulted copies, `make synth` the
full-size synthesis, `make pnr` the layout of single units, and
`make gates`, `make xreset` and `make equiv UNIT=...` the checks of the
synthesized netlist. `make test SIM=verilator` runs the list under Verilator
instead of the team simulator. The team's tools, and which step each one
runs, are listed in `tools/README.rst`.

The CI command was not timed as a whole on this design. On a shared, loaded
8-core machine the test list took about 50 minutes with six tests at a
time, `make formal` 510 s with two proofs at a time, and `make coverage`
1,510 s with seven tests at a time once the machine was quiet.

## Measured results

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Local Private miss, `llc_req` handshake to `mem_req` valid | at most 6 cycles | 6 cycles | `make latency` |
| Lookups per clock, 70% requests and 30% snoops, four sockets | at least 0.85 | 0.974 (seed 1) | `make throughput` |
| Filtered snoops as a share of broadcast snoops, packet workload | at most 15% | 10.11% (seed 1) | `make snoop_ratio` |
| Longest acceptance stop at a mode change, requests in 40% of cycles | at most 32 cycles | missed, 93 cycles at the way-mask reduction (seed 1) | `make mode_stop` |
| Longest acceptance stop at a mode change, requests in 16% of cycles | at most 32 cycles | 0 cycles (seed 1) | `make mode_stop` |
| Clock, ASAP7 slow corner | 600 MHz (1,667 ps) | missed, worst setup slack -285.9 ps (worst of seeds 0 and 1) | `make synth` |
| Line and branch coverage of the RTL | at least 90% per unit | 99.8% of lines and 99.3% of branches, lowest unit `aeg_lnk` 98.6% and 97.9% | `make coverage` |

The request rate of the packet workload is the test's own choice, because
the specification gives none, and `doc/verification.rst` derives the 16% rate
from the filter's one op per clock.

`make synth` synthesizes the full-size bridge once per seed (seeds 0 and 1
for the figures below, `SYNTH_SEEDS`) and reports the worst of the runs. For
the same sources and seed the result is the same at any thread count or file
order, but a different seed, or any change of text, moves the figures of
unchanged units by up to about 140 ps, so closure is judged on the worst
seed. Slacks are taken with ideal clocks and fan-out wire loads. The two runs
gave 483,026 and 483,102 cells and a total negative slack of -63,240.7 ps
(seed 0) and -17,759.0 ps (seed 1).

| Unit | Worst setup slack (ps) | Seed | Other seed (ps) | Total negative slack, worst seed (ps) | Cells |
|---|---|---|---|---|---|
| `aeg_hom` | -285.9 | 0 | -82.5 | -16,938.4 | 64,144 |
| `aeg_rqt` | -187.2 | 1 | -139.2 | -10,326.6 | 180,309 |
| `aeg_rfa` | -183.1 | 0 | -44.3 | -35,912.4 | 95,151 |
| `aeg_lnk` | -45.9 | 1 | -43.6 | -508.8 | 98,406 |
| `aeg_snp` | -15.2 | 1 | 36.7 | -121.9 | 24,453 |
| `aeg_biv` | 10.8 | 0 | 52.6 | 0 | 15,600 |
| `aeg_rse` | 99.0 | 1 | 181.1 | 0 | 2,145 |
| `aeg_cfg` | 213.0 | 0 | 221.2 | 0 | 2,123 |
| top-level glue | | | | | 243 |

`make coverage` ran the whole list (177 rows) under Verilator on this design
with seven tests at a time in 1,510 s, builds included. Every row gave the
same verdict as under the team simulator, and all 31 cover points of the test
plan were hit.

| Unit | Lines | Branches |
|---|---|---|
| `aeg_biv` | 224 of 224 | 84 of 84 |
| `aeg_cfg` | 201 of 201 | 87 of 87 |
| `aeg_hom` | 519 of 519 | 240 of 242 |
| `aeg_lnk` | 417 of 423 | 188 of 192 |
| `aeg_rfa` | 694 of 694 | 232 of 235 |
| `aeg_rqt` | 750 of 750 | 357 of 357 |
| `aeg_rse` | 88 of 88 | 33 of 33 |
| `aeg_snp` | 199 of 199 | 100 of 100 |
| library and include files | 68 of 68 | 22 of 22 |

`make formal` proves nine properties of the link queues, credit counters, blocked-line
order, tracker pool and filter arbiter with SymbiYosys, each also run as a
concurrent assertion in every simulation. Seven proofs are unbounded, and the
tracker pool (8 cycles) and the arbiter (26 cycles) are bounded. All nine
passed on this design, and `make formal_faults` catches the seven faults that
it plants in copies of the proved modules (`doc/verification.rst`).

The layout flow (`make pnr`) takes single units through synthesis and place
and route under the stock OpenROAD flow scripts for ASAP7 at 600 MHz, from one
configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/unit.sdc`), because the whole bridge is about 460,000 cells. The
four smaller units have been run. Each was routed with no DRC violation and
no negative setup or hold slack at the slow (WC) and fast (BC) corners.

| Unit | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted |
|---|---|---|---|---|---|---|---|---|
| `aeg_cfg` | 2,974 | 440.6 | 311.3 | 33.1 | 604.8 | 17.9 | 0 | 0 |
| `aeg_rse` | 5,208 | 535.2 | 238.7 | 0.0 | 672.7 | 0.0 | 0 | 0 |
| `aeg_snp` | 42,512 | 6,747.8 | 137.0 | 56.7 | 629.8 | 12.9 | 0 | 0 |
| `aeg_biv` | 17,789 | 2,310.7 | 299.0 | 18.5 | 690.1 | 8.1 | 0 | 0 |

`aeg_cfg` and `aeg_biv` were laid out before the last change to `aeg_snp`.
On the netlist of `make synth`, the gate-level run of `top/random_2s` (seed
1, 200 requests per socket, `make gates`) passed with every fill, snoop set
and memory line checked, and `make xreset` found every valid, ready, `irq`,
`pready` and `pslverr` output known in each of the 400 cycles after a reset
from unknown values. Both ran on a netlist of the design before this
release's RTL changes. The equivalence checker proved every unit but
`aeg_rqt` equal to its RTL when the unit is synthesized alone
(`make equiv STAGES=1`), and no unit cut from the full netlist.

## Known issues

- Timing: `make synth` misses 600 MHz at the slow corner in `aeg_hom`,
  `aeg_rqt`, `aeg_rfa`, `aeg_lnk` and `aeg_snp` (table above). The paths
  left on the units' own runs are the home's writeback tracker fields, still
  written in the cycle of the late local arrival, the requester's response
  pick into its pick register and tracker state through picks, the
  reservation waiter queue, whose searches fan out to all 112 records, and in
  `aeg_lnk` a path from the link's transmit room through the requester's
  request pick and the local queue into the home and back through the home's
  ready into a receive queue count. The home's early memory read took the
  blocked-line search off the `mem_req` path, and the requester's writeback
  search, fill pick and buffer read address are now registered, but the
  figures of the changed units moved with the seed as much as with the
  changes.
- The mode-change target is missed at a request rate of 40% of cycles. The
  way-mask reduction stopped `llc_req` for 93 cycles on seed 1 (44 at the
  filter enable on the filter changes alone, 76 before them), and a stop of
  24 cycles also occurs outside the mode-change windows. In the longest stop
  every read tracker of the stopped bridge waits for a home, and every read
  tracker of those homes waits to send or collect snoops, so the homes send
  snoops more slowly than the broadcast and learning reads arrive. At 16% no
  mode change stops `llc_req` (`perf/mode_stop_carried`).
- While ops wait, the filter pipeline is idle in 3.5% to 5.0% of cycles in
  filtered mode and 1.4% to 1.5% in broadcast mode of `perf/snoop_ratio`,
  mostly from the same-set hold and full bank write buffers, which are part
  of the design.
- The waiting bound of a pinned set does not cover a read that waits only for
  a back-invalidation slot without a pin, because slot priority goes to
  reservation holders only, and it leaves out the wait of the reservation
  resolver for a cycle with no record or reservation change, which the design
  does not bound. The check in `top/pin_progress` assumes 64 cycles for
  CompAck and the probe merge and a re-entry time of 256 + 17(n + 1) cycles,
  which are not measured at the ports.
- A read that arrives at a held line through an idle memory port reads memory
  twice (about 4% of reads in the home's random unit tests), because the early
  read is sent before the line search is known.
- Fills, CompAck and writeback-search answers each take one cycle more than
  before, from the pick registers added for timing.
- `REQ_EN` resets to 1, so a socket that is reset alone accepts reads before
  the other sockets have added it back. The join procedure of the
  specification assumes software holds them off.
- The event counters for lookups, hits, allocations and victims are checked
  exactly only in the directed sequences of `top/counters_exact`, and against
  bounds and sums under random traffic in `top/counters`.
- A receive port unpacks one message per cycle, so a header flit with three
  messages holds the port for three cycles.
- The protocol models predate the reservation passing and the home's early
  memory read, which neither models, and they leave out set reservations
  (`doc/protocol_model.rst`). `make model` was not run on this design. In the
  last run, on a heavily loaded machine, `msg_race` and `msg_leave` reached
  the 300 s limit and passed when run on their own.
- Mutant row 20 (the snoop responder's parked writeback search) survives.
  The writeback-search ready was never low in any test, including
  `top/search_backpressure`, which now holds the links into socket 0 from the
  ports instead of forcing a ready. Rows 6, 7 and 22 cannot change the
  bridge's behaviour and are proved equivalent by `make mutant_proofs`, which
  runs outside CI and was not run on this design.
- No test reaches a snoop held at the LLC port behind a presented WbDirty or
  EvictClean, because the bridge never refused an eviction in any run.
- `top/mask_random` decides its verdict from the filter result bus inside the
  bridge, and the target bench reads the filter op channels, `rqt_cancel_p1`
  and `cfg_epoch`, none of which the specification lists as an observation
  point (`doc/verification.rst`).
- Two of the formal proofs are bounded (the tracker pool at 8 cycles and the
  filter arbiter at 26). Tracker-id reuse at the requester and the home, the
  row seen by each filter op and the release order of blocked lines are
  checked by assertions in simulation only.
- The netlist of `make synth` cannot yet be proved equal to the RTL unit by
  unit, because synthesis optimizes across unit boundaries (extra and dropped
  unit ports). Every unit but `aeg_rqt` was proved equal when synthesized
  alone. The gate-level test and the reset check ran on a netlist of the
  design before this release's timing changes, and the gate-level build needs
  about 4 GB of memory.
- Layout has been run on `aeg_cfg`, `aeg_rse`, `aeg_snp` and `aeg_biv` only.
  `aeg_rse` meets hold with no margin at both corners. The port budgets of
  single units do not cover paths that cross three or more units, so the
  full-size `make synth` remains the check for those.
- On a heavily loaded machine `perf/snoop_ratio`, `top/wait_pins_nothing`
  and `top/random_races_3s` seed 1 need more than the 600 s limit per test.
