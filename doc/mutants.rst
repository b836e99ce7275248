Mutants
=======

Thirty one-line faults are planted in copies of the RTL to measure whether the
tests would notice a real slip. The faults are deliberate test bugs. Each is
applied to a copy of the tree by ``dv/mutants/run.sh`` and never through a
switch in the design.

``dv/mutants/draw.sh`` drew the lines once with ``shuf`` over the units'
RTL files (checkers, wrappers and declarations excluded), half of them from
control lines (valid, ready, state, busy, credit, conditions) and half from the
rest, and picked each fault from a fixed list of operators (``==`` and ``!=``
swapped, ``&&`` and ``||`` swapped, ``&`` and ``|`` swapped, ``+ 1`` and
``- 1`` swapped, a constant bit inverted, ``<`` made ``<=``, ``>`` made
``>=``, a negation dropped, an inversion added). The table
``dv/mutants/mutants.tsv`` holds the unit, file, line, kind, old text, new
text, the test that catches the fault and what is expected of it. A row leaves
the table only if it does not build or its line is gone, and later draws only
add rows. The runner finds each line by its text, nearest to the recorded
number, so edits elsewhere in a file do not move a fault.

Rows 9 and 27 left the table when a timing change removed their lines, and
rows 31 and 32 were drawn to replace them. Row 16 (the requester's request
register leaving reset valid) left the table when the single request register
was replaced by one request head per home and class, which removed its line.
Rows 2 and 14 (the receive side's routing of home and requester messages) left
the table when the receive side was rewritten to unpack one message per cycle,
which removed their lines. Rows 33 to 35 were drawn to replace rows 2, 14 and
16 (``draw.sh 3 20261220``). Row 19 (a new read tracker counts as looked up
before its lookup) left the table when the requester's allocation was moved
to the end of the tracker's register block, which rewrote its line. Row 24 (the request op channel
leaving reset valid) survived until the requester's checker gained the rule
that a lookup op is offered only for a tracker that waits for it, and
``top/latency`` now catches it. Row 18 (the ``llc_wb`` holding register never
filled) was caught by ``top/random_4s`` seed 1 and then by ``top/random_2s``
seed 1, and after the later changes of timing no random test catches it.
``top/wb_meets_binv`` now catches it by making WbDirty acceptances meet dirty
BackInv responses on purpose.

Row 5 (the line search at acceptance matching every other tracker) survived
until the throughput measurement was built, and ``perf/throughput`` now catches
it, because every request then waits for all older ones.

When the home serializer was split into modules, the lines of rows 11 and 26
moved unchanged into the arrival module (``aeg_hom_arv``), and their file and
line were updated. No row lost its line in that split.

Rows 13 and 31 (the blocked-line table's writeback tail and its free-entry
pick) left the table when the home began to take its table entries one cycle
after arrival, which rewrote both lines. Rows 37 and 38 were drawn to replace
them (``draw.sh 2 20261221``). Row 37 (a set reservation matched on every
other set) is caught by ``rfa/reserve``, and row 38 (the serialized
requester socket accumulated from all ones) by ``hom/random``.

``make mutants`` runs every row whose fault is caught against its test. A
fault counts as caught when the test reports FAIL or an assertion fires. A
build error or a wall-clock time-out is not a catch.

Rows 8, 19 and 20 survived until tests were written for them. Row 8 (the
error sources taken are all ones) is caught by ``top/link_errors_same_cycle``.
The faulty line is the clear inside the pick, so whenever a source is
reported every other pending source is taken with it and its error is lost.
That needs two sources pending at once, which the earlier tests never
produced because they injected errors far apart or in consecutive cycles. The
test puts a malformed flit on one port and a credit overflow on the other in
the same cycle and requires both ERR_STATUS bits, with the lower port in
ERR_INFO.

Row 19 (a new read tracker counts as looked up before its lookup) is caught
by ``top/wait_pins_nothing``. The looked-up flag also decides which ways a
tracker pins, so under the fault a tracker that has not looked up pins the way
recorded by its previous read. The test runs with one active way, first gives
every read tracker a read of one set, so each one records that way, and then
keeps a read waiting behind the writeback of its own line, which delays its
lookup. A miss of the set must then take the way at once, because no tracker
that looked up the entry is outstanding. Under the fault the way is pinned and
the miss waits. This no longer rests on the values the trackers hold after
reset. ``top/pinned_set_snoop`` caught the fault only in its first trial, where
every tracker was fresh from reset and pinned way 0, and it keeps its place in
the list for the snoop race it was built for.

Row 20 (a writeback search that finds its port busy is never parked) is
caught by ``top/search_refused``. No earlier test made ``aeg_rqt`` refuse a
search on ``snp_wbq`` from the ports (``search_backpressure`` included, whose
snoops all miss in the writeback search), so no search ever had to wait.
``search_refused`` releases snoops
that hit A's writeback trackers in the same cycles as the local home's WbGo,
so the answers that carry data and the WbData compete for the buffer port and
ready drops. Under the fault the refused search is never issued, its snoop
tracker never answers and the reads behind it get no fill.

Equivalent faults
-----------------

Three faults cannot change what the bridge does and are proved equivalent to
the design. ``make mutant_proofs`` runs the proofs with eqy outside CI. The
rows and the black boxes of each proof are listed in
``dv/mutants/equiv.tsv``. The team's equivalence checker proves a netlist
against RTL and does not read RTL as the candidate, so it cannot run these
proofs (Team tools).

