Protocol models
===============

The region protocol and the filter pipeline are model-checked with rumur. Two Murphi models are
kept in ``dv/model``. ``aeg_msg.m`` holds the protocol as messages between sockets, and
``aeg_pipe.m`` holds one filter bank cycle by cycle. A full search of either model with all of
its traffic does not finish within the 300 s limit, so each model is run in configurations that
each offer part of the traffic, and every configuration is searched in full.

``make model`` runs every configuration and every counterexample switch through
``dv/model/run.sh``, one run after the other. It fails at once when the ``rumur`` command (Debian
package ``rumur``) is missing. Each run sets the model's constants in a copy, is translated for
three threads (``MODEL_THREADS``), compiled with ``cc -O2 -mcx16``, checked with the stuttering
deadlock check and stopped after 300 s (``MODEL_TIME_LIMIT``). The script prints the states and
seconds of every run and fails on any error in a configuration, on a switch run that does not end
with its named error, on a run that reaches the time limit and on any result it cannot parse.
Names given after the build folder select single runs. The target is not part of CI.

Message model
-------------

The message model has three sockets and two regions of two lines each. Region 0 is homed at
socket 0 and region 1 at socket 1. Socket 2 homes no memory and is the socket that leaves, is
reset alone and joins again. Data values are 0 and 1, and every store toggles the line's value
and the global record of the last write.

Each socket contains the following.

.. list-table::
   :header-rows: 1

   * - part
     - contents
   * - LLC
     - MESI state and value per line, a snoop queue and a response list for ``llc_snp``
   * - filter
     - one set of one way (tag, region state, two presence bits, sharer vector)
   * - back-invalidation
     - one slot (tag, presence bits, BackInv progress per line)
   * - requester
     - one read tracker and one writeback tracker, shared by WbDirty and BackInv data
   * - snoop responder
     - one snoop tracker per line
   * - home
     - per line a blocked-line record with the serving tracker, per source one read and one
       writeback request, memory
   * - modes
     - filter enable, member mask, leave phase, REQ credits per home

Messages travel on one in-order queue per source, destination and class (REQ, SNP, RSP, DAT).
A filter op is one atomic step. Every receive rule checks that the state expects the message,
and any other message is an error.

Line 0 of region 0 is called Y and line 1 of region 0 is called Z below. Only Y is ever
stored. The constant ``CONFIG`` selects the traffic and ``READS`` bounds the read trackers busy
in the whole system at a time.

.. list-table:: Message model configurations
   :header-rows: 1

   * - run
     - reads in flight
     - traffic
     - flows
   * - ``msg_one``
     - 1
     - Y read, owned and stored by sockets 1 and 2, Z read by sockets 0 and 2
     - writebacks
   * - ``msg_race``
     - 2
     - Y owned and stored by sockets 1 and 2, Z read by socket 0
     - writebacks, replay
   * - ``msg_backinv``
     - 1
     - Y read, owned and stored by sockets 1 and 2, line 0 of region 1 read by socket 1
     - writebacks, back-invalidation
   * - ``msg_leave``
     - 1
     - Y read, owned and stored by socket 1, Z and line 0 of region 1 read by socket 2
     - writebacks, back-invalidation, leave, lone reset and join of socket 2
   * - ``msg_epoch``
     - 1
     - Y read, owned and stored by sockets 1 and 2
     - writebacks, filter enable switched by socket 1
   * - ``msg_memory``
     - 1
     - Y read, owned and stored by sockets 1 and 2
     - writebacks, memory port with the early read

The memory port is modeled only where the constant ``MEMORY_PORT`` is set, in ``msg_memory`` and
its switch runs. Elsewhere a home reads memory in the step that serializes a read and a write
completes in the step that issues it. With the port, every home read tracker and writeback
tracker has a memory tag with one request outstanding, and memory answers the requests of
different tags in any order. A read returns either the value its line had when the read was
sent or the value it has when the answer is given, which covers a read that meets a write of
its line. A write is applied and acknowledged in one step. A read that arrives while its
tracker's tag is free may be sent to memory at once (the early read). When the line is free at
arrival, that is, no request for it is being served or waits at the home, the read is
serialized in the same step and keeps the early read. Otherwise the early read is discarded,
and the read is sent again with the same tag once the line is the tracker's and the discarded
read has been answered. Dirty data from a snoop response replaces the memory data, a read
answer that comes after it is dropped, and the memory write of the dirty data uses the read
tracker's tag, so it is sent after that answer. The line is released at CompAck once that
write has been acknowledged, and a writeback releases the line and its tracker at the
acknowledge of its WbData write. The home completes a read when every snoop response has
arrived and it holds either dirty data or the memory answer.

The liveness properties (drain and rejoin) are switched on by the constant ``PROGRESS``. Rumur
proves them in a pass after the search, which is affordable only for small state spaces. In
``msg_one`` with the filter switch still included that pass had proved fewer than 1% of about
906,000 states after 100 s on one thread, following a search of about 930,000 states. They are
therefore on only in ``msg_epoch`` and ``msg_memory`` (drain) and in the ``PEER_ANSWERS_INIT`` run
(drain and rejoin), whose fault shows only as a socket that can never join again. Deadlock is
still checked in every run by the stuttering check.

