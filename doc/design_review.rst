Design review
=============

The plan of the bridge was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported only the
faults they could show. A second reading of the plan against the requirements
found five more cases (SR-1 to SR-5). Faults found later in the design itself
are listed as IF-1 onward. The learning wait, the reservation release wake, the
late line search of the home and the requester's line check were reviewed
the same way after they were added (CR-1 to CR-3). So were the passing of set
reservations to the oldest waiter, the home's early memory read, the filter
arbiter and write-buffer changes, the link's registered local room, the snoop
responder's early tracker pick and the requester's registered picks (CR-4).
The home's snoop channel per destination, its arrival stage, the applied
reservation decisions with their resolution hold and slot reservations, and
the additions from the protocol models were reviewed from the specification
alone (CR-5 to CR-9). Every fix below is part of the
specification. The last column names the test or model run that covers the
case, or says plainly that none does yet.

Tests are named as bench/test (``make test`` runs them, list in
``dv/tests/tests.txt``). Model runs are those of ``make model``
(see the protocol model document).

.. list-table:: Findings
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A replayed RdOwn drops its completion, which held the only copy of
       a dirty line returned by a snoop. The home had not written it, so the
       replay reads stale memory.
     - data corruption
     - The home writes every dirty snoop response to memory before the line
       is released, and grants E, never M.
     - top/dr01_dirty_replay, top/random_2s, hom unit bench; message model
       switch MC-3
   * - DR-02
     - A writeback tracker waiting for WbGo gives its dirty data to two
       snoops in turn, so a stale copy reaches the second requester.
     - data corruption
     - The first snoop takes the data and marks the tracker given. Later
       snoops get none, and the WbData is sent cancelled. The home asserts
       at most one dirty response per request.
     - top/dr02_given, home checker; message model switch MC-2
   * - DR-03
     - A same-set op in the next cycle misses the previous op's pin, slot
       allocation and contents, so a pinned entry can be evicted.
     - inclusion broken, then data corruption
     - An op to the same set as the op directly ahead waits one cycle in P0,
       and all forwarding comes from registered state.
     - rfa/same_set, top/mc6_pin; pipeline model switch MC-6 (confirmed)
   * - DR-04
     - The replay mark was taken before the snoop's own lookup, so a read in
       P2 reads Private, goes unsnooped, and two sockets hold the line in E.
     - data corruption
     - The mark is taken from the snoop's own result, so pipeline order
       decides the race.
     - top/dr04_sweep, top/downgrade_race_2s, top/downgrade_race_3s,
       top/replay_count; pipeline model switch MC-7 (not reachable in the
       model yet)
   * - DR-05
     - The only pinning tracker of a set retires while a miss is in flight.
       The miss then parks and no later event wakes it.
     - deadlock
     - Wake events are compared with the ops in P0 to P3, and a parked
       tracker re-enters after 256 cycles.
     - rfa/wake, top/mc8_wake; pipeline model switch MC-8
   * - DR-06
     - Five dirty BackInv responses with four writeback trackers kept. The
       fifth cannot be accepted and blocks the snoop responses behind it.
     - deadlock
     - A BackInv is sent only when a writeback tracker is reserved for its
       line, and LLC responses are tagged and may return in any order.
     - top/dr06_backinv_dirty, top/victim_backinv
   * - DR-07
     - The mode change waited for an empty pipeline after stopping
       ``llc_req``, which lasted well past 32 cycles.
     - budget miss
     - Every op carries the mode and epoch sampled at P0, and the switch
       flips between two cycles with no stop.
     - perf/mode_stop, which meets the limit since the home sends a read's
       snoops to every socket of its set independently (IF-8)
   * - DR-08
     - A leave flush misses a region allocated behind it by a read accepted
       before the leave, so the socket reports Departed while holding a line.
     - data corruption
     - The flush starts only after every read tracker of the leaving socket
       has retired.
     - top/mc4_leave_read, top/departed_llc; message model switch MC-4
       (confirmed)
   * - DR-09
     - A socket reset alone never gets credits back, because its peer never
       answers the initialization flit.
     - deadlock
     - A port that is up and receives an initialization flit answers with
       one of its own.
     - top/mc4_leave_read, top/leave_join; message model switch MC-5
   * - DR-10
     - Home trackers and credits sized by the round trip instead of the
       credit loop carry half the reads that 0.85 lookups per clock need.
     - target miss
     - Credits are queue slots sized by the credit loop (16 read, 8
       writeback, 16 snoop per remote socket) and trackers are shared pools
       behind the queues.
     - perf/throughput
   * - DR-11
     - The latency walk left out P0 and came to 7 cycles.
     - target miss
     - A new request bids in P0 in the cycle after acceptance beside its line
       search, and is cancelled if an older tracker of its line turns up.
     - top/latency
   * - DR-12
     - A leave stops the leaving socket's reads far longer than 32 cycles.
     - budget miss
     - Software stops the leaving socket's cores first. The 32-cycle limit
       applies to the sockets that keep running.
     - perf/mode_stop (the member-mask change, measured on the sockets that
       keep running), top/leave_join
   * - DR-13
     - An entry with a valid bit is 96 bits and fills the 768-bit row.
     - minor
     - Invalid is a region state, so an entry is 95 bits and a row has 8
       spare bits, which hold the replacement pointer.
     - rfa unit bench (final filter contents compared entry by entry)
   * - DR-14
     - Two-entry write buffers stall about 4.5% of cycles at one op per
       clock.
     - minor
     - Four-entry write buffers.
     - rfa/random_busy (write buffers never overflow, checked by assertion),
       perf/throughput
   * - IF-1
     - The APB slave completed reads while the registers were in reset and
       in the synchronizer cycles after it, so a port accepted transfers
       with the logic behind it in reset.
     - rule broken
     - ``pready`` stays low until the synchronized reset has ended, for
       reads and writes, and the first transfer completes on the third
       edge after ``rst_n`` rises.
     - top/reset_first_cycle, top/regs; assertion of ``pready`` against
       the unit's reset
   * - IF-2
     - A leaving socket reported Departed with LLC snoops and BackInvs
       still outstanding. A SnpInv clears the presence bit at lookup, so
       the flush can miss a line that the LLC still holds, and a count
       taken only from ``llc_snp`` misses a SnpInv that still waits for the
       LLC port.
     - inclusion broken
     - Departed waits until every back-invalidation slot is free and a
       count of LLC work owed is zero. A snoop is counted from its lookup
       result and a BackInv from ``llc_snp``, and each LLC response takes
       one off.
     - top/departed_llc, top/leave_join; assertions that Departed follows
       the drain, that no LLC snoop is sent while departed and that the
       count never wraps
   * - SR-1
     - A snoop to a line whose BackInv is outstanding is answered I before
       the BackInv response with the dirty data, so the home grants the
       stale memory copy.
     - data corruption
     - The LLC returns responses for one line in the order the snoops and
       BackInvs were sent (LLC port rules). The LLC model reorders only
       across lines.
     - top/backinv_meets_snoop, top/llc_order, and top/selftest_line_order,
       which shows the check fires when the LLC breaks the rule; message
       model switch MC-1
   * - SR-2
     - A home read tracker is freed while its memory write is still waiting
       for ``mem_req``. A new request reuses the line buffer row, and the
       write stores another line's data.
     - data corruption
     - A read tracker and its row free only when the completion has been
       sent and the memory write has been accepted.
     - hom/mem_write_stall
   * - SR-3
     - A pin or slot search in P1 misses the result of a same-set op two
       cycles ahead.
     - data corruption
     - The pin, busy and slot searches run in P2, the free-slot check in P3,
       and the filter adds the op on the result bus to its P2 answers.
     - rfa/same_set (miss behind a hit, snoop behind an evicting miss),
       top/mc6_pin; pipeline model switch MC-6 (confirmed)
   * - SR-4
     - Hits by a stream of new reads keep the only active way of a set
       pinned, so a parked read or a way sweep never finishes.
     - starvation
     - The first read refused for pinned ways, or a sweep that must revisit
       the set, reserves the set (4 reservations). Other local reads of the
       set get Retry until the holder is served, while snoops, evictions,
       merges and replays go on, so the holder is served at its first lookup
       after the pins present at the take have retired. Reads other than the
       holder are not bounded.
     - rfa/reserve, rfa/reserve_sweep, rfa/random_starve (hold time of every
       reservation and the drain of every waiting read checked),
       top/pin_progress
   * - SR-5
     - A departure sweep still running when its socket rejoins erases the
       sharer bits that the socket's new snoops set.
     - data corruption
     - An APPLY that adds a socket back is held until any departure sweep
       for that socket has finished. Request acceptance continues.
     - top/leave_join
   * - IF-3
     - A CompAck for a blocked-line entry whose read has not yet sent
       CompData, or a snoop response from a socket whose snoop has not yet
       left, is taken as the awaited message. A stray CompAck then releases
       the line while its owner still completes it.
     - two owners of a line, on a protocol error
     - An entry waits for CompAck only from the cycle after its CompData
       leaves, and a read tracker waits for a socket's response only once
       that snoop has left. Anything else is dropped and reported as
       UNEXPECTED.
     - hom/unexpected, hom/random_unexpected
   * - IF-4
     - The home and the requester dropped a message for a tracker that was
       not waiting for it without any report.
     - error lost
     - Both units drop such a message, report UNEXPECTED with the source
       socket, opcode and address, and change no tracker.
     - top/unexpected, hom/unexpected, hom/random_unexpected
   * - IF-5
     - The requester kept one request queue for every home, so a request to
       a home without credits held back the requests to every other home.
     - one link stops the socket
     - One request head per home and class, each offered only while the
       link reports room for it.
     - top/stalled_home
   * - IF-6
     - Reads in the link layer could index past the end of their arrays,
       where simulation gives X and a netlist any value, so the two could
       disagree.
     - equivalence check fails
     - The reads are guarded or one-hot, and the synthesis lint fails on
       any such read.
     - ``make elab``
   * - IF-7
     - A credit-return error is found a cycle later than an error of the
       flit itself, so of two flits with errors on two ports in consecutive
       cycles the later one was captured in ``ERR_INFO``.
     - wrong error captured
     - Receive errors wait one cycle, so link errors are captured in flit
       order, and in port order for one cycle.
     - top/link_errors_ports
   * - IF-8
     - The home sent one snoop message per cycle, to the lowest socket left
       on the read's list. A read with three sockets in its snoop set held
       the snoop port for three cycles, and a copy waiting for the room of
       one stalled link held the port, and every other snoop of the home,
       until that link took it. Under the packet workload with requests in
       40% of cycles every read tracker of the homes filled with reads whose
       snoops were not yet sent, and ``llc_req`` stopped for 93 cycles at
       the way-mask reduction.
     - budget miss (mode-change stop), and one link stops every snoop of a
       home
     - The home sends a read's snoop to each socket of its set on a channel
       of that socket's own, with a round-robin pick, a pick register, an
       output register and a skid per destination. Several copies can leave
       in one cycle, and a destination without room or credit holds back
       only its own copies.
     - hom/snoop_stall (one destination held for 1,500 cycles while the
       others are ready, for a remote socket and for the home's own),
       hom/random_snoop_stall, perf/mode_stop; checker assertions
       ``a_snp_once``, ``a_snp_all_sent`` and ``a_snp_owner`` on every home
   * - IF-9
     - Socket 1 reads X of a new region, homed on socket 0, and its fill is
       accepted. While the tracker waits for CompAck and its probe merge,
       socket 0's RdOwn of X sends a SnpInv. The lookup found the tracker
       outstanding and kept the presence bit, and the LLC snoop then took
       the line. The bit stayed set until the entry was replaced, every
       snoop of X reached the LLC, and every response reported the region
       present, so no other socket could relearn Private.
     - filter imprecision (no data wrong)
     - A SnpInv keeps the presence bit only for a read tracker of the line
       that has looked up and has had no fill accepted, which covers the
       upgrade race where the SnpInv reaches the LLC ahead of the fill. A
       SnpInv ordered after the read follows its CompAck.
     - top/snpinv_after_fill (socket 0's RdOwn of X from 24 cycles before to
       24 after socket 1's fill, with either socket as the home, 98 cases;
       with the former rule 20 of them fail, all with socket 1 as the home)
   * - IF-10
     - The constraints gave 400 ps at the bridge's ports and 300 ps between
       units, but the partner's or neighbour's register may clock 50 ps
       later at launch or earlier at capture. Every port path was signed off
       with 50 ps more setup slack than the interface gives it, and a path
       from input to output with 100 ps more. The layout estimate of the
       full-size synthesis also credited inputs with its own clock tree.
     - timing sign-off optimistic
     - The maximum delays are 450 ps at the bridge's ports and 350 ps
       between units, and the full-size synthesis sets the clock latency to
       zero so that its estimate counts the port delays from the registers'
       clock.
     - ``make synth`` (layout estimate) and ``make pnr`` of every unit and
       of the whole bridge under these budgets (README, Measured results)
   * - CR-1
     - A read and a writeback of one line are taken by the home in the same
       cycle. The line search runs a cycle later and leaves out the entries
       taken in the arrival cycle, so each would miss the other, both would
       own the line, and the WbGo could overtake the read's snoop so that
       the read returns stale memory.
     - data corruption
     - None needed in the design, which already compares the two lines in
       the search cycle and queues the writeback behind the read. The
       microarchitecture notes now state it.
     - Checker assertion ``a_wb_same_line`` on every home in every test.
       How often the case occurs in the tests was not measured.
   * - CR-2
     - The result-bus table gave Retry only for a missing victim or a
       reserved set, so a check written from it fails on a read that waits
       for the learning read of an Unknown entry.
     - specification error
     - The table names the learning wait as a cause of Retry.
     - rfa/learn_wait, top/learn_burst_4s
   * - CR-3
     - The local loopback holds no queue. While every read tracker of the
       local home is busy, a local request offered on ``rqt_req`` is not
       taken and stays in the requester's hold register, so requests to the
       other homes wait behind it for about a remote round trip.
     - throughput loss under a saturated local home
     - The link holds a local request queue per class (5 reads and 5
       writebacks) with a bypass while it is empty. The local room bits
       give its free entries, and a local request is never refused while
       its bit is high.
     - Covered by top/local_home_block
   * - CR-4
     - Three reservations are held and one is free. A waiting read W is
       refused a take because the registered pick still holds a record that
       left in the cycle before, and W's own record is inserted. In the next
       cycle the registered pick holds neither record, so a younger read Z of
       another unreserved set takes the free reservation ahead of W. A
       resolution that frees a pending reservation in the cycle of W's insert
       opens the same window.
     - ordering rule broken, no bound miss shown
     - A take waits in the cycle after a record insert, and an insert holds off the resolution for a cycle, so the picks always hold every record. Checker assertion ``a_rsv_take_first``.
     - rfa/rsv_take_order (the second route). The first route is covered by the assertion only, and the random tests never reach the case.
   * - CR-5
     - Four reservations are held and an older waiter of a set without a
       reservation exists. Two holders are released one cycle apart and
       both entries are left pending, so two resolutions are due together.
       A single count of due cycles restarted at the first resolution, so
       the hold dropped and the second waited for a fresh count of 16. Even
       with the hold kept, each resolution is a change and needs two quiet
       decisions after it, so the second comes at least 23 cycles after it
       became due. The stated bound of 21 cycles, the 22 cycles per
       hand-over in the waiting bound and "one per cycle" were wrong.
     - bound miss
     - Each reservation counts its own due cycles, and the hold stays up
       while any due resolution has counted 16. A resolution with k made
       ahead of it comes within 21 + 3k cycles, so within 30, and the
       waiting bound uses (n + 2)(H + 31) and 113 (H + 31). Resolutions are
       stated to be at least three cycles apart. The model and the bench
       checks use 30 cycles and a hold of at most 15.
     - rfa/starve_resolve seeds 1 to 6 (the directed case of two due
       reservations, and the random part, where the longest resolution
       wait is 23 to 27 cycles). With the former single count the test
       fails on seeds 1 to 6, first in the directed case.
   * - CR-6
     - A read of a pinned set takes no reservation because a record was
       made in the cycle before, so a free reservation is due for its
       record. The hold rises, and the read re-enters just before it and
       allocates, which removes the record. The text kept the hold until
       the resolution was made, which never comes, so the filter would stop.
     - deadlock (in the specification only)
     - None needed in the design, which already ended the hold when nothing
       was due. The specification now ends the hold when no overdue
       resolution is still due, and the count restarts.
     - rfa/starve_resolve (directed case of a waiter that allocates during
       the hold). A bench model that keeps the hold until a resolution
       fails it.
   * - CR-7
     - Read B of line X is taken by the home in cycle t and WbReq W of X in
       cycle t+1. B's entry and tail are written at the end of t+1, and the
       microarchitecture notes said that W's search in t+2 leaves out the
       entries taken in W's arrival cycle, which read as leaving out B. W and
       B would then both own X, the WbGo could overtake B's snoop, and B
       would return stale memory. Read then read (two E owners) and WbReq
       then read would fail the same way.
     - specification error (data corruption in a design built from the
       text)
     - None needed in the design, whose search masks only the entry and
       writeback tracker staged in the search cycle, which belong to the
       requests taken in the same cycle as the searched one. The
       specification now states the rule under Home line search. The
       search reads the entries and tails written at the end of the arrival
       cycle and leaves out only the requests of that cycle, which the line
       compare covers. The microarchitecture notes say the same.
     - hom/arrival_rd_rd, hom/arrival_rd_wb, hom/arrival_wb_rd (pairs 0, 1
       and 2 cycles apart, which fail on a copy whose search also leaves
       out the previous cycle's arrivals); the blocked-line proof, which
       fails on that copy as well; checker assertions ``a_rd_hit_of_taken``
       and ``a_wb_hit_of_taken`` on every home
   * - CR-8
     - The arbiter bounds leave out the cycles of a resolution hold, but T
       still gave the wait for ``rqt_rpl`` as 17 cycles for each read ahead,
       so a hold within that wait made T, and through it H, too small.
     - minor (stated bound wrong)
     - T includes the held cycles that fall in the wait. The arbiter text
       says that a wait lasts its counted cycles plus the held ones. The
       starvation assertions of the filter checker counted held cycles too
       and fired in rfa/random_slots seed 2 once a hold could last past one
       resolution. They now leave held cycles out, as the arbiter checker
       already did.
     - The bench measures T in cycles, held ones included, and checks the
       arbiter bounds without them. rfa/starve_resolve requires a channel
       wait that spans held cycles (up to 12 in seeds 1 to 6), and
       rfa/random_slots seed 2 runs the assertions through such waits.
   * - CR-9
     - The microarchitecture notes still described one snoop pick that sends
       a read's snoop to the lowest socket left on its list. Built that way,
       a stalled socket 1 holds back the copies of that read to sockets 2
       and 3, and the snoops of other reads behind them, against the
       specification's Snoops and Home snoop channels.
     - documents disagree
     - The home section of the microarchitecture notes describes one pick,
       pick register, output register and skid per destination socket.
     - hom/snoop_stall, top/snoop_split_3s and top/snoop_split_4s (one
       socket's links stalled far longer than the others, with a cover point
       for copies of one read leaving in different cycles)

Cases of the CR-4 review that held: a waiter that retires, is reset or is
replayed while it holds a record; a reservation passed to a waiter whose own
op is in flight; a holder that parks on its own region's slot; a sweep
holder; two releases in consecutive cycles; the waiter queue full (112
records for 96 trackers and 16 sweep sets); four holders all waiting for a
slot; a mode change while reads wait; the waiting bound recomputed from its
terms; a discarded early memory read and its re-read on one tag, a response
after the tracker is freed, a writeback's memory write in flight and the
blocked-line table full; the 16-cycle and 24-cycle arbiter bounds, ops passing
to other banks and the write-buffer reserves; no loss or duplication in the
five-entry local queue; and the requester's registered free, fill, response
and writeback-search picks. One case was left undecided: a writeback search
that finds a tracker after its WbGo would give dirty data twice, but no
message sequence that reaches it was found, because the home serializes the
line.

Cases of the CR-5 to CR-9 review that held: a read snooping three sockets
with one link stalled while another read of its region is snooped to the
same sockets, under both settings of the replay rule; two reads of one line;
the unexpected-response rule per channel; the local channel, which has no
queue; copies queued to a leaving socket, which are answered I from its
flushed filter; ``CNT_HOME_SNOOP`` with four events in a cycle; a CompAck of
the predecessor in the arrival, search or result cycle; a read and a
writeback taken in one cycle; the blocked-line table full with the staged
entry counted as taken; the five-entry local queue; a pass with picks three
cycles old; the slot wait of the waiting bound; the effect of the hold on
0.85 lookups per clock (no set of the target mix has every way pinned); an
early memory read answered after CompData, and a dirty response arriving
before either answer of a discarded early read; and a resolution given to a
parked holder after the last pin of its set retired.
