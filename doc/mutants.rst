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
16 (``draw.sh 3 20261220``). Row 24 (the request op channel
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

``make mutants`` runs every row whose fault is caught against its test. A
fault counts as caught when the test reports FAIL or an assertion fires. A
build error or a wall-clock time-out is not a catch.

Survivors
---------

Six faults survive the tests as they stand. Each is either a gap in the
tests, listed here and in the known issues of the README, or equivalent.

.. list-table:: Surviving faults
   :header-rows: 1
   :widths: 6 8 40 46

   * - Id
     - Unit
     - Fault
     - Assessment
   * - 6
     - aeg_rqt
     - A one-hot decode is built two bits wider before truncation
     - Equivalent by inspection (the extra bits are zero and are cut off). No
       equivalence proof has been run to the end yet.
   * - 7
     - aeg_lnk
     - The link error code is all ones while no error is reported
     - Equivalent at the top by inspection (the code is read only with its
       valid). Not proved.
   * - 8
     - aeg_lnk
     - The error source taken is all ones while no error is pending
     - Gap. ``top/link_errors`` injects errors far apart, and
       ``top/link_errors_ports`` (errors on two ports in consecutive cycles,
       seeds 1 and 2) does not catch it either.
   * - 19
     - aeg_rqt
     - A new read tracker counts as looked up before its lookup
     - Gap. From the tracker code, it should cause extra replays and keep
       presence bits longer. ``top/snoop_then_read`` (seeds 1 and 2), which
       checks the replays of reads around a snoop, does not catch it.
   * - 20
     - aeg_snp
     - A writeback search that finds its port busy is never parked
     - Gap. The search port is never busy in the tests, ``top/unexpected``
       seed 1 included.
   * - 22
     - aeg_hom
     - A memory write of writeback tracker 48 also marks read tracker 48
     - Equivalent by inspection (read trackers are 0 to 47, so the write is
       out of range and changes nothing). Not proved.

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