Pipeline model
--------------

The pipeline model is one bank with one set. The constants ``WAYS``, ``REGIONS`` and ``LINES``
size the set and the regions, and a configuration with more regions than ways needs a victim
for every new region. It has up to three read trackers, one back-invalidation slot, a write buffer
of four rows and one remote socket that snoops. The ``clock`` rule is one clock. It offers P0 a
read or a probe merge of a tracker, an EvictClean of a line in the LLC, a snoop, or nothing.
Fills, retirements and the release of the slot are rules of their own that fire between clocks,
and each is compared with the ops in P0 to P3 as it fires. In runs that check drain, a
``stop traffic`` rule may fire in any state and blocks new reads, evictions and snoops until every
tracker is free. Without it, new traffic could free a read that nothing else would wake, and
the drain check would pass.

A read whose tracker is marked drops its fill and is sent again with every remote socket in its
snoop set. Otherwise the fill installs the line and records the region-present bit of each
snooped socket, which is 1 when that socket holds a line of the region at the fill. A tracker
that found the entry Unknown, allocated it or snooped any socket then issues a probe merge, and
a tracker retires at the result of its last merge. The merge applies the rule of the
specification with the snoops that the tracker observed on the result bus before the merge was
accepted. Snoops whose result comes later, up to the merge's own P3, are collected and set
present by a second merge, and every read of the region adds them to its snoop set until that
merge's P3. The remote socket never drops a line, so a socket that has once been snooped stays
a holder of the region.

A read that hits an Unknown entry waits while another tracker that found that entry Unknown or
allocated it has not retired. P2 takes a learn mask of such ways from the trackers next to the
pin mask, and in P3 the read gets Retry with no hit, no presence bit and no allocation. It parks
unless a retirement in its set or a slot release happened while it was in P0 to P3, and it is
woken by the next retirement in its set or slot release.

Set reservations are modeled where the constant ``RESERVING`` is set, with one reservation for the
one set and a record list of waiting trackers in arrival order. P2 reads the reservation, and in
P3 a read of another tracker of the reserved set, or any read while the reservation is pending,
gets Retry, becomes a waiter unless it is one already, and parks. A read that finds every way
pinned takes the free reservation when there is no waiter, and otherwise becomes a waiter. A read
that hits or allocates stops being a waiter, and the holder's read releases the reservation. The
release passes it to the oldest waiter of two cycles before when that waiter still waits, and
leaves it pending otherwise. A pending reservation, or a free one while waiters exist, is resolved
in a cycle in which neither P3 nor the P3 of the cycle before changed a waiter or the reservation
and P2 is empty, because every op is of the one set. It passes to the oldest waiter or, with none,
frees. A pass or resolution wakes the new holder in the next cycle when it is parked. An op of the
new holder in P0 or P1 reads the new holder in its P2, and the same-set stall keeps every other op
of the set out of P2 and P3 in that cycle. A retirement still wakes every parked read of the set,
the waiters included, and they are refused again while another tracker holds the set. Sweeps and
the slot wait of a holder are left out.

.. list-table:: Pipeline model configurations
   :header-rows: 1

   * - run
     - read trackers
     - ways, regions, lines per region
     - snoops
     - drain checked
   * - ``pipe_reads``
     - 2
     - 2, 3, 1
     - none
     - yes
   * - ``pipe_snoop``
     - 1
     - 2, 3, 1
     - from the remote socket, one in P0 to P3 at a time
     - no
   * - ``pipe_learn``
     - 2
     - 1, 2, 2
     - none
     - yes
   * - ``pipe_learn_ways``
     - 2
     - 2, 2, 2
     - none
     - yes
   * - ``pipe_race``
     - 2
     - 1, 1, 2
     - as in ``pipe_snoop``
     - yes
   * - ``pipe_race_victim``
     - 2
     - 1, 2, 1
     - as in ``pipe_snoop``
     - yes
   * - ``pipe_reserve``
     - 3
     - 1, 2, 2
     - none, and no EvictClean
     - no

