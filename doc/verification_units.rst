Aegirine-SF unit testbenches
============================

The filter pipeline and the home serializer have testbenches of their own, in
addition to the top-level testbench. Each one instantiates its unit with the
connections of ``aeg_top`` and plays every neighbour with bus-functional models.
Its reference model is written from the interface specification and never
reads the design. Both benches draw every random choice from one xorshift
generator seeded from ``+seed``, start from a random initial state
(``+verilator+rand+reset+2``) and end a hung test with a cycle watchdog.

Every test prints one final line, ``PASS <test> seed=<n> ...`` or
``FAIL <test> seed=<n> ...``, and a failing test exits through ``$fatal``. A
check that found nothing to check fails the test. On failure the first five
messages of each kind of error are printed with their cycle, followed by a
count per kind.

Build and run
-------------

Each bench is compiled with the design file lists and its own list::

   verilator --binary --timing --assert -O2 -x-assign unique -x-initial unique \
     -Irtl/include -f rtl/macros.f -f rtl/aeg.f -f rtl/sva.f \
     -f dv/unit/rfa/rfa.f --top-module tb_rfa -Mdir build/unit/rfa -o tb
   build/unit/rfa/tb +test=random +seed=1 +verilator+rand+reset+2

The home bench is built the same way from ``dv/unit/hom/hom.f`` with
``--top-module tb_hom``.

Filter pipeline bench
---------------------

``tb_rfa`` instantiates ``aeg_rfa`` and ``aeg_rse`` connected as in
``aeg_top``. The bench drives the five op channels, the mode inputs and the
socket number, and stands in for ``aeg_rqt`` and ``aeg_biv``.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/unit/rfa/rfa_model.sv``
     - Filter model (every entry of every bank), set reservations, sharer and
       socket-mask conversion, snoop set and probe merge rules
   * - ``dv/unit/rfa/rfa_macro_spy.sv``
     - Checker bound into every filter macro that records its writes
   * - ``dv/unit/rfa/tb_rfa.sv``
     - Channel drivers, tracker and slot models, result checks
   * - ``dv/unit/rfa/rfa_tests.svh``
     - Tests
   * - ``dv/unit/rfa/rfa.f``
     - File list

Stimulus
~~~~~~~~

Each op channel has a queue of op records and presents them with random idle
cycles, holding valid and the record until ready. An op on ``rqt_req_op`` can
be killed with ``rqt_cancel_p1`` in the cycle after its acceptance.

The tracker model records a read tracker from every read result that hit or
allocated, with its line, its way and whether it allocated or found the entry
Unknown, and retires it after a random time with a pulse on ``rqt_wake_*``.
In ``random_starve`` a tracker that allocated or found Unknown first sends a
merge and retires at its result, as the requester does. The slot model takes every victim reported on the
result bus into the named slot and frees it after a random time with a pulse
on ``biv_slot_freed``. The P2 searches are answered from the registered state of
these two models together with the result on the bus in the same cycle, which
carries the op that left P3 one cycle earlier. ``rqt_learn_mask_p2`` leaves
out the op on the bus, which the filter must add itself, and the model adds
it to the learn mask of the op two behind. ``biv_free_mask`` is the
registered set of free slots.

In the random tests a read that gets Retry or park re-enters on ``rqt_rpl``
with the same record, as the requester does: at once when its result has the
wake flag, otherwise at a retirement in its set (not for a park), at a slot
release, at a reservation wake that names its tracker, or after 128 to 256
cycles. Waiting reads are dropped at the end of
the traffic, except in ``random_starve``, which gives every outstanding read
its own id and waits for all of them to be served.

Checks
~~~~~~

Results are checked in the order in which ops were accepted. For every op the
model predicts the fields below from its own filter contents, the mode that the
op sampled in its acceptance cycle, the P2 answers that the bench gave and the
free slots that the bench showed in P3. The model then applies the op.

