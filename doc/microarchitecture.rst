Microarchitecture
=================

This document records how each unit implements the interface specification,
where the implementation makes a choice that the specification leaves open.
The unit interfaces themselves are specified in the interface document.

Requester trackers (aeg_rqt)
----------------------------

The 96 trackers are one state machine each (``aeg_rqt_trk``), with their line
and region compares gathered in ``aeg_rqt_cam``. Around them, ``aeg_rqt_pool``
allocates trackers and keeps the reserves, ``aeg_rqt_ops`` drives the filter
op channels, ``aeg_rqt_tx`` the requests, responses and fills, ``aeg_rqt_rx``
takes completions and grants, ``aeg_rqt_wbs`` holds the back-invalidation
outcome and the writeback search, and ``aeg_rqt_wake`` retires reads and
sends wake events. Allocation is written last in each tracker, so the late
acceptance is the final choice of every register it sets. A free tracker
waits in its line state, where nothing changes the registers that allocation
leaves alone.

The pool keeps 8 trackers for ``llc_wb`` and 4 for back-invalidation as
guaranteed minimums, counted against what each class already holds, so reads
stop at 84 outstanding while no writeback is in flight. The trackers that
stay free after a cycle's acceptances are registered, and the trackers
offered to the three sources in the next cycle are picked from that register,
so the acceptances reach no pick. This is the same set that the registered
room counts, so the picks are distinct whenever the sources may accept
together. The read pick is the second free tracker from the bottom, found by a
prefix that counts to two beside the one of the writeback pick.

Every pick over the trackers (lookups, re-entries, merges, requests,
responses, fills and retirements) works on a candidate vector registered in
the cycle before, less the tracker taken in that cycle and any tracker held
in a grant register. A tracker therefore bids one cycle after it enters a
state, and the pick never waits for the next-state logic of the trackers.
Each wait state of a tracker follows the state in which it bids, so a taken
bid steps the state by one, and that step is the last choice of the next
state after allocation.

The round-robin picks over the trackers are the library's (``aeg_rr_pick``),
whose prefix or is the one that every library pick shares
(``aeg_prefix.vh``). The request,
response and retirement picks move their priority past the grant with the
prefix that found it (``ADVANCE_PREFIX``), so the priority register does not
wait for the one-hot result. The picks that register their grant move the
priority one cycle later, from that grant (``ADVANCE_LATE``), which keeps the
priority register off the pick's own output. The pick in the cycle between
still starts at the old priority, but the granted tracker is no longer a
candidate, so it takes the same tracker as an immediate advance would unless
a new candidate appeared between the old priority and the grant.

The lookup, re-entry and merge picks (``aeg_rqt_ops``) register their one-hot
grant before it reaches a tracker. In the next cycle the granted tracker's
record is selected from the grant register into the op register, and the
tracker learns of the grant and steps to its wait state in the same cycle.
The filter's ready arrives late, so a grant that finds the op register held
moves into a skid register instead, and the pick waits only for an empty
skid register. A lookup grant also waits while a new read or writeback takes
the op register, and then goes first. A merge record is taken in the cycle in
which its tracker starts to collect late snoops, so every snoop is either in
the record or in the tracker's late set. The grant register adds one cycle
from a tracker's bid to its op on ``rqt_rpl_op`` and ``rqt_mrg_op``, and on
``rqt_req_op`` for a tracker that bids from its line state. A new read does
not pass through it.

Line order is kept by a 96 by 96 matrix (``aeg_rqt_dep``) of older trackers of
the same line, written in the cycle after acceptance and cleared as trackers
retire. A tracker enters the filter pipeline only when its row is empty. A new
read bids on ``rqt_req_op`` in the cycle after acceptance and is cancelled in
P1 when its row turns out not to be empty. A new read or writeback takes the op
register in its acceptance cycle unless a starved lookup grant holds it. The
lookup grant comes from registers, and only its go bit depends on the
acceptances. That bit reaches each tracker as the last choice of its next
state. Because a tracker looks up only
after every older tracker of its line has retired, at most one request per
line is ever waiting to be sent, and the request side needs no ordering of
its own.

Requests wait in eight head registers, one for each home and class (read or
writeback). A tracker bids for its head only while the head is free. The
heads that stay busy into the next cycle are registered for each tracker, and
in the cycle of the bid only the slot of the staged pick is compared. A
head is offered on ``rqt_req`` only while its ``lnk_req_room`` bit is high,
round-robin over the heads. A home without credits therefore holds one
request in its head and never holds back the others. The picked tracker is
registered together with its head slot, which counts as taken from then on,
and its record is selected and written into the head in the next cycle, so a
request that waits for a head reaches ``rqt_req`` two cycles after its pick at
the earliest. A lookup result whose
home has room goes to ``rqt_req`` in its own cycle when no head is ready,
which keeps the local miss at 6 cycles. A request that is offered and not
taken is kept in a hold register and offered again before anything else.
The room rule allows that only after a port is reinitialized, because the
link takes every request whose room bit is high, local ones included. A
local request that finds every tracker of its home busy waits in the link's
local queue, not in the hold register. Because the home's ready arrives late in
the cycle, trackers learn that their request was taken one cycle later.

The requester keeps two line buffers of 128 by 512 bits instead of one,
because CompData and a dirty back-invalidation response can both arrive in
every cycle and neither can be held back. The fill buffer is written by
CompData and read by fills. The write takes place in the cycle after the
CompData, from a register, and the fill of that tracker can read the row three
cycles after the CompData at the earliest. The writeback buffer is written by
back-invalidation responses and by ``llc_wb``, and its read port is shared by
WbData and writeback-search answers. When an ``llc_wb`` write meets a
back-invalidation write, the ``llc_wb`` data waits in a holding register and
``llc_wb_ready`` drops for one cycle.

Fills and responses (CompAck and WbData) each pass through a pick register
before their output register. The response pick is registered together with
its message fields and its buffer row. The fill pick is first registered as a
grant, as the op picks are, and the tracker's record and buffer row are
selected from that grant when it moves into the pick register, which is also
when the tracker learns of it. In both, the buffer is read with the registered
row when the pick register moves on, so no read address comes out of a
96-tracker pick in the same cycle. The line shows on the read port in the
first cycle of the output register. The pick register adds one cycle from a
tracker's bid to its CompAck or WbData on ``rqt_rsp``, the grant and pick
registers add two to its fill on ``llc_rsp``, and the local miss path passes
through neither. Because the LLC's ready arrives late, a fill grant that finds
the pick register held moves into a skid register, and the grant waits only
for an empty skid register. Trackers learn that their fill was accepted one
cycle later.

A WbData that needs the buffer is admitted at its pick only while the port is
offered to responses, and it reads when its pick register moves on, before
any search answer in that cycle. The port is withheld from new readers while
the search answers have priority and their queue is not empty, whether or not
its head entry reads the buffer, and that offer is registered from the next
priority and count. An answer that loses the port to a WbData
takes the priority, and gives it back when it has read, so it waits at most
for the one WbData admitted before the priority changed. Responses leave the
output register through a skid register, so the pick register moves only into
an empty skid register and the link's ready stays off the picks. The data of
both registers is steered by their valid bits and the link's ready alone. An
entry loaded from the pick register starts with zero data, which the buffer
read replaces in the next cycle. Because the link's ready arrives late,
trackers learn that their response was sent one cycle later, as they do for
requests.