.. list-table::
   :header-rows: 1

   * - stage
     - work in the model
   * - P0
     - waits one cycle behind a same-set op in P1, or while the write buffer has no room
   * - P1
     - macro read of the set (its result is not kept, because P2 reads the same row)
   * - P2
     - newest row from P3's registered result, then the write buffer, then the macro;
       pinned-way, learn and slot searches
   * - P3
     - next state, victim, free-slot check, learning wait, tracker record, replay marks,
       probe merge, result register
   * - result
     - trackers record the snoop that was in P3 the cycle before, as observed or, while their
       merge is in flight, for the second merge
   * - write buffer
     - takes P3's registered result one cycle later, writes the macro in a cycle with no P1 read

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - model
     - form
   * - single writer or multiple readers
     - message
     - invariant over every LLC line
   * - every read returns the last write
     - message
     - checked at every installed fill, and every valid LLC copy equals the last write
   * - inclusion
     - both
     - every line in an LLC has its presence bit or its slot bit set
   * - snoop set
     - message
     - when the home serves a read, every other socket that holds a line of the region (in its LLC
       or as ungiven writeback data) is in the snoop set, or the requester's tracker is marked.
       A line with a SnpInv outstanding at its socket is not counted, in the LLC or in a writeback
       tracker, as for inclusion
   * - snoop set
     - pipeline
     - a lookup includes every socket whose snoop has passed P3, and a snoop's P3 leaves no
       looked-up read of its region that neither snoops it nor is marked
   * - presence precision
     - message
     - every presence bit of a valid entry is backed by the LLC holding the line, or by the
       socket's read of that line between its lookup and its fill
   * - departure
     - message
     - a socket that reports Departed holds no line
   * - pinned entry kept
     - pipeline
     - the entry of an outstanding tracker still holds its region
   * - one record per region
     - pipeline
     - no two ways and no way and slot hold the same region
   * - no lost wake-up
     - pipeline
     - a parked read always has a pinning tracker in its set or a busy slot, and a read parked
       for a slot always has a busy slot. With reservations a parked read may instead be a
       waiter, or the holder with its wake due in the next cycle
   * - only the holder pins a reserved set
     - pipeline
     - while the set is reserved, every tracker that has looked up and not retired is the holder
       or had looked up when the reservation was taken or passed to the holder
   * - reservations reached
     - pipeline
     - in ``pipe_reserve``, some state has a waiter behind a holder, two waiters, a pending
       reservation, and a holder that was passed the reservation or given it by a resolution
       (rumur cover properties)
   * - learning wait reached
     - pipeline
     - in every run with two lines per region, some state has a read parked while another
       tracker learns its region (a rumur cover property)
   * - drain
     - message
     - from every state, a state with every tracker and slot free can be reached
   * - drain
     - pipeline
     - from every state, once new reads, evictions and snoops stop, a state with every tracker
       free can be reached
   * - rejoin
     - message
     - in ``msg_leave``, from every state, a state where socket 2 is a member can be reached
   * - deadlock
     - both
     - rumur stuttering check. Quiescent states are not flagged, because the LLCs can always
       request, store or evict and the pipeline can always clock

Counterexample switches
-----------------------

Each switch is a constant at the top of its model file. The checked protocol has every switch at
the value shown, and ``run.sh`` flips one switch at a time.

.. list-table::
   :header-rows: 1

   * - switch
     - checked value
     - flipped behavior
     - expected error
   * - ``LLC_LINE_ORDER``
     - true
     - LLC responses of one line may be accepted out of order
     - stale fill or stale copy
   * - ``GIVEN_MARK``
     - true
     - a writeback tracker gives its data to every snoop
     - stale fill or copy, or two dirty snoop responses
   * - ``HOME_WRITES_DIRTY``
     - true
     - the home grants M for a RdOwn that met dirty data and does not write memory
     - stale fill or stale copy
   * - ``FLUSH_AFTER_READS``
     - true
     - the leave flush starts while a read tracker has not looked up
     - departed socket holds a line
   * - ``PEER_ANSWERS_INIT``
     - true
     - a port that is up takes the initialization flit of a reset peer and sends none back
     - rejoin
   * - ``WB_REGION_PRESENT``
     - true
     - the region-present bit ignores writeback trackers
     - snoop set misses a holder
   * - ``SEARCH_IN_P1``
     - false
     - pinned-way and slot searches run in P1
     - pinned entry lost, or inclusion
   * - ``MARK_IN_P1``
     - false
     - a snoop marks trackers in its P1
     - read neither snooped nor marked, or lookup misses a holder
   * - ``NO_WAKE_IN_FLIGHT``
     - false
     - wake events are not compared with the ops in P0 to P3
     - parked read with no wake-up
   * - ``LEARN_PARKS_ON_SLOT``
     - false
     - the learning wait is reported as a slot park, so the read waits only for a slot release
     - parked read with no wake-up
   * - ``ONE_MERGE``
     - false
     - no second merge, and the snoops seen during the merge are dropped at its result
     - lookup misses a holder
   * - ``DISCARD_EARLY_READ``
     - true
     - an early read that finds its line held is kept and its answer used
     - stale fill
   * - ``REREAD_AFTER_ANSWER``
     - true
     - the read is sent again on its tag before the discarded read is answered, and the first
       answer is taken
     - stale fill
   * - ``RELEASE_AFTER_WRITE_ACK``
     - true
     - a line is released when its memory write is sent, before the acknowledge
     - stale fill
   * - ``RSV_CHECK_IN_P1``
     - false
     - reads check the reservation in P1
     - only the holder pins a reserved set
   * - ``NO_RSV_WAKE``
     - false
     - a pass or resolution wakes nobody
     - parked read with no wake-up
   * - ``CLEAR_AFTER_FILL``
     - true
     - a SnpInv keeps the presence bit for every read tracker of its line that has looked up,
       whether its fill has been accepted or not
     - presence bit not backed

Protocol rules
--------------

The models needed the following rules, which the specification must state.

