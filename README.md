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
```
make lint test elab coverage formal mutants planted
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
  order, four set reservations pass to the oldest waiter, a read short of a
  back-invalidation slot holds a slot reservation, and an overdue
  reservation resolution holds the pipeline for a few cycles, so every wait
  has the bound stated in the specification.
- 96 requester trackers with per-line and per-region CAMs, replay of a request
  that observes a snoop of its region while unsnooped, epoch tags, Retry with
  parking and wake-up, and one request head per home so that a home without
  credits holds back no other.
- Home serializer with 48 read and 16 writeback trackers, per-line blocking,
  a 64-entry blocked-line table, and dirty data always written to memory. A
  read's snoops leave on one channel per destination socket, so a stalled
  link holds back only its own copies. A read that arrives on an idle memory
  port is sent to memory at once and read again if its line turns out to be
  held.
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
`doc/design_review.rst`, the microarchitecture notes and the layout in
`doc/microarchitecture.rst`, the protocol models in `doc/protocol_model.rst`,
the testbenches, coverage, formal proofs and netlist checks in
`doc/verification.rst` and `doc/verification_units.rst`, and the planted
faults in `doc/mutants.rst`.

## Building and testing

```
make lint test elab coverage formal mutants planted
```

This is the command that CI runs (`.ci/run`, which first installs what it
needs). `make lint` runs Verilator `-Wall` and slang on the design, slang on
every bench and the register-header check. `make test` runs every row of
`dv/tests/tests.txt` on its fixed seed under the team simulator, and
`make elab` runs the synthesis lint. `make coverage` runs the same list under
Verilator and fails below 90% of lines or branches in any unit, or on a cover
point that no test hits. `make formal` runs the SymbiYosys proofs and fails on
any proof that fails, times out or is undecided. `make mutants` runs the
planted one-line faults of `dv/mutants/mutants.tsv` that the tests catch, and
`make planted` the deliberate test bugs.

The targets are measured by rows of the list and can be run alone with
`make latency`, `make throughput`, `make snoop_ratio` and `make mode_stop`.
Outside CI, `make model` runs the protocol models, `make synth` the full-size
synthesis, `make pnr UNITS=...` the layout of single units, `make gates` and
`make xreset` the checks of the synthesized netlist, `make equiv UNIT=...`
(with `ROUTED=1` for a routed unit) the equivalence proofs, and
`make mutant_proofs` and `make formal_faults` the proofs against planted
faults. The team's tools, and which step each one runs, are listed in
`tools/README.rst`.

On a clean clone with an empty HOME, `.ci/run` passed on this design in 30 minutes on an 8-core machine that was running layouts and protocol models beside it for part of that time. Of that, `make coverage` took 9 minutes and `make formal` 8. On two cores the run does not fit CI's 120-minute limit (known issues).

## Measured results

Every figure below was measured on this design unless the row says
otherwise. The target figures come from one `.ci/run` of the released RTL and
testbench: `make test` runs the target rows under the team simulator and
`make coverage` runs them again under Verilator. For the same seed the two
runs differ in their random initial state and in the traffic they draw (6,910
and 7,000 reads in the throughput window), so their figures differ, and the
target must hold under both.

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Local Private miss, counted in clock edges from the `llc_req` transfer to the first edge at which `mem_req_valid` is high | at most 6 cycles | 6 cycles under both simulators | `make latency` |
| Lookups per clock, 70% requests and 30% snoops, four sockets | at least 0.85 | 0.969 under the team simulator, 0.978 under Verilator (seed 1) | `make throughput` |
| Filtered snoops as a share of broadcast snoops, packet workload | at most 15% | 10.14% under the team simulator, 10.19% under Verilator (seed 1) | `make snoop_ratio` |
| Longest acceptance stop at a mode change, requests in 40% of cycles | at most 32 cycles | 20 cycles under the team simulator, 3 under Verilator, both at the way-mask reduction (seed 1) | `make mode_stop` |
| Longest acceptance stop at a mode change, requests in 16% of cycles | at most 32 cycles | 0 cycles under both simulators (seed 1) | `make mode_stop` |
| Clock, synthesis layout estimate of the full design | 600 MHz (1,667 ps) | met, 48 ps and 45 ps to spare (seeds 0 and 1) | `make synth` |
| Clock, routed units at WC and BC | no negative setup or hold slack | met by 7 of the 8 units (table below), missed by `aeg_rqt`, whose router leaves DRC violations (known issues) | `make pnr` |
| Clock, whole bridge laid out flat at WC and BC | no negative setup or hold slack | not signed off: setup met after global routing (78.4 ps), hold missed there on one path (-10.6 ps), and the router leaves 1,460 DRC violations (known issues) | `make pnr UNITS=aeg_top` |
| Line and branch coverage of the RTL | at least 90% per unit | 99.8% of lines and 99.6% of branches, lowest unit `aeg_lnk` 98.6% and 97.9%, all 34 cover points hit | `make coverage` |

The request rate of the packet workload is the test's own choice, because
the specification gives none, and `doc/verification.rst` derives the 16% row
from the filter's one op per clock.

`make synth` synthesizes the full-size bridge at the slow corner once per
seed and fails when the tool's layout estimate of any seed (wires and port
buffers) is negative. Its pre-repair slacks, with ideal clocks and no
buffering of large fan-out nets, are only a guide to where paths are long.
The figures below were measured with the port budgets that include the
partner's 50 ps clock offset (450 ps at the bridge's ports, 350 ps between
units). The two runs gave 494,110 and 492,780 cells. Every path from or to a
port of the bridge met its budget before repair, the closest being
`llc_req_valid` into the requester's tracker state with 86.1 ps to spare
(Microarchitecture, Port timing).

| Unit | Pre-repair worst setup slack (ps), worst of seeds 0 and 1 | Seed | Path |
|---|---|---|---|
| `aeg_lnk` | -121.9 | 1 | transmit class rotation into the transmit flit (seed 0: -3.1, same path) |
| `aeg_rqt` | -116.6 | 1 | one tracker's state into another tracker's state (seed 0: -25.6, tracker state into the response message pick) |
| `aeg_rfa` | -100.2 | 1 | reservation take mask into the search valid bits (seed 0: -55.8, same path) |
| `aeg_hom` | -73.4 | 1 | memory-return bits into the completion pick's priority (seed 0: -46.1, memory-return bits into the line buffer read address) |
| `aeg_biv` | 42.4 | 1 | met |
| `aeg_snp` | 48.0 | 1 | met |
| `aeg_rse` | 93.1 | 1 | met |
| `aeg_cfg` | 168.3 | 0 | met |

The layout flow (`make pnr`) takes each unit from one configuration
(`syn/pnr/config.mk`) and one constraint file (`syn/pnr/unit.sdc`), and the
whole bridge from the same two files. Once the clock tree is built, every port
is timed from a register in the middle of the unit's tree, at each corner as
its clock arrives there. The port budgets include the 50 ps clock offset of
the register on the far side in the maximum delays as well as the minimum,
which gives 350 ps between units and 450 ps at the ports of `aeg_top`
(`doc/microarchitecture.rst`, Layout). Each unit below was laid out from the
RTL of this design under these budgets and routed with no DRC violation and
no unrouted net. The hold buffers are those left in the layout, and the
reference columns give the clock arrival of the register that the ports count
from.

| Unit | Cells | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Hold buffers | Reference WC / BC (ps) |
|---|---|---|---|---|---|---|---|
| `aeg_cfg` | 2,965 | 279.0 | 27.0 | 532.7 | 11.0 | 138 | 92.7 / 47.1 |
| `aeg_rse` | 5,214 | 165.7 | no hold path | 580.5 | no hold path | 0 | no registers |
| `aeg_snp` | 34,624 | 339.0 | 20.9 | 649.8 | 8.6 | 1,939 | 284.1 / 147.0 |
| `aeg_biv` | 17,141 | 220.6 | 51.5 | 599.1 | 10.5 | 573 | 139.1 / 73.7 |
| `aeg_hom` | 89,006 | 235.8 | 24.1 | 639.1 | 9.7 | 3,757 | 324.5 / 171.5 |
| `aeg_lnk` | 139,173 | 209.5 | 15.1 | 611.2 | 10.2 | 8,805 | 251.8 / 134.7 |
| `aeg_rfa` | 120,123 | 114.5 | 38.6 | 494.7 | 8.6 | 2,139 | 422.0 / 235.8 |
| `aeg_rqt` | no passing layout (known issues) | | | | | | |
| `aeg_top`, whole bridge | no passing layout (known issues) | | | | | | |

Under the earlier constraints, which counted the minimum delays from the clock
port, hold repair had inserted 9,167 buffers in `aeg_hom`, 10,951 in
`aeg_rfa`, 24,282 in `aeg_lnk` and 43,134 in `aeg_rqt`.

The equivalence checker proved the routed netlists of the seven units above
equal to their RTL (`make equiv UNIT=... ROUTED=1`). On the seed 0 netlist of
`make synth`, synthesized with the 450 ps and 350 ps port budgets, `make
gates` (a four-state run of `top/random_2s` seed 1 with 200 reads per
socket, every fill, snoop set and memory line checked) and `make xreset`
(every valid, ready, `irq`, `pready` and `pslverr` output known once reset is
released from unknown values) passed.

`make formal` runs 13 SymbiYosys proofs of the link queues, credit counters,
blocked-line order, tracker pools and tracker-id reuse, the filter arbiter and
the row seen by every filter op, each also a concurrent assertion in every
simulation. Ten are unbounded. The tracker pool (8 cycles), the arbiter (26)
and the filter row from the end of initialization (12) are bounded. All 13 passed on this design in CI.
`make formal_faults` ran on this design, and each of the 13 proofs failed on
its copy with a one-line fault (`doc/verification.rst`). `make mutants` catches 27 of the 30 planted faults, and `make mutant_proofs` proved on this design that the other three cannot change the bridge's behaviour (`doc/mutants.rst`).

The message model checks the precision of presence bits as well as
ownership, data, order and deadlock. Its runs passed on this design, with
every counterexample switch found, MC-17 (the former SnpInv rule) among them,
and `msg_race` took 198 s of its 300 s limit on a loaded machine. The runs of
the pipeline model, which has no SnpInv presence clear and did not change,
were not repeated, and their figures are those of the previous design
(`doc/protocol_model.rst`).

The design is not named as a release, because `aeg_rqt` has no passing
layout (known issues). Of the release checks, these were run on this design:
`.ci/run` on a clean clone, `make formal_faults` for all 13 proofs, `make
mutant_proofs` for rows 6, 7 and 22, `make planted` with its five deliberate
test bugs, the message-model runs of `make model`, `make synth` on seeds 0
and 1, `make gates` and `make xreset` on the seed 0 netlist, `make pnr` of
every unit and of the whole bridge, and `make equiv ROUTED=1` of the seven
units that routed.

## Known issues

- Layout: `aeg_rqt` has no passing layout. It was laid out once on this design under the 350 and 450 ps port budgets (`make pnr UNITS=aeg_rqt`), and met setup and hold after the clock tree and after global routing (setup 124.0 ps and hold 10.1 ps there), but the router left 2,664 DRC violations and unrouted nets, 86% of them on M4 within about 60 um of the left and right die edges, where the macro placement puts the sixteen line-buffer register files, each with 212 pins on M4 along one side. The run stopped after detailed routing, so it has no final timing. Earlier layouts with pins one track apart or with a 10 um macro halo ended the same way. Placing the register files away from the die edges with their pins facing the core has not been tried. The release is therefore not named.
- The whole bridge laid out flat under the same budgets (`make pnr UNITS=aeg_top`, 592,997 cells after global routing) met setup after global routing with 78.4 ps to spare, so the paths between units, among them the local request through three units, met the clock there. One hold path missed there by 10.6 ps at WC, from the read data of a writeback register file of `aeg_rqt` to the write data of a line-buffer register file of `aeg_snp`, whose clocks arrive 312 ps apart. The router left 1,460 DRC violations and unrouted nets, 1,131 of them within 100 um of the top-left die corner, where the register files of `aeg_rqt`, `aeg_hom` and `aeg_snp` are packed, and the run stopped after detailed routing. Paths between units therefore have no signed-off routed timing, only the global-routing figures above and the layout estimate of `make synth`.
- The unit constraints assume that the assembled clock tree brings the median registers of neighbouring units within 80 ps of each other (50 ps of allowance on each side of a border, less the 20 ps that a 30 ps launch and a 10 ps hold leave). No passing whole-bridge layout shows it, and the flat run's tree spreads the registers over 256 ps at WC.
- The local request still crosses three units in one cycle (the link's local queue room register, the requester's request pick and the home's arrival pick). It ends in the home's arrival stage, serialized request and memory request registers, and misses its pre-repair figure by 22.2 ps on seed 0 and 4.5 ps on seed 1 at the memory request address, while the layout estimate of both seeds meets the clock on it. Registering it between the units would cost a cycle of the 6-cycle latency limit. The flat layout of the whole bridge met the clock on it after global routing, which is not a signed-off figure (above).
- `aeg_lnk`, `aeg_rqt`, `aeg_rfa` and `aeg_hom` miss their pre-repair figures by up to 121.9, 116.6, 100.2 and 73.4 ps (table above), each on a path that starts and ends in the unit, while the layout estimate of the whole design meets the clock with 48 and 45 ps on seeds 0 and 1.
- The mode-change stop meets its target with 20 of 32 cycles under the team simulator (3 under Verilator), on seed 1 only. The limit is now the links' snoop credits (16 per remote socket over a loop of at least 160 cycles), not the home.
- While an overdue set-reservation resolution holds the filter (after 16 cycles due, until it is made or nothing is left to resolve), no op channel is ready. In `rfa/random_starve` this took 10 to 77 cycles in about 30,000.
- A read that arrives at a held line through an idle memory port reads memory twice (about 4% of reads in the home's random unit tests), because the early read is sent before the line search is known.
- Fills, probe merges, replays and lookups of trackers that were not offered at acceptance each take one cycle more, and a read's first snoop leaves one cycle later, from the grant and pick registers added for timing.
- While ops wait, the filter pipeline is idle in 3.2% to 5.4% of cycles in filtered mode and 1.2% to 1.4% in broadcast mode of `perf/snoop_ratio`, from the same-set hold and full bank write buffers, which are part of the design.
- `REQ_EN` resets to 1, so a socket that is reset alone accepts reads before the other sockets have added it back. The join procedure of the specification assumes software holds them off.
- The event counters for lookups, hits, allocations and victims are checked exactly only in the directed sequences of `top/counters_exact`, and against bounds and sums under random traffic in `top/counters`.
- A receive port unpacks one message per cycle, so a header flit with three messages holds the port for three cycles.
- A snoop answer reports its region present while any tracker of the socket is allocated in the region, as the specification states, so for a few cycles it can report a region that the socket no longer holds: a read whose line a SnpInv took after its fill, until its CompAck and probe merge end, a writeback or back-invalidation tracker that has given its data, until it retires, and a back-invalidation slot, whose line bits a SnpInv leaves set, until it frees. Each costs the other socket at most one further snoop of the region. The filter precision check of the testbench allows these spans.
- Protocol models: the memory-port run models one read in flight, and the reservation run one set, one way, one reservation and three trackers, with no snoops, evictions or sweeps and its drain check off (`doc/protocol_model.rst`). `make model` takes over an hour on a loaded machine. Counterexample MC-16 (a holder given a reservation by a resolution is woken only by the reservation wake) has no top-level test, because the 256-cycle re-entry turns it into a delay that the ports cannot tell from waiting. `top/mc12_early_read`, `top/mc15_rsv_order` and `top/mc15_race` each fail on a deliberate test bug (Mutants, Deliberate test bugs). In seed 1 the read c of `top/mc15_rsv_order` reaches P3 12 to 19 cycles after the reservation is taken, so that test does not produce the race of MC-15 itself, and a copy whose P2 reservation compare misses the take of the op one ahead still passes it. `top/mc15_race` produces the race in the 12 of its 36 sets where c is taken on `llc_req` one or two cycles after b, and fails on that copy (deliberate test bug 4), as do the filter's random unit tests `rfa/random` seeds 1 and 2. The ports do not show that c was refused, so the test counts the race from the `llc_req` spacing and the pipeline timing of the interface specification.
- Formal: three proofs are bounded (the tracker pool at 8 cycles, the filter arbiter at 26, the filter row from the end of initialization at 12). The requester's id-reuse proof runs at 4 trackers and assumes that only valid trackers retire, and that rule and the release order of blocked lines are checked in simulation only. The filter row proofs cover rows with one free bit per 48-bit compare chunk and assume the state engine leaves an unwritten row unchanged, which a checker asserts in simulation.
- `top/pin_progress` measures the CompAck term of its bound on the link, but takes the probe-merge and re-entry terms from the specification, because neither is visible at the ports.
- Observation points: `top/search_refused` requires a refused writeback search and reads `snp_wbq_valid` and `rqt_wbq_ready` inside the bridge, `top/mask_random` decides its verdict from the filter result bus, and the target bench reads the filter op channels, `rqt_cancel_p1` and `cfg_epoch`. The specification lists none of these as an observation point.
- Mutant rows 6, 7 and 22 cannot change the bridge's behaviour, so no test catches them. `make mutant_proofs` proved them equivalent on this design, but it runs outside CI, as does `make formal_faults`, so a later RTL change is not checked by either until they are run again.
- `.ci/run` does not fit CI's 120-minute limit on a 2-core machine. Timed with `taskset -c 0,1` on a machine that also ran layouts and another CI run on its other cores, `make lint` and `make test` took 74 minutes, because each simulation takes both cores and the rows run one at a time, and the Verilator builds of `make coverage` took another 18 minutes (1,060 s for the target bench). After 133 minutes the run was still in `make coverage`, with `make formal`, `make mutants` and `make planted` ahead, and the six-core run used 254 minutes of CPU, more than two cores give in 120 minutes. Nothing has been cut yet. The candidates are the rows whose coverage other rows already give and the second run of every row under Verilator.
- The netlist of `make synth` cannot be proved equal to the RTL unit by unit, because synthesis optimizes across unit boundaries. The routed netlists of single units are proved instead, and `aeg_rqt` has none.