A read retires at its merge result, or at the CompAck handshake when no merge
is needed, and pulses ``rqt_wake_*`` in the next cycle. A parked read
re-enters after 128 to 256 cycles from a shared tick when no wake event
arrives. A parked read whose tracker is named by ``rfa_rsv_wake_id``
re-enters as for a retirement, from a decode of that number beside the CAM's
set compare of the retirement, because a retirement and a reservation wake
can come in the same cycle. A reservation wake of its set in the result cycle
of a read that gets Retry also sends it back at once, as a retirement of its
set does.

Each read tracker keeps a learn bit, set at its lookup result when the read
allocated or hit an Unknown entry. The same bit makes the tracker issue a
merge. ``rqt_learn_mask_p2`` is the pinned-way search with that bit added to
each tracker's term, so it comes from registered state and adds one gate
level to the pin search. A mark and a CompData in the same cycle drop the completion and
replay the request. The writeback search also finds a tracker after WbGo if
its data has not been given, and the WbData is then sent cancelled.

The writeback search compares the line of ``snp_wbq`` with every tracker in
the cycle of the transfer and registers the trackers found, with a WbDirty of
the line accepted in the same cycle. The pick among them, the give and the
push of the answer follow in the next cycle, so the snoop responder's address
reaches only the line compares. The tracker given in that cycle is left out
of the search that runs beside it, and ``rqt_wbq_ready`` counts the push as
taken.

A CompData or WbGo whose tracker is not in the state that waits for it, that
names no tracker, or whose line differs from the tracker's, changes nothing and
is reported on ``rqt_err`` in the next cycle with code UNEXPECTED. The source
socket, opcode and line address bits 21:0 form the info. The message's line is
compared with the line of every tracker in the cycle it arrives, beside the
decode of its tracker number, so a matching CompData reaches ``llc_rsp`` with
no added cycle.

.. list-table:: Requester timing after each round (``make synth``, slow corner, 1,667 ps)
   :header-rows: 1

   * - Round
     - Change
     - Worst slack (ps)
     - Total negative slack (ps)
     - Cells
   * - 0
     - none, the starting point
     - -398.2
     - not reported per unit (design -468,768.8)
     - 172,994
   * - 1
     - registered candidate vectors for every pick
     - -214.4
     - not reported per unit (design -130,799.0)
     - 171,355
   * - 2
     - request heads and error reports, registered free tracker picks
     - -211.1
     - -45,338.5 (630 endpoints)
     - 179,169
   * - 3
     - skid register for responses, request taken reported a cycle later
     - -185.8
     - -81,416.1 (1,049 endpoints)
     - 177,088
   * - 4
     - request pick registered before its head, response data and the read
       port offer off the picks, line check beside the id decode, fill
       buffer written a cycle late
     - -189.4
     - -15,126.3
     - 181,846
   * - 5
     - writeback search registered before its pick, pick registers ahead of
       the fill and response buffer reads
     - -212.8
     - -44,409.5
     - 184,341
   * - 6
     - read pick in one prefix, priority masks from the pick's prefix, lookup
       offer by a late go bit, request slots registered per tracker, response
       sends seen a cycle later
     - -183.9
     - -15,250.0
     - 183,895
   * - 7
     - free set registered ahead of the tracker picks, allocation written last
       in each tracker
     - -245.4
     - -13,487.2
     - 183,656
   * - 8
     - fill picks behind a skid register, fill and response acceptances seen a
       cycle later, taken bids last in the tracker state, read port offer
       registered
     - -124.1
     - -1,010.3
     - 182,708
   * - 9
     - none, the starting point of rounds 10 to 12
     - -174.5
     - -27,324.5
     - 179,358
   * - 10
     - re-entry and merge grants registered before they reach the trackers,
       one prefix include for every library pick
     - -134.4
     - -4,327.4
     - 181,934
   * - 11
     - lookup grants registered, priority of the three op picks moved from the
       registered grant, grant numbers encoded from the grant registers
     - -133.8
     - -17,325.0
     - 182,832
   * - 12
     - fill grant registered ahead of the fill pick register
     - -141.9
     - -11,788.7
     - 182,522

The requester still misses the clock. Before round 10 its worst path ran
from the merge candidate register through the 96-way merge pick, whose
prefix synthesis had built as a chain of fourteen gates, into the state of the
granted tracker, with the re-entry pick close behind. After round 10 the worst
path was the merge pick's own priority update, after round 11 the fill pick
into the tracker state. After round 12 it runs from a tracker's state through
the response pick, whose request vector reads the tracker's writeback data
state directly, into the state of the granted tracker. At seed 1 the starting
point measured -190.6 ps (total negative slack -49,323.9 ps), on a path from
the filter's op arbiter through the late op ready into the state of the
granted tracker. Round 12 measured -47.0 ps (-594.0 ps) at seed 1, with its
worst path from the staged request slot through the request send pick into
the tracker state. None of the op picks is among the ten worst requester endpoints after
rounds 11 and 12. Rounds 5 to 8 are runs of the synthesis script of
``make synth`` with more endpoints reported, and rounds 9 to 12 are single
runs of ``make synth`` at seed 0. A single run's figure is not exact: the starting point measured -398.2 ps, where
an earlier run of a nearly identical requester had measured -230.9 ps, and
rounds 10 to 12 differ by less than a change of seed moves an unchanged unit.
Synthesis rebuilds the prefix of a pick as it sees fit, so registering the
grant, not the form of the prefix, is what keeps the tracker state off the
pick.

Filter array and pipeline (aeg_rfa, aeg_rse)
--------------------------------------------

The result of P3 is registered in a write stage (P4) and written into the
bank's write buffer from there, so the next-state logic does not reach the
buffer in the same cycle. An op three behind a same-set op takes its row from
the P4 register in P1, the P2 merge covers the op two behind, and the same-set
wait covers the op directly behind. Each bank has a four-entry write buffer of
full rows, merged per set, so a set has at most one entry. A row that the op
leaves unchanged is not written. The buffer drains while its bank is not read
in P0.

A bank counts as full when its entries plus the ops in P1 to P3 and the P4
write that may need a new entry reach four, and the arbiter then holds ops to
that bank. An op in P2 to P4 needs no entry of its own when its set already
has one, and an op in P2 none when the P4 write is to its set. An op in P1
always counts. If the entry drains, the op counts from the next cycle on and
the entry no longer does, so the count grows only at a grant. The set
compares are made a stage ahead and registered, to keep them off the grant
path. The drain candidate (the lowest entry) is compared apart, and its match
is dropped when a registered copy of the drain shows that it drained, because
whether it drains is known only after the grant.

The starvation guard marks a source urgent after 6 cycles of waiting and serves
the oldest urgent source first, which keeps every grant within 16 cycles of
enable. When
the oldest urgent op is held by the same-set wait or a full bank, a foreground
op to another bank is granted in its place, which cannot delay the urgent op.
The sweep channel is granted only when no foreground op can be taken, and it
turns urgent after 12 cycles, which bounds its wait at 24 cycles.
Replacement ranks the ways by an exact presence count. Sums of four-line
groups are formed in P1 and the adder tree finishes in P2. The counts of the
row written last are kept in P4 and updated by one bit, and the two candidate
rows are ranked separately and selected by the same-set match. A slot given to a
victim is held as taken for three cycles, until ``biv_free_mask`` shows it
busy. On an allocation the replacement pointer moves to the way after the one
allocated.