#. LLC responses to snoops and BackInv for one line are accepted in the order that they were
   sent, and the writeback trackers are checked for that line's dirty data in the cycle that the
   response is accepted.
#. The region-present bit of a snoop response is also 1 while a writeback tracker holds a line
   of the region, whether it came from WbDirty or from a back-invalidation.
#. The LLC does not evict a line while its own read for that line (an upgrade from S) is
   outstanding, because the EvictClean would clear the presence bit that the fill needs.
#. Between the lookup of a SnpInv, which clears the presence bit, and the LLC's response, the
   LLC may hold the line with no presence bit. An EvictClean or WbDirty in that window finds no
   record and changes nothing.
#. A leaving socket reports Departed only when no LLC snoop or BackInv is outstanding on
   ``llc_snp``. A SnpInv clears the presence bit at lookup, so the leave flush can pass the
   filter while the LLC still holds the line that the SnpInv will remove.
#. An EvictClean that is still in the pipeline when the slot holding its region frees finds no
   record and changes nothing. The slot's BackInv has already found the line gone.
#. A snoop to a region held by a slot is answered from the slot's presence bits with
   region-present 1. It records no sharer and never changes the slot.
#. A probe merge is skipped when the entry no longer holds the region. Otherwise it leaves the
   region Shared when any sharer bit is set and Private when none is, whatever the state before.
#. A replayed request snoops every other member socket at the time it is re-sent. The replay
   clears the mark and keeps the record of observed snoops for the merge.
#. A replayed request can reach the home before the CompAck of its dropped completion, because
   the two are in different classes. It waits at the blocked line like any other request.
#. For RdShared the home grants S when any snooped socket answered with a state other than I,
   and E otherwise. RdOwn is always granted E.
#. An op leaves P0 only while the rows in the write buffer, P3's registered result and the ops
   in P1 to P3 number fewer than four, so the buffer can never overflow.
#. A retirement or slot release in the cycle that a read is in P0 to P3 counts as seen by that
   read, which then re-enters instead of parking.
#. A slot release wakes every parked read, and a retirement wakes the parked reads of its set.
#. A victim tie between ways of equal presence count is broken by the lowest way in the model.
   The rotating tie-break of the RTL is one of the allowed choices.
#. A snoop response reports region-present 0 when the socket's only line of the region is one
   whose SnpInv has cleared its presence bit and is still waiting for the LLC, or that the LLC
   has since written back while that SnpInv waits. The requester may then merge the socket out
   of its sharers while the socket still holds the line. This is safe only because the line
   stays blocked at its home until the SnpInv is answered, and that answer takes the line and
   any writeback data of it, so no later read of that line is served while the copy exists.
   The message model found both states in ``msg_race`` and its invariant exempts them.
#. A tracker records a snoop from the result bus, one cycle after the snoop's P3. A merge
   accepted in the cycle that a snoop's result is on the bus was built without it, so that snoop
   counts as seen during the merge and is set by the second merge.
#. A read that meets its line held at the home discards its early memory read and reads the
   line again with the same tag only after the line is its own and the discarded read has
   been answered. Memory answers tags in any order, so a second read sent on the tag before the
   first answer leaves the home unable to tell the two answers apart (MC-13).
#. A line is released only after its memory write has been acknowledged. A read sent after a
   release that comes with the write still unacknowledged may be answered with the old value
   (MC-14).
#. A read whose snoop brings dirty data may complete before its memory read is answered, and
   that answer is dropped. The write of the dirty data carries the read tracker's tag, so it is
   sent after the answer. The model decided this, and the interface specification now states it.
#. A line counts as held for the early read when any request for it is being served or waits
   at the home, as in the blocked-line table, and not only while the line is being served.
#. A read of a set checks the reservation in P2. The same-set stall keeps every read of the
   set out of P2 in the cycle that P3 of the set takes or passes a reservation, so only the
   holder adds a pin while the set is reserved. Checked in P1, a read one op behind the taker
   misses the new reservation and pins the set (MC-15).
#. A pass or resolution must wake a parked holder. A resolution can give the reservation to a
   waiter after every pin of its set has retired and with no slot busy, and no retirement or
   slot release then follows (MC-16). The 256-cycle re-entry of the RTL bounds the wait, and
   the interface specification now names the case.
#. A SnpInv keeps the presence bit only while a read of its line at that socket has looked up
   and has had no fill accepted. A read after its fill no longer protects the line, and the
   bit would stay set after the LLC snoop has taken the line (MC-17).

What the models leave out
-------------------------

The message model was cut to shorten its run. Every cut is listed here.

* Each configuration offers only the traffic of its row in the configuration table, so no run
  holds every flow at once. Racing reads are checked without back-invalidation, leave or the
  filter switch, and those flows are checked with one read in flight in the whole system.
  Region 1 is never written, Z is never written or owned, and socket 0 never touches Y, so
  socket 0 takes part as a home and as a reader of Z only.
* Drain is checked only in ``msg_epoch`` and the ``PEER_ANSWERS_INIT`` run, and rejoin only in
  the latter (see the configurations above). Traffic is never stopped there, so the drained
  state may be reached with the help of new requests.