.. list-table:: Result checks
   :header-rows: 1

   * - Check
     - Rule
   * - Timing
     - The result of an op accepted in cycle t is valid in cycle t+4, and no
       other cycle has a result. A cancelled op has none.
   * - Acceptance
     - At most one op per cycle, none before ``rfa_init_done``, never two ops
       of one bank and set in consecutive cycles. A channel other than
       ``rqt_mrg`` and ``biv_swp`` waits no more than 16 cycles, and
       ``biv_swp`` no more than 24, not counting the cycles of a resolution
       hold. No op is accepted in a cycle that the model holds.
   * - Own fields
     - Type, id, address, socket, epoch and filter enable of the op
   * - Hit and way
     - Hit when a valid entry holds the tag, and the way of that entry
   * - State before
     - Region state and sharer mask before the op, Invalid and none on a miss
   * - Snoop set
     - For reads that hit or allocate, from the snoop set table
   * - Replacement
     - A miss takes an active unpinned way, an Invalid one if any, else one
       with the fewest presence bits. The tie-break is not predicted. A victim
       with presence bits moves into a free slot with its region and
       presence. Retry only when no way qualifies or a victim with presence
       bits finds no free slot.
   * - Slot park
     - A read to a region held by a slot gets ``park_slot`` and changes
       nothing
   * - Set reservations
     - A read of a set reserved for another tracker, for the sweep, or whose
       reservation is pending gets Retry, no hit and no victim, and changes
       nothing. The model takes, releases, passes on and resolves
       reservations and keeps the waiter records by the rules of the
       specification (Filter entries, Passing on), with the records and
       reservations of three cycles before for the picks. A read's refusal
       is taken from the reservations as they stood before the resolution
       made in its P2 cycle, and a slot reservation refuses misses only. Free slots kept for a waiting holder count as
       not free for every other op
   * - Resolution bound
     - In every cycle, no resolution has been due for more than 30 cycles
       and no hold has lasted more than 15. The model counts, for every
       reservation, the cycles in which its resolution is due and not made,
       and predicts the hold while a reservation that is still due has
       counted 16
   * - Learning wait
     - A read in filtered mode that hits an Unknown entry whose way is in the
       learn mask gets Retry, no hit and no victim, changes nothing and takes
       no reservation
   * - Release wake
     - ``rfa_rsv_wake_*`` pulses with the bank and set in the result cycle of
       every op that releases a reservation and in the cycle after every
       resolution, and in no other cycle, with ``rfa_rsv_wake_rd`` and
       ``rfa_rsv_wake_id`` naming the read tracker that then holds it
   * - Snoops
     - ``line_pres`` and ``region_pres``, sharer recording, Private to Shared
       and the SnpInv presence rule with ``rqt_line_busy_p2``
   * - Wake
     - Set when a retirement or a reservation release of the op's set, or any
       slot release, happened in the cycles from P0 to P3 of the op
   * - Sweeps
     - Departure clears the sharer bit. Way and flush sweeps evict, drop or
       report pinned entries.

The bench checks that no channel is ready and no result is valid while the
unit is in reset, that ``rfa_init_done`` rises 256 to 260 cycles after reset,
and that no channel is ready before it. At the end
of every test, once the write buffers have drained, every row of every bank is
rebuilt from the writes seen at the macro ports and compared with the model.
The starvation tests first wait for every tracker to retire, because their
trackers send merges until then.

Tests
~~~~~