``dv/mutants/equiv.sh`` copies the tree twice, applies the row's line to the
second copy in the same way as ``dv/mutants/run.sh``, and reads both copies
with the same script. The submodules of the proved module are black boxes in
both copies. This is sound because a box is identical in both copies, its
outputs are free inputs of the proof and its inputs are compared like
outputs. Row 7 changes an output of ``aeg_lnk``, so it is proved on
``aeg_top`` with every unit but ``aeg_lnk`` and ``aeg_cfg`` as a black box.

A net that differs by design is left unmatched, so it is compared through the
logic that reads it. For row 7 this is the error code, and its valid is left
unmatched with it, because a cut at the valid alone would let the proof pair a
report with an idle code. Buses that only carry wiring (the flits, data and
messages of ``aeg_lnk``) are each proved as one partition to keep the count
down. Asynchronous resets are converted to synchronous ones in both copies.
Every partition is proved by induction with the SAT solver of Yosys, or by
ABC's PDR engine when that does not finish within 10 s, so the proofs are
unbounded.

On this design every row ended proved. The times below are the wall times
of one run of ``make mutant_proofs`` (5 min 41 s in all) on a shared 8-core
machine. Rows 6 and 22 each had one partition that needed PDR, and row 7
had none. To show that the set-up can fail, row 8, which a test
catches, was proved once with the set-up of row 7 in the same way, and the
proof failed on the partition of ``err_take`` in ``aeg_lnk``.

.. list-table:: Equivalent faults
   :header-rows: 1
   :widths: 6 8 26 36 24

   * - Id
     - Unit
     - Fault
     - Why it is equivalent
     - Proof
   * - 6
     - aeg_rqt
     - A one-hot decode is built two bits wider before truncation
     - The extra bits are zero and are cut off by the width of the result.
     - Proved on ``aeg_rqt``, 1008 partitions, 1 min 24 s
   * - 7
     - aeg_lnk
     - The link error code is all ones while no error is reported
     - ``aeg_cfg`` is the only reader and takes the code only with
       ``lnk_err_valid``.
     - Proved on ``aeg_top``, 939 partitions, 59 s
   * - 22
     - aeg_hom
     - A memory write of writeback tracker 48 also marks read tracker 48
     - Read trackers are 0 to 47, so the write is out of range and changes
       nothing.
     - Proved on ``aeg_hom``, 1169 partitions, 3 min 18 s

Deliberate test bugs
--------------------

``dv/planted/planted.tsv`` holds deliberate test bugs in the same format,
run by ``make planted`` on a copy of the tree. They show that the checks of
the top-level testbench catch the faults the requirements name.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 6 44 50

   * - Id
     - Bug
     - Caught by
   * - 1
     - A read of a Shared region snoops nobody when its line is one of the
       first 16 of the region, so a snoop is suppressed and the damage is
       later overwritten by other stores.
     - top/random_3s seed 1: the snoop-set check at the home's
       serialization point and the fill-value check fail, while the final
       memory comparison passes.
   * - 2
     - The home drops the memory answer of a discarded early read only when
       the answer comes in the cycle that the discard is decided. A later
       answer is kept, so a read that met its line held behind a writeback
       is completed with the line as it was before the write.
     - top/mc12_early_read seed 1: the fill-value check fails from cycle
       2275, after the home's assertion on discarded answers
       (``a_disc_no_fill``) at cycle 2139. The 14 top-level random tests of
       the list fail on it as well.
   * - 3
     - A full set reservation refuses only the reads that miss, as a slot
       reservation does. A read that hits the reserved set is let through
       and is not recorded as a waiter, so it reaches the home ahead of the
       holder or behind a later waiter.
     - top/mc15_rsv_order seed 1: the home order check fails in all eight
       trials, from cycle 2596. No assertion fires. The 14 top-level random
       tests of the list pass on it, while ``rfa/reserve`` and the filter's
       random unit tests fail.
   * - 4
     - The P2 reservation compare reads the registered reservation table and
       misses a reservation taken in P3 by the op one ahead. A read of the
       set that enters P2 in the next cycle is let through. In a region that
       has merged it hits, pins the way and reaches the home ahead of the
       holder. In a region still waiting for its first merge it gets the
       Retry of that wait instead, which makes no waiter record, and reaches
       the home behind a later waiter.
     - top/mc15_race seed 1: the home order check fails in the 12 sets
       whose read c was taken on ``llc_req`` one or two cycles after b, from
       cycle 2596, and passes in the 24 sets spaced 3 to 8 cycles. No
       assertion fires. top/mc15_rsv_order seed 1 passes on it, and
       ``rfa/random`` seeds 1 and 2 fail.
   * - 5
     - A SnpInv keeps the line's presence bit while any read tracker of the
       line that has looked up is allocated, also after its fill was
       accepted. The LLC snoop then takes the line and the bit stays set.
     - top/random_2s seed 1: the filter precision check fails at cycle 5416,
       where a SnpShared of a line that socket 0 gave up to a SnpInv at cycle
       5049 reaches its LLC and is answered I. top/snpinv_after_fill fails
       on it in 20 of its 98 cases.