* The learning wait never applies, because each socket has one read tracker. The wait delays a
  lookup and changes nothing in the filter, and a lookup can already be delayed without bound in
  the model, so the ownership, data and snoop-set properties cover it as such a delay.
* One read tracker and one writeback tracker per socket, and at most two read trackers busy in
  the whole system at a time.
* The filter of each socket is one set of one way, so the two regions always compete for it.
* Only socket 1 switches the filter enable, and only in ``msg_epoch``. The epoch bit is not held. A switch is allowed only
  while the socket's read tracker has not looked up, which is the drained condition for one
  tracker.
* Outside ``msg_memory`` the home reads memory in the step that serializes a read, and memory
  writes complete in the step that issues them, so the write acknowledge is not modeled there.
  ``msg_memory`` holds the memory port with one read and one writeback tag per source at each
  home, one home writeback tracker per source, no bound on the port's bandwidth (a read may
  be sent early whenever its tag is free) and a write applied and acknowledged in one step.
  It has no back-invalidation, leave or filter switch, and at most one read in flight.
* The departure sweep of the single entry runs in the step that removes the socket from the
  member mask.
* Link queues hold two messages, and an overflow is an error.
* Credits are modeled only for REQ from socket 2 after its lone reset, as one bit per home.
* The 256-cycle re-entry of a parked read is a rule that may fire at any time.
* The victim buffer of the LLC and the held snoop response of a presented WbDirty are not
  modeled, because evictions are accepted in the same step as they are made.
* Presence precision is checked for the filter entry only. A back-invalidation slot keeps its
  bits after its BackInv or a SnpInv has taken a line, until it frees, as the specification
  allows. Evictions clear their bit in the step that drops the line, and a SnpShared always
  leaves a held line in S, so neither leaves a bit behind in the model.

The pipeline model leaves out SnpInv presence clearing, sweeps, departures, the mode and epoch
carried from P0 (so broadcast mode, where the learning wait does not apply), and the 256-cycle
timeout (so that a lost wake-up shows as an error). It has one set, so the second set and the ops
that pass between sets are not exercised, and only the newest row of the write buffer is kept,
which is the only one a read of that set can see. Trackers take their lookup and merge results in
P3, so the cycle between the result bus and the tracker record, which the filter closes by adding
the result-bus op to its P2 answers, is not modeled. A tracker starts to record observed snoops at
its lookup, which clears no more sharer bits than recording from its allocation. Every read that
snooped issues a merge, a superset of the merges that can change the entry. At most one snoop and
one EvictClean are in P0 to P3 at a time.

No configuration holds two trackers, snoops and victims with lines of two regions at once.
``pipe_race`` has two trackers and snoops in one region of two lines, so it checks the learning
wait and the second merge against snoops with no replacement, and ``pipe_race_victim`` checks
two trackers against snoops and victims with regions of one line, where the learning wait
cannot occur. Two ways with three regions of two lines and two trackers did not finish within
the limit, even without snoops. The snoop run with one tracker (``pipe_snoop``) is too large for
the drain pass.

Set reservations are checked only in ``pipe_reserve``, with one reservation, one set, three
trackers (so at most three waiters), one way and two regions of two lines, which is the
smallest size at which a holder, a pinning tracker and two waiters meet. It offers no snoops
and no EvictClean, and sweep reservations, the slot wait of a holder, the passing of a
reservation between sets and the four reservations of the RTL are left out. The drain pass is
off there. With EvictClean offered the search had passed 2,450,000 states after 164 s without
ending, and without it the search ended at about 1.4 million states with the stop-traffic rule,
after which the drain pass proved about 3,000 states a second, too slow for the limit. A holder
that is never woken is still found by the no-lost-wake-up invariant (MC-16).

Results
-------

The table gives the last run of every configuration and switch on this design. The message
model runs were made with ``dv/model/run.sh`` two threads wide (``MODEL_THREADS=2``) with the
300 s limit, in two processes side by side, on a shared 8-core machine whose load average
stayed between 15 and 26. Translating and compiling took about 45 s for each of them. The
pipeline model runs were made three threads wide at a load average between 50 and 60, in two
processes side by side, and ``mc7_mark_p1`` and ``mc11_one_merge`` were run again after the
record shift of the reservation list was changed to translate with one tracker. The pipeline
model has no SnpInv presence clear, so it was not run again for the presence precision
invariant. The switch runs stop at their first error, so their state counts depend on the
order in which the threads search.

At a load average between 50 and 60, ``msg_race`` reached the 300 s limit three threads wide,
with up to 2,370,000 states searched, and it passed when run alone four threads wide
(``MODEL_THREADS=4``) with a 600 s limit (``MODEL_TIME_LIMIT=600``). The ``HOME_WRITES_DIRTY``
and ``CLEAR_AFTER_FILL`` runs search the same configuration and can be run in the same way.
Only these three runs hold two reads in flight, so only in them can a SnpInv arrive while a
read tracker of its line is busy.

Every configuration passed and every switch found its error, MC-1 to MC-17. The searches in
the table took 805 s in all.

