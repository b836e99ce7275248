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
sends wake events.

The pool keeps 8 trackers for ``llc_wb`` and 4 for back-invalidation as
guaranteed minimums, counted against what each class already holds, so reads
stop at 84 outstanding while no writeback is in flight. The free trackers
offered to the three sources are registered, picked from the trackers that
stay free after the cycle's acceptances. This is the same set that the
registered room counts, so the picks are distinct whenever the sources may
accept together.

Every pick over the trackers (lookups, re-entries, merges, requests,
responses, fills and retirements) works on a candidate vector registered in
the cycle before, less the tracker taken in that cycle. A tracker therefore
bids one cycle after it enters a state, and the pick never waits for the
next-state logic of the trackers.

Line order is kept by a 96 by 96 matrix (``aeg_rqt_dep``) of older trackers of
the same line, written in the cycle after acceptance and cleared as trackers
retire. A tracker enters the filter pipeline only when its row is empty. A new
read bids on ``rqt_req_op`` in the cycle after acceptance and is cancelled in
P1 when its row turns out not to be empty. Because a tracker looks up only
after every older tracker of its line has retired, at most one request per
line is ever waiting to be sent, and the request side needs no ordering of
its own.

Requests wait in eight head registers, one for each home and class (read or
writeback). A tracker bids for its head only while the head is free, and a
head is offered on ``rqt_req`` only while its ``lnk_req_room`` bit is high,
round-robin over the heads. A home without credits therefore holds one
request in its head and never holds back the others. A lookup result whose
home has room goes to ``rqt_req`` in its own cycle when no head is ready,
which keeps the local miss at 6 cycles. A request that is offered and not
taken, which the room rule allows only after a port is reinitialized, is kept
in a hold register and offered again before anything else. Because the home's ready arrives late in
the cycle, trackers learn that their request was taken one cycle later.

The requester keeps two line buffers of 128 by 512 bits instead of one,
because CompData and a dirty back-invalidation response can both arrive in
every cycle and neither can be held back. The fill buffer is written by
CompData and read by fills. The writeback buffer is written by
back-invalidation responses and by ``llc_wb``, and its read port is shared by
WbData and writeback-search answers with alternating priority. A WbData that
needs the buffer bids only while the port is offered to responses, which is
decided from the registered head of the search answer queue. When an
``llc_wb`` write meets a back-invalidation write, the ``llc_wb`` data waits in
a holding register and ``llc_wb_ready`` drops for one cycle. Responses leave
through an output register backed by a skid register, so a pick waits only
for an empty skid register and the link's ready stays off the picks.

A read retires at its merge result, or at the CompAck handshake when no merge
is needed, and pulses ``rqt_wake_*`` in the next cycle. A parked read
re-enters after 128 to 256 cycles from a shared tick when no wake event
arrives. A mark and a CompData in the same cycle drop the completion and
replay the request. The writeback search also finds a tracker after WbGo if
its data has not been given, and the WbData is then sent cancelled.

A CompData or WbGo whose tracker is not in the state that waits for it (or
that names no tracker) changes nothing, and is reported on ``rqt_err`` in the
next cycle with code UNEXPECTED. The source socket, opcode and line address
bits 21:0 form the info. The address is not compared with the tracker's.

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

The requester still misses the clock. After the third round its worst path
runs from a request head's valid bit through the free-head mask, the
96-tracker request pick and the record select into the head register, and
its ten worst endpoints are all bits of that register. Registering the pick before the head is
written would take the select and the head decode off that path. A single
run's figure is not exact: the starting point measured -398.2 ps, where an
earlier run of a nearly identical requester had measured -230.9 ps.

Filter array and pipeline (aeg_rfa, aeg_rse)
--------------------------------------------

The result of P3 is registered in a write stage (P4) and written into the
bank's write buffer from there, so the next-state logic does not reach the
buffer in the same cycle. An op three behind a same-set op takes its row from
the P4 register in P1, the P2 merge covers the op two behind, and the same-set
wait covers the op directly behind. Each bank has a four-entry write buffer of
full rows, merged per set, so a set has at most one entry. A bank counts as full when its entries plus its ops in
P1 to P3 reach four, and the arbiter then holds ops to that bank. The
starvation guard marks a source urgent after 6 cycles of waiting and serves
the oldest urgent source first, which keeps every grant within 16 cycles.
Replacement ranks the ways by an exact presence count. Sums of four-line
groups are formed in P1 and the adder tree finishes in P2. The counts of the
row written last are kept in P4 and updated by one bit, and the two candidate
rows are ranked separately and selected by the same-set match. A slot given to a
victim is held as taken for three cycles, until ``biv_free_mask`` shows it
busy. On an allocation the replacement pointer moves to the way after the one
allocated.

Home serializer (aeg_hom)
-------------------------

One read and one writeback can be taken per cycle. A read takes its
blocked-line entry when it arrives, and that entry is its place in the line's
queue. A tracker whose previous memory write is still waiting for its
acknowledge keeps its memory tag busy, so its next read waits for the
acknowledge, and allocation prefers trackers with no tag outstanding.
``mem_rsp_ready`` drops for one cycle while a SnpData or WbData line is
written into the line buffer, which has one write port. A read and a
writeback of one line offered in the same cycle are ordered read first.

Snoop responder and back-invalidation (aeg_snp, aeg_biv)
--------------------------------------------------------

Snoop trackers issue their filter ops in the order they were taken. A
writeback search that cannot be issued in its cycle waits in a holding
register. Dirty data from the LLC or from a writeback tracker is kept in a
64-row buffer until the response leaves. The LLC snoop port alternates
between snoops and BackInvs when both wait.

A back-invalidation slot reserves writeback trackers and sends BackInvs as two
decoupled steps, each one per cycle and round-robin over the slots, lowest
line first, so a busy LLC port never stalls reservations. A sweep that meets a
set with work left puts it into a 16-entry revisit queue and retries it after
at least 32 cycles. Sweep starts that arrive while a sweep runs are queued.

Link layer (aeg_lnk)
--------------------

Each transmit port stages messages per class (4 reads, 4 writebacks, 4
snoops, 8 responses, 4 data messages) and fills a header with up to three of
them, choosing classes in an order that rotates after each header. Credit
returns ride on every header, and a credit-only header is sent whenever
returns wait and no message can go. Each receive port unpacks one header flit
per cycle into the credited queues and into two four-entry response queues,
one for the home and one for the requester. Local and remote responses join
the unit channels through a round-robin merge with one register.

Configuration (aeg_cfg)
-----------------------

The member mask follows the ``socket_present`` strap until the first clock
after reset. Sweep starts are issued one at a time, at least three cycles
apart and only while no sweep is busy. Writing 0 to ``LEAVE`` cancels a leave
that has not finished.
