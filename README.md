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
  (modes,     | ways, P0-P3, write bufs   |
   epoch,irq) +---------------------------+
                 requests, acks | ^ fills, WbGo       snoops | ^ responses
                                v |                          v |
              +-------------------------------------------------------+
              | aeg_lnk: message switch, local loopback, credits,     |
              | flit packing and unpacking                            |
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
  per-bank write buffers with forwarding and a same-set wait.
- Region states Invalid, Unknown, Shared and Private, 64 line-presence bits
  and a 3-bit remote-sharer vector per entry. Private is relearned from the
  region-present bits of snoop responses, and in filtered mode a read of an
  Unknown region waits for the merge of the read that is learning it, so a
  stream of reads through a new private region snoops once.
- Replacement among the active, unpinned ways that favours entries with few
  lines present, and four set reservations that let a parked read or a sweep
  through a set whose ways new hits keep pinned.
- 96 requester trackers with per-line and per-region CAMs, replay of a request
  that observes a snoop of its region while unsnooped, epoch tags, Retry with
  parking and wake-up, and one request head per home so that a home without
  credits holds back no other.
- Home serializer with 48 read and 16 writeback trackers, per-line blocking,
  a 64-entry blocked-line table, and dirty data always written to memory.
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
the testbenches in `doc/verification.rst` and `doc/verification_units.rst`,
and the planted faults in `doc/mutants.rst`.

## Building and testing

```
make lint test elab mutants planted
```

This is the command that CI runs. `make lint` runs Verilator `-Wall` and
slang on the design, slang on every bench and the register-header check, `make test` runs every test of
`dv/tests/tests.txt` on its fixed seed, `make elab` runs the synthesis lint,
`make mutants` runs the planted one-line faults of `dv/mutants/mutants.tsv`
that the tests catch, and `make planted` the deliberate test bugs. The
targets are measured by tests of the list and can be run alone with
`make latency`, `make throughput`, `make snoop_ratio` and `make mode_stop`.
`make model` runs the protocol models, `make mutant_proofs` the
equivalence proofs of the planted faults that no test can catch, and
`make synth` the full-size synthesis, all outside CI.
`make test SIM=verilator` runs the tests under Verilator instead of the team
simulator. It builds the four benches first, which took 77 s, 181 s, 23 s
and 418 s (top level) with three compile jobs on a shared 8-core machine.
The whole list as it stood before the learning wait ran with the same
verdict for every row as under the team simulator, 21.5 minutes in all. Of
the tests added or changed since, 23 ran under Verilator on the design
before the local request queue with the same verdicts as under the team
simulator, and `top/search_backpressure` fails there (Known issues). The
team's tools, and which step each one runs, are listed in
`tools/README.rst`.

## Measured results

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Local Private miss, `llc_req` handshake to `mem_req` valid | at most 6 cycles | 6 cycles | `make latency` |
| Lookups per clock, 70% requests and 30% snoops, four sockets | at least 0.85 | 0.972 (seed 1) | `make throughput` |
| Filtered snoops as a share of broadcast snoops, packet workload | at most 15% | 10.07% (seed 1) | `make snoop_ratio` |
| Longest acceptance stop at a mode change, requests in 40% of cycles | at most 32 cycles | missed, 76 cycles (seed 1) | `make mode_stop` |
| Longest acceptance stop at a mode change, requests in 16% of cycles | at most 32 cycles | 0 cycles (seed 1) | `make mode_stop` |
| Clock, ASAP7 slow corner | 600 MHz (1,667 ps) | missed, worst setup slack -193.3 ps after synthesis | `make synth` |

The snoop share is 10.43% on seed 2 and 10.45% on seed 3
(`make run BENCH=perf T=snoop_ratio S=2`, and `S=3`). The request rate of
the packet workload is the test's own choice, because the specification gives
none, and `doc/verification.rst` derives the 16% rate from the filter's one
op per clock.

The last `make synth` run gave a total negative slack of -88,644 ps over
463,295 cells, and the synthesis tool's layout estimate met the clock with
33 ps to spare. Slacks are taken with ideal clocks and fan-out wire loads.

| Unit | Worst setup slack (ps) | Total negative slack (ps) | Cells |
|---|---|---|---|
| `aeg_rqt` | -193.3 | -47,538.2 | 184,675 |
| `aeg_rfa` | 132.1 | 0 | 70,105 |
| `aeg_rse` | 132.1 | 0 | 2,163 |
| `aeg_hom` | -185.3 | -41,056.4 | 64,886 |
| `aeg_snp` | -2.9 | -5.7 | 23,988 |
| `aeg_biv` | 48.7 | 0 | 15,504 |
| `aeg_lnk` | -18.9 | -43.6 | 99,548 |
| `aeg_cfg` | 195.3 | 0 | 2,131 |
| top-level glue | | | 295 |