.. list-table:: Model runs (``make model``)
   :header-rows: 1

   * - run
     - states
     - time
     - verdict
   * - ``msg_one``
     - 463,297
     - 33 s
     - no error
   * - ``msg_race``
     - 3,275,403
     - 198 s
     - no error
   * - ``msg_backinv``
     - 226,756
     - 19 s
     - no error
   * - ``msg_leave``
     - 1,717,344
     - 139 s
     - no error
   * - ``msg_epoch``
     - 14,474
     - 2 s
     - no error, drain proved
   * - ``msg_memory``
     - 53,925
     - 7 s
     - no error, drain proved
   * - ``pipe_reads``
     - 428,558
     - 54 s
     - no error, drain proved
   * - ``pipe_snoop``
     - 3,508,470
     - 72 s
     - no error
   * - ``pipe_learn``
     - 382,202
     - 11 s
     - no error, drain proved
   * - ``pipe_learn_ways``
     - 369,818
     - 22 s
     - no error, drain proved
   * - ``pipe_race``
     - 117,272
     - 7 s
     - no error, drain proved
   * - ``pipe_race_victim``
     - 718,658
     - 67 s
     - no error, drain proved
   * - ``pipe_reserve``
     - 700,241
     - 26 s
     - no error
   * - ``LLC_LINE_ORDER`` false (``msg_backinv``)
     - 48,600
     - 3 s
     - MC-1 found, stale fill
   * - ``GIVEN_MARK`` false (``msg_one``)
     - 19,142
     - 1 s
     - MC-2 found, stale fill
   * - ``HOME_WRITES_DIRTY`` false (``msg_race``)
     - 1,716,199
     - 87 s
     - MC-3 found, stale fill
   * - ``FLUSH_AFTER_READS`` false (``msg_leave``)
     - 3,580
     - 0 s
     - MC-4 found, departed socket holds a line
   * - ``PEER_ANSWERS_INIT`` false (``msg_leave``, drain and rejoin on)
     - 192,700
     - 37 s
     - MC-5 found, socket 2 can never join again
   * - ``WB_REGION_PRESENT`` false (``msg_one``)
     - 4,825
     - 0 s
     - MC-9 found, snoop set misses a holder
   * - ``SEARCH_IN_P1`` true (``pipe_reads``)
     - 12,508
     - 1 s
     - MC-6 found, pinned entry kept
   * - ``MARK_IN_P1`` true (``pipe_snoop``)
     - 29,792
     - 0 s
     - MC-7 found, read neither snooped nor marked
   * - ``NO_WAKE_IN_FLIGHT`` true (``pipe_reads``)
     - 24,421
     - 1 s
     - MC-8 found, parked read with no wake-up
   * - ``LEARN_PARKS_ON_SLOT`` true (``pipe_learn``)
     - 1,362
     - 0 s
     - MC-10 found, parked read with no wake-up
   * - ``ONE_MERGE`` true (``pipe_snoop``)
     - 40,845
     - 1 s
     - MC-11 found, lookup misses a holder
   * - ``DISCARD_EARLY_READ`` false (``msg_memory``)
     - 2,629
     - 0 s
     - MC-12 found, stale fill
   * - ``REREAD_AFTER_ANSWER`` false (``msg_memory``)
     - 3,981
     - 0 s
     - MC-13 found, stale fill
   * - ``RELEASE_AFTER_WRITE_ACK`` false (``msg_memory``)
     - 3,014
     - 0 s
     - MC-14 found, stale fill
   * - ``RSV_CHECK_IN_P1`` true (``pipe_reserve``)
     - 3,198
     - 0 s
     - MC-15 found, only the holder pins a reserved set
   * - ``NO_RSV_WAKE`` true (``pipe_reserve``)
     - 514,069
     - 17 s
     - MC-16 found, parked read with no wake-up
   * - ``CLEAR_AFTER_FILL`` false (``msg_race``)
     - 4,504
     - 0 s
     - MC-17 found, presence bit not backed

The first ``msg_race`` runs stopped with "snoop set misses a holder of the region" at 226,112
and then 352,173 states. In both, a socket held Y while the SnpInv of another socket's RdOwn
waited at its LLC, in the first in the LLC and in the second in a writeback tracker after a
WbDirty, and its response to a snoop of Z reported region-present 0. Rule 16 gives why this is
safe and the invariant now exempts such a line.

Counterexamples
---------------

Each scenario names sockets A, B and C, lines Y and Z of one region R, and the filter states of
the sockets involved. The testbench must hold every step until the one before has completed.

A scenario marked found was reached by its switch run in the configuration named under
Results, which ended with the error given there. The scenarios are written from the design
review and the protocol rules, and the model traces reach the same faults with the sockets of
their configuration.

MC-1 (``LLC_LINE_ORDER``, found). Snoop and BackInv for one line answered out of order.

#. Socket A holds Y in M, and its filter entry for R is moved to a back-invalidation slot.
#. The slot sends BackInv for Y to the LLC.
#. Before its response is accepted, a SnpShared for Y from B's RdShared reaches A and is sent
   to the LLC behind the BackInv.