The set reservations are a four-entry table (``aeg_rfa_rsv``) of bank and
set, holder tracker, a sweep bit, a pending bit and a slot-wait bit. Every
reservation decision (take, release, pass, resolution, record insert and
removal) is made in P3 and registered, and is applied to the table, the
records, the record compares and the presence bits in the next cycle. The
decisions of that next cycle and the P2 compare read the table through a
view, the table registers with the registered decision laid over them, so
they see every earlier decision. The view is a few gates on four entries,
and no decision reaches a record, a compare or a tracker id in its own
cycle.

A read is compared with every entry of the view in P2, and the refusal is
registered for P3, where the replacement logic turns it into Retry with no
hit and no allocation. The P2 compare is exact because only ops of the same
set and the resolution change its entry. Ops of one set are two cycles
apart, and the resolution waits while an op of the set it would name is in
P1 or P2. A take uses the lowest entry that is free in the view, so it sees
a take by the op one cycle ahead.

The waiters are kept in a queue of 112 records (tracker or sweep, bank and
set) with the oldest in entry 0. A read's record is found through a presence
bit per tracker, and the registered insert and removal are laid over that
bit for the op in P3. The queue is written one cycle after the decision. The
record to remove is searched in that cycle, from the registered removal, in
the places that the records take after the cycle's move, and the search
result is registered, so the following cycle closes the gap with a prefix OR
from a register. At most one record is added and one removed per decision,
never both. A sweep's record is searched in P2, with the removal searched in
that cycle left out, and registered for P3. The reservation compare of an
inserted record is its own P2 compare, less an entry that a resolution in
that P2 cycle freed or moved.

The compares of every record with the four reserved sets are registers kept
beside the records. They move with the records and are redone, from the
registered decision, for the one reservation that changes its set (a take or
a resolution). Every cycle the queue is searched for the oldest record of
each reserved set and for the oldest record of a set without a reservation,
each a tree of two-way choices over 128 places, from the compare registers
alone. The picks are registered and steer the decisions of the next cycle,
so a decision sees the records and reservations left by the decisions of
three cycles before. A release uses the pick of its entry, and is left
pending when the pick of a set without a reservation is older or when the
removal of either of the two decisions before names the picked record. A
take is refused when a record was added by either of the two decisions
before, because that record may belong to a set without a reservation and
is not yet in the picks. The read or sweep becomes a waiter instead. A
resolution runs only after two decisions without record or reservation
changes, so its picks are exact, and only in a cycle whose P3 op is not a
read or an evicting sweep. Those are the only ops that decide anything in
P3, so the resolution gate takes a decoded type instead of their decisions
and runs beside them. The P1 term of its set check keeps the new holder's
first op out of P3 until the picks include the resolution.

Every entry counts the cycles in which its resolution is due and not made,
in a counter that stops at 16 and clears when the entry is resolved or is no
longer due. A registered hold drops the arbiter's enable, so no channel is
ready, while any entry that is still due has counted 16. The pipeline
empties within three cycles and the two decisions before a resolution must
be quiet, so the first resolution comes at most five cycles after the hold
rises and each further one three cycles later. Entries that became due
together are therefore resolved in one hold, which lasts at most 15 cycles
with four entries. When the waiter whose record made a free entry due hits
or allocates during the hold, the picks lose its record and the entry is no
longer due, so the hold ends without a resolution. The arbiter's starvation
counters stand still while enable is low.

The wake of a release, pass or resolution is registered and pulses
``rfa_rsv_wake_*`` in the result cycle of the op that released it, or in the
cycle after the resolution. The pulse
is compared with the set of every op in P0 to P3, as ``rqt_wake_*`` is, and
sets ``rfa_res_wake`` for those ops. ``aeg_rqt`` decodes the tracker named in
the pulse and wakes that tracker alone, so the waiters of a busy set do not
all re-enter at each pass. In ``random_starve`` seed 1, with 94 records at
the longest, the longest wait of a read was 11,219 cycles when a pass woke
every parked read of the set and 9,190 cycles with the tracker named.

A read short of a slot for its victim takes a slot reservation, marked by a
bit of its entry. The P2 compare registers two refusals, one for every
other read and one for the reads of a slot reservation, and P3 lets the
second through when the read hits, from the registered hit of the row, so
hits in the set go on while the holder waits. A take for want of a slot
sets the holder's slot-wait bit at once, and a Retry for want of a way turns
the entry into a full reservation through the registered decision.

The slot-wait bits are ordered by a four by four age matrix. While any is
set, the free slots seen by the replacement logic are forced to zero for
every op except one of the holder whose bit is oldest. The bar comes from
registered state and adds one gate to the free-slot input of P3.

.. list-table:: Reservation logic timing after each round (``make synth``, slow corner, 1,667 ps)
   :header-rows: 1

   * - Round
     - Change
     - ``aeg_rfa`` worst slack (ps)
     - ``aeg_biv`` worst slack (ps)
   * - 1
     - picks behind the compares of every record with the reserved sets
     - -103.8
     - -131.5
   * - 2
     - picks as trees of two-way choices
     - -230.5
     - -33.9
   * - 3
     - compares kept as registers beside the records
     - -212.4
     - 78.2
   * - 4
     - removal search registered
     - -136.9
     - 66.4
   * - 5
     - age order of the picks registered with them
     - -55.1
     - 10.2
   * - 6
     - records that stay after the removal registered for the picks
     - -4.7
     - 51.2
   * - 7
     - the same design before the next rounds (seed 0 only)
     - -129.6
     - 50.4
   * - 8
     - decisions registered, the registered decision laid over the compares
       for the picks
     - -233.0
     - 0.7
   * - 9
     - picks from the compare registers alone, three decisions behind
     - -51.3
     - -69.6
   * - 10
     - insert compare taken from P2, in a version that missed a resolution
       in the insert's P2 cycle
     - -22.1
     - 45.6
   * - 11
     - the same with that case covered
     - -147.8
     - 11.0
   * - 12
     - separate registers for the decisions that reach every record
     - -65.2
     - 20.1
   * - 13
     - resolution gated by the type of the P3 op instead of its decisions
     - 3.4
     - 3.2
   * - 14
     - slot reservations
     - -0.5
     - -33.9
   * - 15
     - a resolution counter for every entry
     - -57.1
     - -61.9

``aeg_biv`` was not changed in these rounds, so its spread from -131.5 ps to
78.2 ps is the spread of the synthesis runs themselves. Rounds 7 to 15 ran
with seed 0 only, and rounds 10 to 15 differ by a few lines each, so most of
the swing between them is the spread of the runs. Up to round 8 the worst
path of ``aeg_rfa`` was in ``aeg_rfa_rsv`` and began at a register that
fans out to every record, behind the unbuffered fan-out that the synthesis
figure charges. In round 7 it ran from the reservation valid bits through
the take, the pass and the resolution into the tracker ids of the table. In
round 10 it ran from the write-buffer state through the grant into the
macro address. In rounds 11 to 13 it begins at a registered take
(``take_mask_q``), whose load fell from 118 to 22 in round 12, and runs
through the table view and the release, pass and resolution logic into the
removal record. In round 14 it runs from the P2 op through the grant into
the macro address, outside the reservation logic. In round 15 it runs from
a slot-wait bit through the slot bar and the replacement logic into the
last-write registers (``last_wr_up_q``), and the resolution counters are not
on it.