.. list-table:: Filter pipeline tests
   :header-rows: 1

   * - Test
     - Contents
   * - ``init``
     - Ops offered during the walk, a reset under random traffic, and the walk
       again
   * - ``hit``
     - Miss and allocation, hit on a second line, eviction, snoops to present
       and absent lines
   * - ``miss_alloc``
     - Eight regions in one set, replacement of the region with the fewest
       lines, a region with no lines dropped
   * - ``snoop_sets``
     - Snoop set in Unknown, Shared (masked by members) and Private, on a miss
       and in broadcast mode
   * - ``snoop_private``
     - A snoop turns Private into Shared and records its requester
   * - ``snpinv``
     - SnpInv with and without a busy line, region present through a tracker
   * - ``evict``
     - Evictions clear presence in the entry and in a slot
   * - ``slot_park``
     - Reads to a slot-held region park until the slot frees
   * - ``merge``
     - Probe merges: present, absent, observed, and the transitions to Shared
       and Private
   * - ``way_mask``
     - Allocation inside a reduced way mask, Retry when its ways are pinned
   * - ``pinned_retry``
     - Retry with every way pinned, and with every slot busy
   * - ``wake``
     - A retirement and a slot release while a read is in flight
   * - ``same_set``
     - Ops of one set offered together, a miss two ops behind a hit, a snoop
       and a SnpInv directly behind a miss
   * - ``sweep``
     - Departure, way-mask and flush sweeps, with a pinned entry
   * - ``tie_break``
     - Sixteen replacements in a set whose eight ways all hold regions with no
       lines, and twelve in a set where two regions with one line tie below
       the rest. The rotating tie-break is only required to move, so each
       series must pick more than one way (both ways in the second). The
       order of the picks is printed.
   * - ``random``
     - 100,000 cycles of every op type over four sets with random pins, slots
       and cancels
   * - ``random_busy``
     - Every channel always valid, for the starvation guard
   * - ``random_modes``
     - Random changes of filter enable, members and epoch under traffic
   * - ``random_ways``
     - Random changes of the active way mask under traffic, with no sweep
   * - ``reserve``
     - A read refused for the only active way reserves the set. Hits from
       other trackers on both read channels are refused while snoops, merges
       and evictions go on, the holder is served once the pin retires, and
       the reservation passes to the refused reads in the order of their
       first refusal, each later one refused until its turn. A fifth waiting
       set takes no reservation and gets the first one released with no
       waiter of its own set
   * - ``reserve_sweep``
     - A way sweep that meets a pinned entry reserves the set, reads are
       refused until the revisit removes the entry, and the reservation then
       passes to the refused reads in order
   * - ``learn_wait``
     - Reads of an entry allocated or found Unknown by an outstanding tracker
       wait, also two cycles behind the learning read, while another region
       of the set allocates and snoops go on. Broadcast mode, a retirement and
       a merge to Shared end the wait
   * - ``rsv_wake``
     - A holder's allocation releases its reservation with one wake of the
       set, and a read two cycles behind it gets Retry with the wake flag.
       The reservation passes to the first refused read, then to the read
       in flight
   * - ``rsv_pass_sweep``
     - A way sweep that meets a pinned entry while a read holds the set
       becomes a waiter, holds the set after that read ahead of a later read,
       and passes it on once its revisit evicts the entry
   * - ``rsv_slot``
     - With every slot busy, a holder whose victim has presence bits waits
       for a slot. The first slot freed is kept from the victim of another
       set and goes to the holder, and the other read takes the next one
   * - ``random_starve``
     - Hot regions of one set read by many trackers that live 100 to 400
       cycles, with reads of new regions of the set, first with one active
       way and then with eight, then a way sweep of a hot region in a removed
       way. Every hold must end within 1,400 cycles, the sweep must finish,
       and every read must be served once the traffic stops. Every read that
       waited with a record must be served within the waiting bound of the
       specification, (n + 2) H, from the number n of records ahead of it
       and the figures that the bench gave the design: L the longest tracker
       life, B the longest slot life, T the longest time from a wait to the
       next acceptance of the read, and V the longest interval between sweep
       visits, plus 31 cycles for a resolution and its wake. T is measured
       in cycles, held ones included. The figures,
       the wait closest to its bound, the longest hold and wait, the longest
       wait of a resolution and the number of held cycles are printed. Seeds
       1 to 25 run
   * - ``random_slots``
     - Reads of eight regions in each of eight sets by trackers that live 20
       to 40 cycles, with every way active and slots held for up to 600
       cycles, so the four slots are often all busy and many reads are short
       of one. Every read, with or without a record, must be served within
       the waiting bound of ``random_starve``, with no records ahead when it
       had none. The slots must be all busy in at least a quarter of the
       cycles and some read must be short of a slot. Seeds 1 to 3 run
   * - ``starve_resolve``
     - Two directed cases come first, in broadcast mode with one active
       way, while hits in two other sets keep a read in P3 in every cycle
       and so keep the resolution off until the hold. In the first, a read
       of a pinned set takes no reservation because a refused read made a
       record in the cycle before, so a free reservation is due for its
       record. The read re-enters just before the hold and allocates, the
       hold must end with no resolution, and the next op must be taken. In
       the second, two holders are released one cycle apart behind an older
       waiter of a set without a reservation, so both reservations are
       pending together. The hold must last past the first resolution, and
       the second must be made within 30 cycles of becoming due. Then eight
       sets with one active way each are kept pinned by hot reads of
       trackers that live 20 to 120 cycles, with reads of new regions. While
       the model has a resolution due, the bench adds reads from free
       trackers to the other reserved sets, each refused and recorded, so
       the records change in nearly every cycle. A resolution must wait past
       16 cycles at least once, some channel must wait through held cycles,
       and every wait must keep its bound. The longest resolution wait, the
       longest hold, the holds kept past a resolution or ended without one,
       and the most held cycles in one channel wait are printed. Seeds 1 to
       6 run