#. The LLC answers the BackInv with dirty data and the snoop with I.
#. The testbench returns the snoop response first. The bridge must still answer the home with
   Y's dirty data. B's fill must carry the last value of Y.

MC-2 (``GIVEN_MARK``, found). Writeback data given twice.

#. A holds Y in M with value v1, evicts it (WbDirty), and the home holds the WbGo back.
#. B sends RdOwn Y. The snoop takes v1 from A's writeback tracker. B stores v2 and keeps Y.
#. C sends RdShared Y. The snoop to A must find no data, and B supplies v2.
#. The home sends WbGo to A. A's WbData must be cancelled, and memory must not return to v1.

MC-3 (``HOME_WRITES_DIRTY``, found). Replay drops the only dirty copy.

#. A's entry for R is Shared with B, and A sends RdOwn Y snooping B. B holds Y in M.
#. C sends RdShared Z in R. Its snoop reaches A while A's RdOwn is outstanding and marks it.
#. The home serves A's RdOwn and takes Y dirty from B. It must write Y to memory and grant E.
#. A drops the completion, sends CompAck and replays. Its new fill must carry B's value.

MC-4 (``FLUSH_AFTER_READS``, found). Leave flush ahead of a read.

#. Socket C (homing no memory) accepts RdShared Y. Its tracker has not yet looked up.
#. C applies a leave. Its flush runs at once and finds the filter empty.
#. C's read looks up, allocates R as Unknown and snoops A and B. The fill installs Y in S.
#. The probe merge runs and every tracker of C retires. C reports Departed while its LLC
   holds Y. The testbench must see C's Departed only after its LLC is empty.

MC-5 (``PEER_ANSWERS_INIT``, found). Lone reset without credits.

#. C leaves and reports Departed. A and B remove C and finish their departure sweeps.
#. C is reset alone. Its ports send initialization flits to A and B.
#. Each of A and B must answer with an initialization flit of its own.
#. C joins and sends RdShared to a line homed at A. The request must complete.

MC-6 (``SEARCH_IN_P1``, found). Pin search in P1 misses the pin of the op ahead.

#. The set holds region X with its line present in way 1, and region W with no line present in
   way 0.
#. A read miss to region Y replaces W in way 0 in its P3 and pins way 0.
#. A read miss to region W follows two cycles behind. With the search in P1, its search runs
   before Y's P3 and finds no pinned way.
#. In W's P3 both ways hold a present line, and the tie goes to way 0. Y's entry moves to the
   slot while Y's read is outstanding.
#. The testbench must see Y's entry kept, and W's read choose way 1 or retry.

MC-7 (``MARK_IN_P1``, found). Mark ahead of the snoop's own lookup.

#. R is Private at A, and A's RdShared Y is in P2.
#. A snoop for Z in R from C is in P1 and, with the early mark, marks nothing.
#. A's read reads Private in P3 and goes unsnooped. The snoop's P3 then records C.
#. The home serves C, then A. Both must not end in E. The correct pipeline marks A in the
   snoop's P3 and replays it.

The model trace makes R Private at A through a read whose merge found the remote socket absent,
evicts the line, and then offers the read and the snoop one cycle apart.

MC-8 (``NO_WAKE_IN_FLIGHT``, found). Lost wake-up.

#. The set's other way holds a region with a present line while the slot is busy.
#. A read miss to the set is in P3 when the slot frees. P3 sees the busy slot in its P2 search.
#. Without the in-flight compare the read parks and no later event in the set wakes it. The
   testbench must see the read re-enter without waiting for the 256-cycle timeout.

MC-9 (``WB_REGION_PRESENT``, found). Region-present bit blind to writeback data.

#. A holds Y of R in M and evicts it. Its writeback tracker waits for WbGo, and A's LLC holds
   no other line of R.
#. B sends RdShared Z in R snooping A. A answers region-present 0.
#. B's probe merge clears A's sharer bit and R becomes Private at B.
#. B sends RdOwn Y unsnooped while A's tracker still holds the dirty data. The home must see
   A in the snoop set.

MC-10 (``LEARN_PARKS_ON_SLOT``, found). Learning wait with no wake-up.

#. A has no entry for R and no back-invalidation slot is busy. A's RdShared Y misses and
   allocates R as Unknown.
#. While Y's tracker is outstanding, A's RdShared Z looks up, hits the Unknown entry and gets
   Retry with no hit.
#. Y's read completes, its merge makes R Private, and it retires.
#. The testbench must see Z re-enter at Y's retirement and go to the home unsnooped, without
   waiting for the 256-cycle timeout.

MC-11 (``ONE_MERGE``, found). Snoop during the probe merge.

#. A has no entry for R. A's RdShared Y allocates R as Unknown and snoops B and C, which hold
   no line of R, so the completion's region-present vector is empty.
#. A's merge is accepted. Before its result, a SnpShared for Z in R from C passes A's pipeline
   and sets C's sharer bit, and C's read of Z completes.
#. The merge result clears C's bit and leaves R Private.
#. A must issue a second merge that sets C again, and until its result every read of R at A
   must snoop C. A's RdOwn Z after the merge must snoop C, which holds Z.