.. list-table:: Reservation events (``aeg_rfa_rsv``)
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``take``
     - A free entry is taken by the op in P3
   * - ``rel_go``
     - The holder's op in P3 releases its entry
   * - ``pass``
     - With ``rel_go``, the entry passes to ``pass_id`` (``pass_sweep`` for
       the sweep)
   * - ``res_go``, ``res_assign``
     - A pending or free entry is resolved, and given to ``res_id`` for the
       set ``res_key``
   * - ``take_mask_q``, ``rel_mask_q``, ``res_mask_q``, ``rem_q``, ``ins_q``
     - The decisions of the previous cycle, applied in this one
   * - ``res_hold_q``
     - An overdue resolution holds the arbiter
   * - ``ins``, ``rem_any``
     - A waiter record is added, or removed

The learning wait is split over P2 and P3. In P2 the learn mask from
``aeg_rqt`` is merged with the op on the result bus (a read that allocated or
hit an Unknown entry in the same set adds its way), and each hit way is marked
when the merged row holds it as Unknown. Both are registered. In P3 a read in
filtered mode waits when a marked way is also in the learn mask, which is an
AND-OR of eight bits and the mode. The replacement logic ranks the wait after
the reservation refusal and the slot park, and turns it into Retry with no
hit, no allocation and no reservation.

.. list-table:: Filter op outcome of a read in P3, in order of precedence
   :header-rows: 1

   * - Condition
     - Outcome
   * - Set reserved for another holder, or its reservation pending, except a
       hit in a set held by a slot reservation
     - Retry, waiter recorded
   * - Region held by a back-invalidation slot
     - park
   * - Filtered mode, hit on an Unknown way in the learn mask
     - Retry, no reservation taken
   * - Hit
     - hit, presence bit set
   * - Miss with no candidate way, or a victim with lines and no free slot
       (the slots kept for a waiting holder count as not free)
     - Retry. A reservation is taken, a slot reservation when a way was
       left, or a waiter recorded
   * - Miss
     - allocation

Home serializer (aeg_hom)
-------------------------

The read trackers are kept in ``aeg_hom`` itself, and the rest of the unit
is split into modules.

.. list-table:: Home serializer modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``aeg_hom_arv``
     - Source picks of the read and writeback queue heads, free tracker picks
   * - ``aeg_hom_ser``
     - Serialization pick, serialized request register, arrival stage,
       search result stage
   * - ``aeg_hom_in``
     - Response input register and the checks that a response is awaited
   * - ``aeg_hom_wbt``
     - Writeback trackers
   * - ``aeg_hom_blt``
     - Blocked-line table
   * - ``aeg_hom_msg``
     - Snoop output per destination socket, completion and WbGo output
   * - ``aeg_hom_mem``
     - Memory port and line buffer

One read and one writeback can be taken per cycle. A read is given its
blocked-line entry when it arrives, and that entry is its place in the line's
queue. A tracker whose previous memory write is still waiting for its
acknowledge keeps its memory tag busy, so its next read waits for the
acknowledge, and allocation prefers trackers with no tag outstanding.
``mem_rsp_ready`` drops for one cycle while a SnpData or WbData line is
written into the line buffer, which has one write port. A read and a
writeback of one line offered in the same cycle are ordered read first.

The local request reaches the home from the requester through the loopback
late in its cycle, unless it waits in the link's local queue. The source picks
of the read and writeback heads are therefore two instances of the library's
pick with a late requester (``aeg_rr_pick_late``). It makes the pick twice,
with and without the local source, from the remote valids and the round-robin
priority, and the local valid only chooses between the two results and
drives the last gate of each ready. The other picks of the unit are the
library's masked pick (``aeg_rr_pick``). The arriving request loads only
stage registers, the pick's priority and, for the early read described
below, the memory request register. Its tracker and, for a read, its table
entry are picked at arrival from registered state, and are taken at the end
of the arrival stage one cycle later, before anything reads them.

.. list-table:: Taken at the end of the arrival stage
   :header-rows: 1

   * - Request
     - State written from the arrival stage
   * - Read
     - tracker live and waiting, its line, opcode, requester, snoop set and
       entry number, the entry valid with its line and the line's tail
   * - Writeback
     - tracker live, its requester, its search result, and its line in the
       tracker and in the table, with the line's tail

The free tracker and free entry picks of the next arrival count the staged
tracker and entry as taken, from the stage registers, and the entry pick is
a log-depth pick of the lowest free entry over a registered one-hot of the
staged entry. The late local valid therefore enables only the stage
registers, the serialized request register, the memory request register and
the pick's priority, and no tracker or table state.

The blocked-line table is searched in the cycle after an arrival, from the
registered line, so the arriving line only loads registers. The search reads
the entries and tails written at the end of the arrival cycle, which hold the
arrivals of the cycle before. Only the entry and writeback tracker staged in
the search cycle, which belong to arrivals of the same cycle as the searched
one, are masked, because their valid bit, line and tail are written at the
end of the search cycle. The tail that an arrival hits is cleared at the end
of the search cycle. A read and a writeback of one line taken in the same
cycle miss each other in that search, so their lines are compared in the
search cycle as well, and the writeback then waits behind the read, which
keeps the order that the two had at arrival. The rule and its cases are
given under Home line search in the interface specification.

A writeback tracker takes the search result at the end of the search cycle.
For a read, the result (held or free, the predecessor and whether it is
still to be waited for) is registered in a result stage, and only that stage
writes the 48 read trackers, so the 80-entry compare and its OR drive a few
registers instead of every tracker. A new read therefore keeps its arrival
wait for two cycles and owns a free line at the end of the second. A
release in the result cycle is applied by the stage itself, and the arrival
stage holds the tracker's wait in the cycle before, so the predecessor of an
earlier use of the tracker cannot end it.

A read that arrives while the memory port is idle, no other read is being
serialized and a tracker with a free tag is available is loaded into the
memory request register in its arrival cycle, before the search is known, so
``mem_req_valid`` rises in the next cycle from the register alone. This early
read keeps the local Private miss at 6 cycles with the search off the paths
to ``mem_req_valid``, to the port's handshake and to the tracker state. When
the search finds the line held, the read stays on the port and the result
stage marks it discarded. Its answer is then neither written into the line
buffer nor counted as the tracker's read and only frees the tag, and an
answer that comes before the mark is written is matched against the result
stage. The tracker waits for its predecessor as any other read does and reads
again once it owns the line and the discarded read has been answered,
because both reads carry the tracker's tag. The discarded read may meet a
write of the same line that the predecessor has not yet sent or that memory
has not yet acknowledged, which is harmless because its data is dropped. The
kept read is sent only after the line has been released, which is after every
write of it has been acknowledged. The tracker and its line buffer row are
held until the second read returns, as for any read.