## Known issues

- Timing: `make synth` misses 600 MHz at the slow corner. The worst paths
  are the search-answer row of the requester's writeback buffer (from the
  filter result bus, in `aeg_rqt`), the fill pick and the writeback-buffer
  read address in `aeg_rqt`, and in `aeg_hom` the line search that runs a
  cycle after arrival, through `mem_req_valid` into the read tracker state.
  That search also makes `mem_req_valid` depend on logic rather than come
  straight from a register. In `aeg_lnk` the room bit of the local request
  queue waits for the home's ready (-18.9 ps). Synthesis of the same sources
  gives the same figures, but a change in one unit moves the others: the run
  before the local request queue, with `aeg_hom` unchanged, gave -53.8 ps
  in `aeg_hom`, -240.5 ps in `aeg_rqt` and -33,717 ps in all.
- The mode-change target is missed at a request rate of 40% of cycles. The
  way-mask reduction after a filter enable stopped `llc_req` for 76 cycles
  (59 on the design before the local request queue, and 144 at the filter
  enable before the learning wait). At that rate every bridge is offered
  more filter ops than the one per clock it can take (1.5 to 1.7 in the
  epochs of the filter disable and the way-mask reduction), so the read
  trackers fill and acceptance stops whether or not
  a mode changes (16 cycles at most outside the mode-change windows). At 16%
  no mode change stops `llc_req` (`perf/mode_stop_carried`).
- The filter pipeline takes fewer ops than one per clock while ops wait for
  it, 0.61 to 0.66 per clock with broadcast traffic and 0.93 to 0.94 in
  filtered mode in the snoop-ratio run. The cause has not been measured.
- Set reservations bound the wait of the read or sweep that holds a set's
  reservation, not of the other reads of that set, which re-enter at each
  release and compete again. In `rfa/random_starve`, where new regions keep
  arriving in a set with one active way, a read waited up to 7,346 cycles on
  seeds 1 to 5 and up to 14,126 on seeds 11 to 25 (seed 16,
  `make run BENCH=rfa T=random_starve S=16`). When all four reservations are
  in use a waiting read takes none, and a holder whose victim has lines has
  no bound while no slot is free.
- `REQ_EN` resets to 1, so a socket that is reset alone accepts reads before
  the other sockets have added it back. The join procedure of the
  specification assumes software holds them off.
- The event counters for lookups, hits, allocations and victims are checked
  exactly only in the directed sequence of `top/counters_exact`, and against
  bounds and sums under random traffic in `top/counters`.
- A receive port unpacks one message per cycle, so a header flit with three
  messages holds the port for three cycles.
- In the last `make model`, run on a heavily loaded machine, `msg_race` and
  `msg_leave` reached the 300 s limit. Run again on their own they passed
  (222 s and 108 s), and every other configuration passed, with all eleven
  counterexample switches (MC-1 to MC-11) found. The models leave parts out
  (`doc/protocol_model.rst`). Set reservations are in neither model, no
  pipeline run holds two trackers, snoops and victims with two-line regions
  at once, drain is checked in `msg_epoch` and in every pipeline run but
  `pipe_snoop`, and rejoin only in the lone-reset run.
- Three of the thirty planted faults cannot change the bridge's behaviour
  and are proved equivalent by `make mutant_proofs`, which runs outside CI
  because it takes about 15 minutes (`doc/mutants.rst`). The other 27 are
  caught by `make mutants`. The catch of row 19 by `top/pinned_set_snoop`
  depends on the stale way of every tracker being way 0 after reset, and
  `top/search_backpressure` (row 20) forces a ready inside the design and
  allows one idle cycle taken from the design rather than the specification.
- Under Verilator `top/search_backpressure` fails on a checker assertion of
  the snoop responder (`a_wbq_hold`), while it passes under the team
  simulator. The test forces a ready inside the design, and the two
  simulators apply the force differently. This was not analyzed further.
- The random tests do not reach some races that only directed tests cover
  (a snoop held at the LLC port, two ops of one set in consecutive cycles, a
  slot release waking a parked read), and outside `rfa/random_ways` and
  `rfa/random_starve` they rarely take a set reservation.