MC-12 (``DISCARD_EARLY_READ``, found). Early read kept for a held line.

#. A holds Y in M with value v1 and evicts it. The home takes the WbReq, sends WbGo and
   receives the WbData, whose memory write is not yet acknowledged.
#. B's RdOwn Y reaches the home through an idle memory port and is sent to memory at once,
   before the write or while it is outstanding. Memory answers with the old value.
#. The home must discard that answer, wait for the line, and read Y again after the write has
   been acknowledged. B's fill must carry v1.

MC-13 (``REREAD_AFTER_ANSWER``, found). Second read on a busy tag.

#. As MC-12 up to the discarded read, which memory has not yet answered.
#. The write is acknowledged and the line released to B.
#. The home must not send B's second read until the first has been answered. On the memory
   port no tag carries two requests, and B's fill carries v1.

MC-14 (``RELEASE_AFTER_WRITE_ACK``, found). Release before the write acknowledge.

#. A's WbData reaches the home, and the home sends its memory write.
#. B's RdOwn Y arrives. The line must stay held until the write is acknowledged, so that B's
   read, early or not, is not kept while the write is outstanding. B's fill carries v1.

``mc12_early_read`` in ``tb_top`` runs MC-12 to MC-14 on three sockets with the home at
socket 0. Socket 1 owns and stores a line and evicts it, and socket 2 reads it 0 to 141
cycles later, over 48 lines, with memory answering in 40 to 70 cycles. The testbench memory
applies a write when it accepts it, so a stale value can only come from a read sent before the
write. The test therefore also checks the memory port of the home: every read accepted while a
write of its line is unacknowledged must be followed, on its tag, by a read of the same line.
The reference model checks every fill.

MC-15 (``RSV_CHECK_IN_P1``, found). Refusal decided ahead of the take.

#. A has one active way in a set, and its tracker for region R0 pins it.
#. A read of R1 in that set gets Retry with every way pinned and takes the reservation in P3.
#. A read of R0 from another tracker, one op behind, checks the reservation in P1 before that
   P3, hits R0 and pins the way. The holder can then be kept out for as long as such reads
   arrive. With the check in P2 the read is refused.

MC-16 (``NO_RSV_WAKE``, found). Holder with no wake.

#. A reservation is pending after its holder's release, and a waiter of the set is refused and
   parks.
#. Every tracker of the set retires, and the slot is free.
#. The pending reservation is resolved to the waiter, which must be woken. Without the wake it
   waits for the 256-cycle re-entry.

``mc15_rsv_order`` in ``tb_top`` runs MC-15 on two sockets. Socket 0 applies the way mask
0x01, and the regions are homed at socket 1 with 80-cycle links, so a tracker stays outstanding.
Socket 0 reads line a of R0, then 20 cycles later line b of R1 in the same set, 12 to 19 cycles
later line c of R0 and 4 cycles later line d of R1, over eight sets. The read of b takes the
reservation, and c, which would hit, and d are refused. The home must serialize b before c and
c before d, and the reference model checks every fill. ``mc15_race`` makes the same checks over
36 sets with c taken on ``llc_req`` 1 to 8 cycles after b, half of them with R0 already merged
and pinned by a second read, and in the 12 sets spaced by one or two cycles c reaches P2 in the
cycle after b takes the reservation in P3, which is the race itself. MC-16 has no top-level
test, because the re-entry of the RTL turns it into a delay that the ports show only as time.

MC-17 (``CLEAR_AFTER_FILL``, found). SnpInv after the fill.

#. A and B both send RdOwn Y, and the home serves A first.
#. A's fill installs Y in E and A sends CompAck. A's tracker stays outstanding for its probe
   merge.
#. The home serves B and sends SnpInv Y to A, which finds A's tracker of Y past its fill.
#. The SnpInv must clear Y's presence bit at A, because the LLC snoop takes Y. Kept, the bit
   stays set until the region leaves A's filter. No data is wrong, but A reports the region
   present and is snooped for a line it does not hold.

``snpinv_after_fill`` in ``tb_top`` runs MC-17, and the filter precision check of the random
tests also catches it.

Design review coverage
----------------------

.. list-table::
   :header-rows: 1

   * - finding
     - model
     - coverage
   * - DR-01
     - message
     - ``HOME_WRITES_DIRTY``, MC-3 (found)
   * - DR-02
     - message
     - ``GIVEN_MARK``, MC-2 (found)
   * - DR-03
     - pipeline
     - same-set stall, P2 searches, ``SEARCH_IN_P1``, MC-6 (found)
   * - DR-04
     - pipeline
     - ``MARK_IN_P1``, MC-7 (found)
   * - DR-05
     - pipeline
     - ``NO_WAKE_IN_FLIGHT``, MC-8 (found), with the timeout left out
   * - DR-08
     - message
     - ``FLUSH_AFTER_READS``, MC-4 (found), and the Departed rule for outstanding LLC snoops
   * - DR-09
     - message
     - ``PEER_ANSWERS_INIT``, MC-5 (found), credits as one bit per port and home