Home serializer bench
---------------------

``tb_hom`` instantiates ``aeg_hom`` alone with the ports of its instance in
``aeg_top``. The bench plays the request queue heads of four source sockets,
the snooped sockets, the requesters and memory.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/unit/hom/hom_model.sv``
     - Request record, message packing, granted state and present vector
   * - ``dv/unit/hom/tb_hom.sv``
     - Queue heads, snooped sockets, requesters, memory, checks
   * - ``dv/unit/hom/hom_tests.svh``
     - Tests
   * - ``dv/unit/hom/hom.f``
     - File list

Stimulus
~~~~~~~~

A source never has two requests of one line in flight, as the LLC port rules
require. Each read carries a random snoop set without its own socket and
decides in advance how every snooped socket answers, with at most one dirty
answer (SnpData, M). Snoop responses, CompAck and WbData return on ``lnk_hom``
after random delays and in any order. CompData and WbGo are accepted with
random backpressure, and each snoop channel with random backpressure of its
own, which some tests hold low on one or two channels for hundreds of cycles.
Memory answers out of order after a random latency and can refuse writes at
the port, hold their acknowledges, hold read answers, or answer in the cycle
after it takes a request.

In the tests with stray messages, ``lnk_hom`` also carries messages that no
tracker or entry waits for, with random address, state, flag and data. Each
is one of five kinds: a SnpRsp or SnpData for a writeback tracker, a SnpRsp
or SnpData for a read tracker that holds its line from a socket outside its
snoop set or one that has already answered, a CompAck for a blocked-line
entry that is not waiting for one, a WbData for a read tracker, and a
WbData for a writeback tracker whose data has arrived and whose write is not
yet acknowledged. The bench knows the tracker numbers only from the snoops,
CompData and WbGo it has seen, so it chooses strays only where the
specification leaves no doubt, and holds ``lnk_hom_rsp_ready`` low in the
cycle a stray is delivered, so that no CompData or WbGo changes what the home
waits for in that cycle.

Checks
~~~~~~