The other way to take the search off this path was to have the requester
present the line of a local read one cycle ahead of its valid, beside the
link's loopback, so that the search could run in the cycle before arrival.
That changes ``aeg_rqt``, ``aeg_lnk`` and the timing of the request channel
between them, while the early read is contained in ``aeg_hom`` and needs only
the ordering rule given under Memory port in the interface specification. Its
cost is memory bandwidth. In the unit's random tests about one read in 25
reaches a held line through an idle port and is read twice.

The snoop of a read leaves for every socket of its set independently.
``aeg_hom_msg`` keeps, for each destination socket, a round-robin pick over
the read trackers whose list still names that socket, a pick register, an
output register and a skid. The pick loads the pick register with its one-hot
grant and tracker number, and that register clears the socket's bit in its
tracker's list one cycle later, so no tracker state is loaded from a 48-way
pick in the cycle of the pick. The pick of that cycle leaves out the tracker
held in the register, whose bit is still set. The pick's priority moves one
cycle after its grant (the late advance of the library's pick), which keeps a
second prefix over the grant out of the loop from the pick register through
the pick and back. The message is built from the registered tracker number.
The pick register moves on whenever the skid is empty, and the channel's
ready, which arrives late from the local snoop responder, steers only the
output register and the skid. Each destination therefore sends one copy per
cycle while its ready stays high, and copies of one read to several sockets
often leave in the same cycle. A destination whose ready stays low fills its
output register and skid, and then only its own pick waits. The pick register
adds one cycle between a read taking its line and its first snoop on
``hom_snp``.

The link pushes the channel of a remote socket straight into the SNP staging
queue of that socket's port, whose not-full state is the channel's ready, so
a port without snoop credits holds back only its own copies. The channel of
the home's own socket is looped back to this home's snoop queue head in
``aeg_snp``. Because up to four copies can leave in one cycle,
``CNT_HOME_SNOOP`` adds a registered count of the cycle's transfers, where
every other counter adds one.

The line buffer's write pick moves its priority one cycle after a grant,
because the grant depends on the late ``lnk_hom_rsp_ready`` and would
otherwise steer a 64-bit mask. The pick is also registered and checked against
the candidates when it is used, so the line buffer read address does not
wait for a 64-way pick. The tracker of the staged memory write is kept as a
one-hot vector, so the write enters the memory request pick without a decode.

Responses are registered on arrival and checked in the next cycle against
what the trackers and entries wait for. A blocked-line entry counts as
completed one cycle after its CompData leaves, from a register, so the late
``lnk_hom_rsp_ready`` does not reach the table. A message that fails the
check is dropped and its error report is registered, so ``hom_err_valid``
pulses two cycles after the message is taken. A SnpData or WbData that is
dropped still lowers ``mem_rsp_ready`` for its cycle, because the check comes
too late for that ready.

.. list-table:: Home timing after each change (``make synth``, slow corner, 1,667 ps)
   :header-rows: 1

   * - Change
     - Worst slack (ps)
     - Total negative slack (ps)
     - Cells
   * - none, the starting point
     - -185.3
     - -41,056.4
     - 64,886
   * - early memory read
     - -75.0
     - -13,728.0
     - 64,394
   * - search result stage, writeback lines from the table's stage
     - -75.6
     - -5,769.0
     - 63,522
   * - snoop list cleared by the one-hot grant, late-requester pick
     - -220.2
     - -78,193.3
     - 63,828
   * - read tracker fields from the arrival stage
     - -66.1
     - -6,773.4
     - 64,006
   * - none, the design before the arrival stage changes (seed 0)
     - -131.6
     - -23,025.5
     - 63,873
   * - trackers, table entries and tails taken from the arrival stage
       (seed 0)
     - -137.9
     - -18,200.7
     - 64,115
   * - free tracker, entry and memory write picks over registered one-hot
       vectors (seeds 0 and 1)
     - -182.0 and -77.9
     - -5,469.7 and -3,131.8
     - 65,487 and 65,103
   * - snoop pick, pick register and skid per destination socket (seed 1)
     - -175.7
     - -53,030.3
     - 71,451

After the early read the worst path ran from the search through the bypass
result into the snoop lists, and after the result stage from the snoop lists
through the snoop pick and its index back into the lists. After the
late-requester pick the worst path came from the link's local read queue
through the requester and the loopback into the read arrival pick and the
state that the arrival enabled. The same run moved ``aeg_lnk`` from -3.0 ps
to -169.9 ps with no change to it, so figures that cross units vary by that
much from run to run, and each row above is one run.

Before the last two rows that path crossed three units and ended at -131.6
ps in the write-pending bits of the blocked-line table, with the tails, the
entry state and the read trackers' wait bits behind it. It started at the
room register of the link's local read queue and passed the requester's
request pick, the queue's bypass and the read arrival pick. The writeback
trackers took the same kind of path through the writeback arrival pick.
Trackers, table entries and tails are now written from the arrival stage,
and the free picks take the staged tracker and entry from registered one-hot
vectors. The local request still reaches the arrival pick in the cycle it is
offered, so the path still crosses three units, but it ends in the arrival
stage registers, the serialized request register, the memory request
register and the pick's priority. Its worst endpoint is the memory request
address, which misses by 22.2 ps at seed 0 and by 4.5 ps at seed 1 before
repair, while the layout estimate meets the clock on it at both seeds. These
two figures come from a report of the paths that start at the local queues'
room registers, run by hand on the netlists of ``make synth``, which does
not report them. The misses left in
that row lie within the unit: the serialization pick from the read tracker
state into its own priority (-182.0 ps at seed 0, -121.3 ps before the
changes) and the snoop pick into the snoop message register (-77.9 ps at
seed 1).

With a snoop pick per destination socket the home grew by about 7,400 cells.
In that run the worst home path is the completion pick, from the trackers'
memory-return bits through the pick into its priority register, which the
change does not touch, and the paths into the snoop picks meet the clock with
51.6 ps to spare. A run of the same change with the snoop priority moved in
the cycle of the grant gave -103.6 ps and -2,663.8 ps for the home, with the
serialization pick worst and the snoop priority registers at -14.0 ps.

Snoop responder and back-invalidation (aeg_snp, aeg_biv)
--------------------------------------------------------

The free snoop tracker is picked one cycle ahead and registered, both as a
one-hot vector that enables the tracker's record and as its number for the op
queue. The pick is made twice from registered state, once over every free
tracker and once leaving out the registered pick, and an accepted snoop
selects the second. A snoop is therefore accepted only while a registered
pick exists, and a tracker that is freed can take a snoop one cycle later
than with a pick made in the cycle of the snoop.

Snoop trackers issue their filter ops in the order they were taken. A
writeback search that cannot be issued in its cycle waits in a holding
register. The holding register is loaded from the lowest waiting tracker,
found by a log-depth pick, and its address is an and-or of the tracker
records under the one-hot pick. Dirty data from the LLC or from a writeback tracker is kept in a
64-row buffer until the response leaves.

Responses to the home leave through a skid of two slots, taken in turn. The
response queue sees a ready from the slot count, and the late
``lnk_snp_rsp_ready`` only moves the read slot, the count, a release register
and the buffer read for the next head. The head keeps its line at the buffer
output, so the next dirty line is read in the cycle the head leaves, and the
tracker is freed one cycle after the transfer. The LLC snoop port alternates
between snoops and BackInvs when both wait.

A back-invalidation slot reserves writeback trackers and sends BackInvs as two
decoupled steps, each one per cycle and round-robin over the slots, lowest
line first, so a busy LLC port never stalls reservations. A sweep that meets a
set with work left puts it into a 16-entry revisit queue and retries it after
at least 32 cycles. Sweep starts that arrive while a sweep runs are queued.
The filter reserves a set that a sweep result reports pinned and releases it
at the revisit that finishes the set, so the sweep itself keeps no state for
it. The bound checker follows every pass: each bank and set must be offered
once in walk order apart from revisits, finish exactly once, and the pass must
end when all 1,024 have finished and not before.

Link layer (aeg_lnk)
--------------------

Each transmit port stages messages per class (4 reads, 4 writebacks, 4
snoops, 4 responses and 2 data messages with their lines) and takes one
message per class per cycle. The requester, home and snoop responder can
offer a response or data message to the same port in one cycle, and a
round-robin pick per class grants one of them. A header is filled with up to
three messages, choosing classes in an order that rotates after each header.
The slot positions of the five classes are computed in parallel from
registered state only: the queue counts and, per credited class, the credit
left after the previous take up to three, which is registered beside the
credit counter. The counter itself is updated one cycle after the take, so
neither path waits for the other. Credit returns ride on every header, and a
credit-only header is sent whenever returns wait and no message can go. A
slot that the home or snoop responder frees is counted for return one cycle
later, because the pop follows their late ready. The
flit register is followed by a skid register, so ``lnk_tx_ready`` steers
only those two registers. The request room of a remote home is the not-full
state of its read or writeback staging queue.

Local requests pass through ``aeg_lnk_local_queue``, one instance for reads
and one for writebacks, each holding 5 requests. While the queue is empty a
request goes straight to the home, and when the home does not take it, it
is written into the queue instead. While the queue holds requests, its head
is offered to the home and a new request of that class is queued behind it.
The entry is written on every accepted request, because the slot at the write
pointer is free while there is room.

The write and read pointers are one-hot, so a step is a rotation and the
head is an and-or of the entries. The room bit is registered from the count
after the cycle's accepted request, as if the home took nothing in that
cycle, so the home's late ready does not reach it. A slot that the home
frees is therefore offered again one cycle later. The fifth entry is the
spare that this needs. Room is high whenever an exact count over four
entries would give room, and the extra request it may admit always finds a
slot. The empty and filled states, which select between the head and the
requester's message, are registered too. Both are worked out for the two
values of the home's ready before it arrives, so that ready only selects
between them, as it does for the count and the pointers. That ready passes a
multiplexer by ``socket_id`` first, and in the full design it depends on the
link's own outputs of the same cycle, so it is the latest signal into the
link. The local valid into the home gains only one gate.

Each receive port takes flits into a register with a skid register beside
it, so ``lnk_rx_ready`` comes from a register. A header is unpacked one
message per cycle in slot order, and the flit is released with its last
message, so a header of three messages holds the port for three cycles. Each
message goes to the credited queue of its class (16 reads, 8 writebacks and
16 snoops) or to the port's response queue, which holds 4 messages for the
home and the requester and 3 lines. The credited queues keep only the fields
that their messages use and rebuild the slot format at the head, because
unused fields are sent as zero. A data message reserves a line when it is
unpacked, and its two data flits fill that line in message order. A response
waits for queue room, which always comes because the home and requester
always take responses. A credited message never waits, and one that finds its
queue full is dropped as a credit error. Credit returns reach the transmit
side one cycle after their header is released. The credited queues select
their next count and read pointer among values computed before the late pop
arrives. Local and remote responses join the unit channels through a
round-robin merge with one register.

.. list-table:: Link layer size and timing (``make synth``)
   :header-rows: 1

   * - Design
     - Worst slack (ps)
     - Cells
   * - Queues that take up to three messages per cycle, class choice
       through the credit update
     - -203.0
     - 144,736
   * - Queues that take one message per cycle, class choice from
       registered credit state
     - 9.7
     - 93,427
   * - Local request queues of four entries, room from the count after the
       home's take
     - -18.9
     - 99,548
   * - Local request queues of five entries, room registered before the
       home's take, one-hot pointers (seeds 0 and 1)
     - -94.4 and 32.4
     - 99,853 and 99,658

The last row misses at seed 0 on the path that crosses four units: the
transmit room of a remote home into the requester's request pick, the
bypass of the local queue into the home, and the home's ready, which depends
on that valid, back into the count of a receive read queue. The home's ready
arrives at 1,440 ps there, and the count still takes six gates after it. The
same path ends at -212.1 ps in the home's read trackers in that run.

Paths of this kind, from the room register of the local read queue through
the requester and the home's ready into the count of a receive writeback
queue (seed 0) or of the local read queue (seed 1), meet the clock before
repair in ``make synth`` by 21.7 and 4.3 ps. They stay long because the
home's ready to a queue head depends on the local valid of the same cycle.
The worst link paths run from the transmit class rotation into the
transmit flit (-3.1 ps at seed 0, -121.9 ps at seed 1).

Configuration (aeg_cfg)
-----------------------

The APB slave decodes ``paddr`` in the access phase and drives ``prdata``
from a multiplexer of the register images, so a transfer completes with no
wait state. ``pready`` is the synchronized reset itself, which keeps every
transfer waiting while the registers are in reset and lets the first cycle
after it complete one.

The member mask follows the ``socket_present`` strap until the first clock
after reset. Sweep starts are issued one at a time, at least three cycles
apart and only while no sweep is busy. Writing 0 to ``LEAVE`` cancels a leave
that has not finished.

The leave sequence moves through four states: waiting for the read trackers,
the flush sweep, the drain and Departed. The drain ends when the requester
reports no tracker of either epoch, ``biv_free_mask`` shows every slot free
and a 10-bit count of the LLC work owed is zero. The count adds one for each
snoop result that goes to the LLC and each BackInv sent, and subtracts one for
each response accepted on ``llc_snp_rsp``. Its inputs are registered, so a
snoop result that is on the bus in the cycle of the check holds the drain back
directly.

The event counters are kept in ``aeg_cfg_cnt``. Thirteen event pulses are
decoded from the result bus, the LLC ports, the message channels and the
epoch and sweep logic, registered in one stage, and each increments a 32-bit
counter in the next cycle. The same register stage feeds the owed count. A
read selects a counter with ``paddr[5:2]``.

Error reports are merged with a fixed priority (link, home, requester) into
``ERR_INFO`` when ``ERR_STATUS`` is clear after this cycle's write, and every
reported bit is set at once.

Layout
------

The design is laid out one unit at a time (``make pnr``), and once as a whole
bridge. Each unit is synthesized alone from the shared sources with
``syn/pnr/unit.sdc`` and then placed and routed by the OpenROAD flow scripts
for ASAP7 at 1,667 ps, with ``syn/pnr/config.mk`` as the one configuration
for every unit (``DESIGN_NAME`` names the unit). The units are ``aeg_cfg``,
``aeg_rse``, ``aeg_snp``, ``aeg_biv``, ``aeg_lnk``, ``aeg_hom``, ``aeg_rfa``
and ``aeg_rqt``, and the reset synchronizer and glue of ``aeg_top`` are laid
out only in the whole-bridge run. Timing is repaired and reported at the
slow corner (WC) and at the fast corner (BC), and hold is repaired to 10 ps
of slack, because routing moves the hold slack of short paths at BC by a few
picoseconds after the last repair.

Port timing
~~~~~~~~~~~

Every port of a unit faces a register of a neighbouring unit or of a
partner outside the bridge, and that register hangs on the same clock tree
as the unit's own. It therefore launches and captures later than the clock
port by about the tree's insertion delay, and it does so at each corner by
that corner's insertion delay. Until the clock tree is built the clock is
ideal, and the port delays count from the clock port. The clock tree step
then picks the register whose clock arrives at the median of the unit's
registers at WC (``syn/pnr/port_reference.tcl``), reads the constraints
again so that every input and output delay counts from that register's
clock pin (``-reference_pin``), and only then runs the timing repair that
the flow's own clock tree step is told to skip. Every later step reads the
constraints written after the clock tree, so the launch and capture on the
far side of a port follow the reference register's arrival at WC and at BC
alike. Counting the minimum delays from the clock port instead had asked for
hundreds of picoseconds of hold padding on every short input path, because
the trees reach the registers 90 to 750 ps after the port, and 1.7 to 2.0
times later at WC than at BC, which no single fixed latency of a virtual clock
can follow at both corners.

.. list-table:: Port budgets of a unit, counted from the reference register (ps)
   :header-rows: 1

   * - Port
     - Maximum delay
     - Minimum delay
     - Reason
   * - Input from another unit
     - 350
     - -20
     - the neighbour launches from a register with a few gates behind it and
       keeps 300 ps, its fastest clock to output at BC is about 30 ps, and
       its clock may come up to 50 ps before or after the reference
       register's
   * - Output to another unit
     - 350
     - -60
     - the neighbour captures into a register behind a few gates and keeps
       300 ps, that register holds its input up to 10 ps after its clock,
       and its clock may come up to 50 ps before or after the reference
       register's
   * - Input of ``aeg_top``
     - 450
     - 10
     - the partner keeps 400 ps and its shortest clock to output is 60 ps,
       with the same 50 ps of clock offset (interface specification, Clock
       and reset)
   * - Output of ``aeg_top``
     - 450
     - 0
     - the partner keeps 400 ps, of which at least 50 ps of wire and gates
       lie ahead of its register, with the same 50 ps of clock offset
   * - ``socket_id``, ``socket_present``
     - none
     - none
     - straps, no path starts there

The clock offset counts against setup as well as hold, so a path that
passes through a unit keeps 967 ps of the period, a path from an input of
``aeg_top`` to a register keeps 1,217 ps less the register's setup, and one
from an input of ``aeg_top`` straight to an output keeps 767 ps. The 50 ps
allowance on both sides of a border lets the reference registers of two
neighbouring units sit up to 80 ps apart in the assembled clock (a 30 ps
launch and a 10 ps hold less 100 ps), and the whole bridge's clock tree must
keep them that close. A path from an input straight to an output has no hold
check in the unit, because it lies between two neighbours whose own minimum
budgets already cover it (at least 80 ps between the launch and the capture).
``aeg_rse`` has no clock and no registers, so its ports are timed against a
clock of the same period that no pin carries, and it has setup checks only.
The budgets do not add up to the full design for a path that crosses three
or more units. Such paths are timed by the whole-bridge layout below and by
the layout estimate of the full-size synthesis (``make synth``), which adds
wires and port buffers to the synthesized netlist of ``aeg_top``, and
``make synth`` fails when the estimate of any seed is negative or missing.

The full-size synthesis takes the budgets of the top-level ports from
``syn/aeg_top.sdc``, where the clock is ideal and the 450 ps count from the
edge at the registers. The constraints set the clock latency to zero, because
the layout estimate would otherwise place the registers at the end of its own
clock tree (272 ps for this bridge) while the port delays still counted from
the clock port, which takes inputs to arrive that much earlier than the
interface allows. The estimate therefore checks the port budgets as the
interface states them.

With these budgets the estimate met the clock on this design with 48 and
45 ps to spare on seeds 0 and 1, and every path from or to a top-level port
met its budget before repair as well. The closest port paths are in the
table below.

.. list-table:: Closest top-level port paths before repair (``make synth``, ps)
   :header-rows: 1

   * - Path
     - Seed 0
     - Seed 1
   * - ``llc_req_valid`` through the acceptance into the requester's tracker
       state
     - 86.4
     - 86.1
   * - ``llc_wb_valid`` into the requester's tracker state
     - 101.4
     - 179.1
   * - ``mem_req_ready`` into the priority of the home's memory request
       pick
     - 175.5
     - 134.1
   * - ``mem_rsp_tag`` into the write enables of the home's line buffer
     - 234.4
     - 212.9
   * - ``paddr`` through the register read into ``prdata`` and ``pslverr``
     - 242.9
     - 218.7

Arrays of more than 4,096 bits are built from the PDK's macros through the
RAM wrappers: the filter banks of ``aeg_rfa`` from twelve single-port
``fakeram7_256x256``, and the line buffers of ``aeg_rqt``, ``aeg_hom`` and
``aeg_snp`` from ``fakeregfile_128x64`` and ``fakeregfile_64x64`` with their
write masks. The three macros are named in the configuration, with their
Liberty files added at both corners, a halo of 2 um and no GDS of their
own. Until placement the reset reaches every register on one unbuffered
net, so the repair in the floorplan step times data pins only, and the
recovery and removal checks of the asynchronous resets count from placement
on. Units with macros are placed at 40% utilization and the others at 50%,
with a placement density of 0.60. Pins keep one routing track apart, except
those of ``aeg_rqt`` and of the whole bridge, which keep four.

Results
~~~~~~~

A unit passes when every net is routed, the router reports no DRC
violation, and no setup or hold slack is negative at either corner.
``syn/pnr/report.py`` prints these figures from the flow's reports, with the
cell count, area, utilization, the hold buffers left in the layout and the
reference register's clock arrival at WC and BC, and fails when a report or
a figure is missing. Every row below was laid out from the RTL of this
design under the port budgets above (350 ps between units, 450 ps at the
ports of ``aeg_top``), with this configuration and two threads per unit
(``make pnr UNITS=... NUM_CORES=2``). Up to three layouts ran side by side
on a shared 8-core machine that also ran simulations.

.. list-table:: Layout of single units (``make pnr``, slack and arrival in ps)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Hold buffers
     - Reference WC
     - Reference BC
   * - ``aeg_cfg``
     - 2,965
     - 443.1
     - 0.567
     - 278.96
     - 26.99
     - 532.73
     - 10.99
     - 138
     - 92.7
     - 47.1
   * - ``aeg_rse``
     - 5,214
     - 539.0
     - 0.690
     - 165.70
     - none
     - 580.52
     - none
     - 0
     - none
     - none
   * - ``aeg_snp``
     - 34,624
     - 5,985.9
     - 0.452
     - 339.01
     - 20.94
     - 649.77
     - 8.55
     - 1,939
     - 284.1
     - 147.0
   * - ``aeg_biv``
     - 17,141
     - 2,247.4
     - 0.530
     - 220.58
     - 51.47
     - 599.08
     - 10.54
     - 573
     - 139.1
     - 73.7
   * - ``aeg_hom``
     - 89,006
     - 13,209.9
     - 0.439
     - 235.78
     - 24.14
     - 639.10
     - 9.68
     - 3,757
     - 324.5
     - 171.5
   * - ``aeg_lnk``
     - 139,173
     - 18,303.4
     - 0.560
     - 209.49
     - 15.09
     - 611.16
     - 10.16
     - 8,805
     - 251.8
     - 134.7
   * - ``aeg_rfa``
     - 120,123
     - 48,843.1
     - 0.414
     - 114.47
     - 38.63
     - 494.65
     - 8.62
     - 2,139
     - 422.0
     - 235.8

Every unit in the table routed with no DRC violation and no unrouted net,
and ``aeg_rqt`` has no passing layout (below). Cell counts include tap and
tie cells and the macros, and exclude fillers. The areas of ``aeg_snp`` and
``aeg_hom`` include their eight ``fakeregfile_64x64``, and that of
``aeg_rfa`` its twelve ``fakeram7_256x256``. ``aeg_rse`` has no hold check,
as said above, and no registers. The hold slack at BC of ``aeg_snp``,
``aeg_rfa`` and ``aeg_hom`` ends below the 10 ps margin of repair, because
routing moved it after the last repair. The equivalence checker proved the
routed netlist of every unit in the table equal to its RTL (``make equiv
UNIT=... ROUTED=1``).

.. list-table:: Clock tree arrival at the registers (``make pnr``, ps after the clock port)
   :header-rows: 1

   * - Unit
     - Registers
     - WC
     - BC
   * - ``aeg_cfg``
     - 546
     - 92.1 to 93.5
     - 46.3 to 47.8
   * - ``aeg_snp``
     - 4,691
     - 112.7 to 286.3
     - 65.8 to 151.3
   * - ``aeg_biv``
     - 3,164
     - 138.1 to 140.3
     - 72.2 to 78.4
   * - ``aeg_hom``
     - 13,190
     - 121.0 to 330.2
     - 65.9 to 176.7
   * - ``aeg_lnk``
     - 25,212
     - 247.0 to 258.7
     - 131.2 to 146.6
   * - ``aeg_rfa``
     - 19,253
     - 180.2 to 428.8
     - 108.0 to 244.9
   * - ``aeg_rqt``
     - 26,151
     - 283.4 to 534.7
     - 161.3 to 303.1
   * - ``aeg_top`` (whole bridge)
     - 90,619
     - 450.2 to 706.5
     - 274.2 to 439.1

With the minimum delays counted from the clock port, hold repair on the
design before the home's snoop channels, the filter's set reservations and
the requester's grant registers inserted 9,167 hold buffers in ``aeg_hom``,
10,951 in ``aeg_rfa``, 24,282 in ``aeg_lnk`` (13.5% of its area) and 43,134
in ``aeg_rqt``, whose repair stopped at -413 ps. The table above has 3,757,
2,139 and 8,805, and the layout of ``aeg_rqt``, which did not pass routing,
inserted 9,165. Without the 10 ps hold margin, ``aeg_lnk`` had ended
4.22 ps short of hold at BC on an input path after routing.

.. list-table:: Run time and memory of the layouts (``make pnr``, shared machine)
   :header-rows: 1

   * - Unit
     - Threads
     - Time, synthesis to the end of the run (min)
     - Peak resident size (MiB)
   * - ``aeg_cfg``
     - 2
     - 2
     - 390
   * - ``aeg_rse``
     - 2
     - 2
     - 403
   * - ``aeg_snp``
     - 2
     - 4
     - 719
   * - ``aeg_biv``
     - 2
     - 5
     - 453
   * - ``aeg_hom``
     - 2
     - 6
     - 1,496
   * - ``aeg_lnk``
     - 2
     - 7
     - 2,081
   * - ``aeg_rfa``
     - 2
     - 12
     - 2,511
   * - ``aeg_rqt``, stopped after detailed routing
     - 2
     - 18
     - 3,958
   * - ``aeg_top``, stopped after detailed routing
     - 4
     - 24
     - 9,348

``aeg_rqt`` (186,445 cells after synthesis, 236,239 with its sixteen
``fakeregfile_128x64`` after global routing, utilization 0.447, a die of
about 281 um a side) has no passing layout. It was laid out once under these
budgets, with its pins four tracks apart. Timing was met after the clock
tree (setup slack 77.9 ps, hold slack 11.3 ps, 6,546 hold buffers inserted)
and after global routing (setup 124.0 ps from ``rfa_qry_addr_p2`` straight
to ``rqt_line_busy_p2``, hold 10.1 ps, 2,619 more hold buffers). The router
left 2,664 DRC violations and unrouted nets, so the run stopped after
detailed routing and has no final timing report. Of the violations, 86% are
on M4, nearly all spacing, end-of-line and short faults, and they lie within
about 60 um of the left and right die edges, where the macro placement puts
the register files of the line buffers a few micrometres from the edge. The
unit's pins sit on M4 along the same edges, and each register file carries
212 pins on M4 along one side. Earlier layouts with pins one track apart or
with a 10 um macro halo ended the same way. Placing the register files away
from the die edges, with their pins facing the core, has not been tried.

Whole bridge
~~~~~~~~~~~~

The whole bridge was laid out once under these budgets (``make pnr
UNITS=aeg_top NUM_CORES=4``, 492,760 cells and 44 macros after synthesis,
592,997 cells after global routing, a die of about 534 um a side), with its
pins four tracks apart. It is the only layout that times the paths between
units, among them the local request that crosses the link, the requester and
the home in one cycle. The clock tree reached the registers 450.2 to 706.5
ps after the port at WC and 274.2 to 439.1 ps at BC, which spreads the
registers over 256 ps at WC. After the clock tree the worst setup slack was
78.1 ps and the worst hold slack 17.4 ps, with 4,097 hold buffers inserted.
After global routing, with 12,385 more hold buffers, every setup path was
met, among them the local request, and the worst had 78.4 ps to spare inside
the requester's transmit stage. One hold path missed by 10.6 ps at WC. That
path runs from the read data of a writeback register file of ``aeg_rqt``
through two cells, one of them a hold buffer, to the write data of a
line-buffer register file of ``aeg_snp``, and the clock reaches the two
macros 497.7 and 810.1 ps after the port. The router left 1,460 DRC
violations and unrouted nets, so the run stopped after detailed routing and
the whole bridge has no signed-off timing. Of the violations, 1,131 lie
within 100 um of the top-left corner of the die, most of them spacing,
end-of-line and short faults on M4 and M6, where the macro placement packs
the register files of ``aeg_rqt``, ``aeg_hom`` and ``aeg_snp``. Another 263
are open wire ends spread over the die. The run took 24 minutes from
synthesis to the end of detailed routing with four threads and a peak
resident size of 9.1 GiB.
