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
  region-present bits of snoop responses.
- 96 requester trackers with per-line and per-region CAMs, replay of a request
  that observes a snoop of its region while unsnooped, epoch tags, Retry with
  parking and wake-up.
- Home serializer with 48 read and 16 writeback trackers, per-line blocking,
  a 64-entry blocked-line table, and dirty data always written to memory.
- Snoop responder that answers absent lines without the LLC, and a
  back-invalidation engine with 4 slots of 64 lines for inclusive victims and
  sweeps.
- Link layer with REQ, SNP, RSP and DAT classes, per-class credits for each
  remote socket and 256-bit flits carrying up to three messages.
- APB4 registers with a home map, shadow and active modes applied at an epoch
  boundary, error capture and an interrupt. A C register header is in
  `sw/aeg_regs.h`.

The specification is `doc/interface.rst`. The design review table is in
`doc/design_review.rst`, the protocol models are described in
`doc/protocol_model.rst`, and the testbenches in `doc/verification.rst` and
`doc/verification_units.rst`.

## Building and testing

```
make lint test elab mutants planted
```

This is the command that CI runs. `make lint` runs Verilator `-Wall` and slang
on the design, `make test` runs every test of `dv/tests/tests.txt` on its fixed
seed, `make elab` runs the synthesis lint, and `make mutants` runs the planted
one-line faults of `dv/mutants/mutants.tsv` that the tests catch, and
`make planted` the deliberate test bugs (`doc/mutants.rst`). `make model` runs the protocol
models and `make synth` the full-size synthesis, both outside CI. `make test SIM=verilator`
runs the tests under Verilator instead of the team simulator. The team's
tools, and which step each one runs, are listed in `tools/README.rst`.

## Measured results

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Local Private miss, `llc_req` handshake to `mem_req` valid | at most 6 cycles | 6 cycles | `make latency` |
| Lookups per clock, 70% requests and 30% snoops, four sockets | at least 0.85 | 0.947 | `make throughput` |
| Filtered snoops as a share of broadcast snoops, packet workload | at most 15% | missed, 16.1% | `make snoop_ratio` |
| Longest acceptance stop at a mode change | at most 32 cycles | missed, 117 cycles | `make mode_stop` |
| Clock, ASAP7 slow corner | 600 MHz (1,667 ps) | missed, worst setup slack -230.9 ps after synthesis (493,664 cells); the synthesis tool's layout estimate meets it with 10 ps to spare | `make synth` |

## Known issues

- Timing: `make synth` misses the 600 MHz clock at the slow corner after two
  rounds of fixes. The best figure is a worst setup slack of -230.9 ps (total
  -93,225 ps) with ideal clocks and fan-out wire loads, down from -887 ps. The
  failing paths per unit are: `aeg_rqt` -230.9 ps (tracker state through the
  fill arbiter to the fill tracker number), `aeg_hom` -166.7 ps (the 48-entry
  round-robin snoop arbiter, a linear chain), `aeg_lnk` -135.6 ps (transmit
  class choice into the credit counters) and `aeg_snp` -15.4 ps (the late
  `lnk_snp_rsp_ready` into the response register load). The other units meet
  the clock.
- The protocol models do not finish within the five-minute limit, so
  `make model` fails and proves nothing yet. Two counterexamples are
  confirmed (`doc/protocol_model.rst`).
- The snoop-ratio target is missed: filtered mode sends 16.1% of the
  broadcast snoops. The 256 KB rings are still being read for the first time
  after the 20,000-request warmup, and every read of a new region before the
  merge of its first read snoops all three other sockets.
- The mode-change target is missed: a filter enable and the way-mask
  reduction that follows it stop `llc_req` for up to 117 cycles, while every
  read tracker is busy with the load of the broadcast epoch. With requests
  offered in 25% of cycles instead of 40%, no change stops it.
- The measurement bench (`dv/perf`) has been run only in the team simulator
  (Verilator's front end accepts it), and `make snoop_ratio` takes about 5
  minutes of simulator time.
- The event counters are not built, so the counter region answers with
  PSLVERR. The test `top/regs` fails on this and is kept in the list as a
  known failure.
- Leave and join, four-socket mode changes and the lone reset of one socket
  have no top-level test yet. Filter enable and disable, way-mask changes and
  link errors are tested with two and three sockets.
- The top-level testbench passes Verilator's front end, but its full C++
  build of the final sources did not finish within 25 minutes on four jobs,
  so it has not been run under Verilator to the end. Earlier sources built in
  5 to 13 minutes and ran. `make test` uses the team simulator.
- Set reservations (review case SR-4) bound the wait of the read or sweep
  that holds a set's reservation, not of the other reads of that set. In
  `rfa/random_starve`, where new regions keep arriving in a set with one
  active way, a read waited up to 9,417 cycles before it was served (seeds 1
  to 5, `make run BENCH=rfa T=random_starve`). The reservation has no
  top-level test yet.
- A response for a tracker that is not waiting for it is dropped by the home
  and the requester without setting `ERR_STATUS.UNEXPECTED`, because neither
  unit reports errors yet.
- A leaving socket reports Departed without waiting for outstanding LLC
  snoops and BackInvs, which the specification requires.
- The requester's request channel is one queue for every home, so a request
  to a home without credits holds back requests to other homes.
- Eight of the thirty planted faults survive the tests (`doc/mutants.rst`),
  which shows gaps in the tests.