.. list-table:: Home checks
   :header-rows: 1

   * - Check
     - Rule
   * - Serialization
     - One ``hom_ser_valid`` per read with its address, opcode, socket,
       tracker and snoop set. A read or WbGo takes a line only after the
       previous owner has been released, and waiters are served in arrival
       order.
   * - Release
     - A read is released after CompAck and the acknowledge of its dirty
       write, a writeback after WbData and its write acknowledge
   * - Snoops
     - Only after serialization, exactly the sockets of the set, one each,
       on the channel of that socket, SnpShared for RdShared and SnpInv for
       RdOwn. None on a channel whose ready was held low. Where a bound is
       set, every copy to a channel that is not held leaves within that
       many cycles of serialization.
   * - Completion
     - After every snoop response and the memory read. Granted state per
       the granted state table, present vector, and data equal to the dirty
       data, or the line's last written value
   * - Memory
     - One kept read per read request while it owns the line, with the tag
       given by ``hom_ser_tag``. At most one more read per request, first
       presented in the cycle after the request arrived while it did not
       own its line, with the same tag. One write with the dirty
       data or the WbData, none for a clean read or a cancelled WbData. No
       tag reused while outstanding, and no stale line handed on.
   * - Pools
     - At most 48 reads before CompData, 16 writebacks before WbGo and 64
       completed reads waiting for CompAck
   * - Error reports
     - One ``hom_err_valid`` pulse per stray message, within four cycles and
       in delivery order, with code UNEXPECTED and the info built from the
       stray's address, opcode and source socket. No report in any other
       cycle. A stray changes nothing that the other checks see.
   * - Reset and initialization
     - No ready and no valid in reset or before ``rfa_init_done``

Tests
~~~~~

.. list-table:: Home serializer tests
   :header-rows: 1

   * - Test
     - Contents
   * - ``read_flow``
     - Reads with no snoop, clean snoops, a shared answer and RdOwn
   * - ``dirty_snoop``
     - Dirty answers for RdShared and RdOwn, then readers of those lines
   * - ``wb_flow``
     - Writebacks, one cancelled, then readers of those lines
   * - ``line_conflict``
     - Four sources on one line, with writebacks and dirty answers
   * - ``arrival_rd_rd``, ``arrival_rd_wb``, ``arrival_wb_rd``
     - Two requests of one line from two sockets, read then read, read then
       WbReq, or WbReq then read, put at their queue heads 0, 1 and 2 cycles
       apart on an idle home, 12 pairs at each spacing with varied sources,
       opcodes, dirty answers and cancelled WbData, then a read of the line.
       The requests must be taken exactly that many cycles apart (two reads
       offered together one cycle apart), own the line in the order they
       were taken, a read ahead of a WbReq taken with it, and hand the line
       over twice.
   * - ``mem_write_stall``
     - Write acknowledges held while clean reads reuse the trackers, then
       writes refused at the port
   * - ``pool``
     - Snoop answers held until the 48 read trackers are busy, then
       writebacks that must be taken and granted
   * - ``blt_full``
     - CompAck held until 64 completed lines are blocked, then released
   * - ``early_discard``
     - Reads, one at a time with the memory port idle, of lines whose
       holders wait for dirty snoop answers, for write acknowledges, or are
       writebacks. Every such read must read memory early and complete with
       the holder's data. Where the holder waits for snoop answers, the
       early read returns the line's old value. One group also has its
       early answers held until the readers own their lines and have taken
       dirty snoop answers, and one has memory answer in the cycle after
       each early read.
   * - ``snoop_stall``
     - Three rounds of 36 reads, 27 of them snooping three sockets and 9
       snooping two, while one channel is held for 1,500 cycles: a remote
       socket and the home's own socket with the other channels always
       ready (bound 64 cycles), then a remote socket with the others ready
       in 60% of cycles (bound 400). Reads that name the held socket must
       have sent every other copy and wait, the others must complete, and
       each of the 297 copies is sent exactly once.
   * - ``random``
     - 20,000 cycles of mixed traffic
   * - ``random_conflict``
     - Most requests on four lines, many dirty answers
   * - ``random_stall``
     - Heavy backpressure and periods of refused writes
   * - ``random_snoop_stall``
     - Mixed traffic while one or two snoop channels at a time are held
       for 100 to 500 cycles
   * - ``reset``
     - Reset under traffic, then requests waiting at the queue heads when
       initialization ends, then traffic again
   * - ``unexpected``
     - 6,000 cycles of mixed traffic with a stray message offered in 20% of
       the idle cycles of ``lnk_hom`` and periods of held write
       acknowledges. Every stray kind must occur.
   * - ``random_unexpected``
     - The same over 20,000 cycles with strays in 3% of the idle cycles
