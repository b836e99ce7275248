Aegirine-SF interface specification
===================================

Aegirine-SF connects one socket's last-level cache (LLC) and memory to the
links towards the other sockets of a two-to-four-socket system. Each socket has
one bridge, which is both the socket's requester agent and the home agent for
the memory behind it. The bridge keeps an inclusive filter of 8,192 entries,
each covering a 4 KB region, so it can send misses to regions that no other
socket holds with no snoops, and answer incoming snoops to absent lines without
the LLC.

This document specifies everything that is visible at the ports and registers,
and the interfaces between the eight units of the design. The testbench and the
reference model are written from it.

Clock and reset
---------------

The block has one clock (``clk``, 600 MHz in the reference ASAP7 flow) and one
active-low asynchronous reset (``rst_n``). The reset is asserted at once and
deasserted internally through a two-stage synchronizer, so internal logic
leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises and
takes its first new values on the third.

After reset the filter is invalidated by an initialization walk of 256 cycles
(all four banks in parallel). Every ready output of an input channel
(``llc_req_ready``, ``llc_wb_ready``, ``llc_snp_rsp_ready``, ``mem_rsp_ready``
and ``lnk_rx_ready``) is low while the block is in reset and until the walk has
finished, and no output channel is valid then. ``STATUS.INIT_DONE`` reads 1
once the walk has finished.

The APB slave holds ``pready`` low while ``rst_n`` is low and until the
synchronized reset has ended, for reads and writes alike, so no transfer
completes while the registers are in reset. The first transfer can complete on
the third rising edge of ``clk`` after ``rst_n`` rises. A transfer whose access
phase starts earlier is extended with wait states until that edge and then
completes normally, a read returning the reset values. When ``rst_n`` rises
within the setup or hold window of an edge, the synchronizer may count that
edge or not, so the first completion can come one edge later.

A reset returns the whole block to its reset state: every tracker is free, the
filter is invalid, credits are reinitialized over the links and the registers
take their reset values. A system is normally reset as a whole. A leaving socket reports Departed only when none of its trackers is
allocated and no LLC snoop or BackInv is outstanding, because a SnpInv clears
the presence bit at lookup while the LLC may still hold the line. A lone socket
may be reset only after it has left the system and while no other socket sends
it traffic, and only if it homes no memory in use.

Every port is timed against the clock as it arrives at the bridge's registers.
A partner on the far side of a port (the LLC, the memory controller, the
die-to-die adapter or the APB master) launches from and captures into a
register whose clock arrives within 50 ps of the bridge's registers, and keeps
at most 400 ps of the period between that register and the port. An input of
the bridge may therefore change up to 450 ps after the edge at the bridge's
registers, and an output must be at the port 450 ps before the next edge. The
partner's outputs change no earlier than 60 ps after its clock edge, and its
inputs pass through at least 50 ps of wire and gates ahead of its register, so
an input of the bridge may change 10 ps after the edge and an output of the
bridge from the edge on. The straps and ``rst_n`` have no timing relation to ``clk``.

Ports
-----

Every channel is a valid/ready channel. A transfer takes place on a rising
edge of ``clk`` where both valid and ready are high. Once valid is raised, the
sender must keep valid and the payload stable until the transfer. Ready may
depend on valid. Widths are in bits. A line is 64 bytes and moves as one
512-bit beat, byte 0 in bits 7:0.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``socket_id``
     - in
     - 2
     - Strap, this socket's number
   * - ``socket_present``
     - in
     - 4
     - Strap, reset value of the member-socket mask
   * - ``llc_req_valid``, ``llc_req_ready``
     - in, out
     - 1, 1
     - LLC miss request
   * - ``llc_req_opc``
     - in
     - 1
     - 0 RdShared, 1 RdOwn
   * - ``llc_req_addr``
     - in
     - 42
     - Line address (PA[47:6])
   * - ``llc_wb_valid``, ``llc_wb_ready``
     - in, out
     - 1, 1
     - LLC eviction
   * - ``llc_wb_opc``
     - in
     - 1
     - 0 EvictClean, 1 WbDirty
   * - ``llc_wb_addr``
     - in
     - 42
     - Line address
   * - ``llc_wb_data``
     - in
     - 512
     - Line data (WbDirty only)
   * - ``llc_rsp_valid``, ``llc_rsp_ready``
     - out, in
     - 1, 1
     - Fill to the LLC
   * - ``llc_rsp_addr``
     - out
     - 42
     - Line address of the fill
   * - ``llc_rsp_state``
     - out
     - 2
     - Granted state, S (1) or E (2)
   * - ``llc_rsp_data``
     - out
     - 512
     - Line data
   * - ``llc_snp_valid``, ``llc_snp_ready``
     - out, in
     - 1, 1
     - Snoop to the LLC
   * - ``llc_snp_opc``
     - out
     - 2
     - 0 SnpShared, 1 SnpInv, 2 BackInv
   * - ``llc_snp_addr``
     - out
     - 42
     - Line address
   * - ``llc_snp_tag``
     - out
     - 9
     - Tag, returned in the response
   * - ``llc_snp_rsp_valid``, ``llc_snp_rsp_ready``
     - in, out
     - 1, 1
     - LLC snoop response
   * - ``llc_snp_rsp_tag``
     - in
     - 9
     - Tag of the snoop answered
   * - ``llc_snp_rsp_state``
     - in
     - 2
     - State the LLC found: I (0), S (1), E (2), M (3)
   * - ``llc_snp_rsp_data``
     - in
     - 512
     - Line data, meaningful when the state is M
   * - ``mem_req_valid``, ``mem_req_ready``
     - out, in
     - 1, 1
     - Memory request
   * - ``mem_req_write``
     - out
     - 1
     - 1 write, 0 read
   * - ``mem_req_addr``
     - out
     - 42
     - Line address
   * - ``mem_req_tag``
     - out
     - 6
     - Tag, returned in the response
   * - ``mem_req_data``
     - out
     - 512
     - Write data
   * - ``mem_rsp_valid``, ``mem_rsp_ready``
     - in, out
     - 1, 1
     - Memory response
   * - ``mem_rsp_tag``
     - in
     - 6
     - Tag of the request answered
   * - ``mem_rsp_write``
     - in
     - 1
     - 1 write acknowledge, 0 read data
   * - ``mem_rsp_data``
     - in
     - 512
     - Read data
   * - ``lnk_tx_valid``, ``lnk_tx_ready``
     - out, in
     - 3, 3
     - Transmit flit valid and ready, one bit per link port
   * - ``lnk_tx_flit``
     - out
     - 768
     - Transmit flits, port k in bits [256k+255:256k]
   * - ``lnk_rx_valid``, ``lnk_rx_ready``
     - in, out
     - 3, 3
     - Receive flit valid and ready, one bit per link port
   * - ``lnk_rx_flit``
     - in
     - 768
     - Receive flits, port k in bits [256k+255:256k]
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB4 write data, strobes, protection (ignored)
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Addresses and homes
-------------------

Physical addresses are 48 bits and every port carries line addresses
(PA[47:6], 42 bits). A region is 4 KB and holds 64 lines. The region number is
PA[47:12] and the line within the region is PA[11:6]. The filter bank is
PA[13:12], the set is PA[21:14] and the tag is PA[47:22].

The home socket of a line is ``HOME.MAP[PA[s+1:s]]``, where s is ``HOME.SHIFT``.
Software must set s to 12 or more, so every line of a region has the same home,
and must not change ``HOME`` while traffic runs.

Link port k connects to the k-th other socket in ascending socket order. Socket
1 of a two-socket system uses port 0 for socket 0, and socket 2 of a
four-socket system uses ports 0, 1 and 2 for sockets 0, 1 and 3. The other
sockets are counted over the socket numbers 0 to 3, members or not, so socket 0
of a system of sockets 0 and 2 uses port 1 for socket 2. Unused ports stay
idle.

LLC port
--------

The LLC issues RdShared (for a read) and RdOwn (for a write) on ``llc_req``,
and WbDirty (with the line) or EvictClean on ``llc_wb`` when it evicts a line it
holds. The bridge answers every read with one fill on ``llc_rsp``, which grants
S or E. The LLC may turn E into M by writing, without telling the bridge. The
bridge never grants M. Fills may return in any order, and the LLC matches a
fill to its request by address.

The bridge sends SnpShared, SnpInv and BackInv on ``llc_snp``, each with a tag
that the LLC returns on ``llc_snp_rsp``. SnpShared leaves the line in S or I and
returns the state found. SnpInv and BackInv leave the line in I and return the
state found. A response whose state is M carries the line, and the LLC no
longer holds it dirty. Responses to different lines may return in any order.

These rules bind the LLC, and the testbench's LLC model keeps them.

* The LLC has at most one read outstanding per line, and does not send a read
  for a line until its eviction of that line has been accepted.
* The LLC does not evict a line while its own read of that line (an upgrade
  from S) is outstanding. The bridge orders the eviction behind the read, so
  the presence bit would be cleared after the fill installed the line.
* A line is installed when its fill is accepted. The LLC accepts every fill.
* The LLC answers every snoop without waiting for any of its own requests.
* The bridge never reuses a snoop tag while a snoop with that tag is
  outstanding.
* Responses for one line return in the order in which the bridge sent the
  snoops and BackInvs for that line.
* A dirty line in the LLC's victim buffer whose WbDirty has not been presented
  is given up to a snoop as dirty data, and its WbDirty is never sent.
* While a WbDirty is presented and not accepted, the LLC holds the snoop
  response for that line, and answers snoops to other lines meanwhile.
* Once it presents EvictClean for a line, the LLC no longer holds the line and
  answers its snoops I.
* The LLC sends an eviction only for a line it holds, and sends WbDirty only for
  a line in M.

The bridge in turn never sends a snoop for a line while that line's fill is
being delivered (``llc_rsp_valid`` high for that line and not yet accepted).

Memory port
-----------

The home agent reads and writes whole lines on ``mem_req``. Every request is
answered once on ``mem_rsp`` with its tag. A read returns the line, a write
returns an acknowledge. Responses may return in any order. The bridge has at
most one request outstanding per tag. Memory must give a read that follows an
acknowledged write to the same line the written data.

A read that reaches the home while the memory port is idle is sent to memory
before the home knows whether its line is free. When the line turns out to be
held by an earlier request, the home discards the data of that read and reads
the line again, with the same tag, once the line has been released and the
first read has been answered. Such a discarded read may be sent before, during
or after a write of the same line by the earlier request, and memory may
answer it with either value of the line. A read whose data the home uses is
always sent after every write of its line by an earlier request has been
acknowledged. A read request therefore causes one or two memory reads.

A read whose snoop brings dirty data may complete before its memory read is
answered, and that answer is then dropped. The memory write of the dirty data
carries the read's tag, so it is sent after that answer, and the line is
released only after the write has been acknowledged.

Link layer
----------

Each link port carries 256-bit flits in each direction. A flit is a header flit,
an initialization flit or a data flit. The transmit side sends at most one flit
per cycle per port, and the link delivers the flits of one direction in order.
The receive side takes at most one flit per cycle per port and unpacks one
message per cycle, so a header of several messages holds its port for as many
cycles. It may lower ``lnk_rx_ready`` while its unpacking queue is full, for
at most 17 cycles at a time, but never because a message waits for a tracker or
a credit.

.. list-table:: Header flit
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - type
     - 1 header, 2 initialization, 0 and 3 reserved
   * - 81:2
     - slot 0
     - Message slot (below)
   * - 161:82
     - slot 1
     - Message slot
   * - 241:162
     - slot 2
     - Message slot
   * - 244:242
     - rd credit
     - Read request credits returned
   * - 247:245
     - wb credit
     - Writeback request credits returned
   * - 250:248
     - snp credit
     - Snoop credits returned
   * - 255:251
     - reserved
     - Zero

A header flit carries up to three messages, in slots 0, 1 and 2 in the order
they were sent, and may carry credit returns with no message. Each data-class
message in a header flit is followed by two data flits holding its line (bits
255:0 first, then bits 511:256), in slot order and directly after the header
flit, with no other flit in between. Idle cycles may come between a header flit
and its data flits.

.. list-table:: Initialization flit
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - type
     - 2
   * - 6:2
     - rd credits
     - Read request credits granted (16)
   * - 11:7
     - wb credits
     - Writeback request credits granted (8)
   * - 16:12
     - snp credits
     - Snoop credits granted (16)
   * - 18:17
     - socket
     - Sender's socket number
   * - 255:19
     - reserved
     - Zero

.. list-table:: Message slot (80 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - vld
     - Slot holds a message
   * - 4:1
     - opc
     - Opcode
   * - 46:5
     - addr
     - Line address
   * - 53:47
     - rid
     - Requester tracker
   * - 59:54
     - hid
     - Home tracker, or blocked-line entry in CompData and CompAck
   * - 61:60
     - soc
     - Requester socket
   * - 65:62
     - set
     - Socket mask: snoop set in a request, region-present vector in CompData
   * - 67:66
     - st
     - Line state: granted in CompData, found in SnpRsp and SnpData
   * - 68
     - flg
     - Replay in a read request, region present in SnpRsp and SnpData,
       cancelled in WbData
   * - 79:69
     - reserved
     - Zero

.. list-table:: Messages
   :header-rows: 1

   * - Opcode
     - Name
     - Class
     - From, to
     - Fields used
   * - 0
     - RdShared
     - REQ (read credit)
     - requester, home
     - addr, rid, soc, set, flg
   * - 1
     - RdOwn
     - REQ (read credit)
     - requester, home
     - addr, rid, soc, set, flg
   * - 2
     - WbReq
     - REQ (writeback credit)
     - requester, home
     - addr, rid, soc
   * - 3
     - SnpShared
     - SNP
     - home, snooped socket
     - addr, hid, soc
   * - 4
     - SnpInv
     - SNP
     - home, snooped socket
     - addr, hid, soc
   * - 5
     - SnpRsp
     - RSP
     - snooped socket, home
     - addr, hid, st, flg
   * - 6
     - CompAck
     - RSP
     - requester, home
     - addr, hid
   * - 7
     - WbGo
     - RSP
     - home, requester
     - addr, rid, hid
   * - 9
     - CompData
     - DAT
     - home, requester
     - addr, rid, hid, set, st, line
   * - 10
     - SnpData
     - DAT
     - snooped socket, home
     - addr, hid, st, flg, line
   * - 11
     - WbData
     - DAT
     - requester, home
     - addr, hid, flg, line

Unused fields and reserved bits are sent as zero. Opcodes 8, 12 to 15 are
reserved. A cancelled WbData still carries its two data flits, whose contents
are ignored.

Credits and ordering
~~~~~~~~~~~~~~~~~~~~

REQ messages are credited separately for reads and writebacks, and SNP
messages are credited, per link port. A credit is a slot in the receiver's
queue for that port and class (16 read, 8 writeback and 16 snoop slots per
port), and is returned in a header flit when the message leaves the queue for a
tracker. RSP and DAT messages carry no credits and are always sinkable, because
every one of them is awaited by a tracker.

Messages of one class between two sockets arrive in the order they were sent.
Messages of different classes may overtake each other, and the transmit
arbiter starves no class.

Initialization
~~~~~~~~~~~~~~

After reset and the filter walk, each port whose peer is a member socket
sends an initialization flit that grants its full credits, and sends nothing
else until it has received the peer's initialization flit. A port whose peer
is not a member stays idle, and answers an initialization flit if one
arrives. A port that is already up and receives an
initialization flit (its peer was reset alone) discards its transmit credits
for that port, takes the granted ones, and answers with an initialization flit
of its own. ``LINK_STATUS`` shows which ports are up. A peer may grant any
count from 1 to the full count of each class, and the bridge then sends no more
than it was granted.

Errors
~~~~~~

Messages in error are dropped and captured in ``ERR_STATUS`` and
``ERR_INFO``, and raise ``irq`` when enabled. No tracker changes because of
them.

.. list-table:: Link errors
   :header-rows: 1

   * - Error
     - ERR_STATUS bit
   * - Reserved flit type or reserved opcode
     - FLIT
   * - Credit return above the grant, or a message that overflows a receive
       queue
     - CREDIT
   * - Header flit before the port is up, or an initialization flit with
       the wrong socket number
     - PROTOCOL
   * - A SnpRsp, SnpData, CompAck or WbData for a home tracker or
       blocked-line entry that is not waiting for it, or a CompData or WbGo
       for a requester tracker that is not waiting for it or holds another
       line (Unit interfaces, Error reports)
     - UNEXPECTED, with the source socket in place of the port

Link errors are captured in the order of the flits that carry them, and
errors of flits accepted in the same cycle on different ports in ascending
port order. When one port has a second error before the first has been
captured, the second is lost. ``ERR_INFO`` gives 0 as OPCODE and ADDR for an
error found in a flit rather than in a message: a reserved flit type, a
PROTOCOL error or a credit return above the grant.

An error sets its ``ERR_STATUS`` bit at the end of the cycle in which its unit
reports it (Unit interfaces, Error reports). A write that clears the bit in
that cycle leaves it set, so a clearing write removes only errors reported in
earlier cycles. A link error is reported in the third cycle after the transfer
of its flit on ``lnk_rx``, one cycle later for each message ahead of it in its
header flit. A credit return above the grant counts as the header's last
message, or as its first when it carries none. The report comes later while
the flit waits behind an earlier header flit, while a message ahead of it waits
for room in the unpacking queue, and while other link errors are reported
first, one per cycle. The home reports an unexpected message in the second
cycle after its transfer on ``lnk_hom``, and the requester in the cycle after
its transfer on ``lnk_rqt``. For a message from a link port with nothing ahead
of it, these are the fifth and the fourth cycle after the transfer of its
header flit on ``lnk_rx``, or of its last data flit for a data message.

Protocol
--------

Reads
~~~~~

A read is accepted on ``llc_req`` when a tracker is free and ``REQ_EN`` is set.
A read waits until every older tracker of the same line has retired, then
looks up its region in the filter. The lookup gives the snoop set, and the
tracker sends RdShared or RdOwn to the home of the line, locally or over a
link, with the snoop set.

.. list-table:: Snoop set of a local read
   :header-rows: 1

   * - Filter entry
     - Snoop set
   * - Filter disabled (broadcast mode)
     - every other member socket
   * - Miss (a new entry is allocated as Unknown)
     - every other member socket
   * - Unknown
     - every other member socket
   * - Shared
     - the sharer sockets that are members
   * - Private
     - none

In filtered mode a read that hits an Unknown entry waits while another read
tracker that looked up that entry and found it Unknown, or allocated it, is
outstanding. The probe merge of that tracker will turn the entry Shared or
Private, so the waiting read snoops only the sockets that can hold lines of the
region, and a stream of reads through a new private region snoops once. The
waiting read gets Retry (Filter entries) and re-enters when a tracker of its
set retires. In broadcast mode the rule does not apply.

The home serializes requests per line. It has 48 read trackers, 16
writeback trackers and a 64-entry blocked-line table. When the line is free,
the home reads memory (or keeps the read it sent on arrival, as given under
Memory port) and sends SnpShared (for RdShared) or SnpInv (for RdOwn) to every
socket of the snoop set, including its own socket when named, and collects every
response. At most one response carries dirty data. Dirty data replaces the
memory data and is always written to memory before the line is released. The
home answers with CompData.

.. list-table:: Granted state
   :header-rows: 1

   * - Request
     - Snoop responses
     - Granted
   * - RdOwn
     - any
     - E
   * - RdShared
     - every snooped socket found I, or none was snooped
     - E
   * - RdShared
     - any snooped socket found S, E or M
     - S

The set field of CompData is the region-present vector: bit s is set when
socket s was snooped and its response had the region-present bit set.

The requester writes the line, delivers the fill on ``llc_rsp``, sends CompAck
to the home after the fill has been accepted, issues a probe merge into its
filter when the completion can change the entry, and retires. The fill is
offered four cycles after the CompData is taken at the earliest, and CompAck
five cycles after the fill is accepted. The home keeps
the line blocked until CompAck has arrived and any memory write of that line
has been acknowledged.

Writebacks and clean evictions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

WbDirty is accepted into a tracker that keeps the line. The tracker clears the
line's presence bit through the filter and sends WbReq to the home. The home
answers WbGo when the line is its turn, and the tracker sends WbData and
retires. The home writes the data to memory and releases the line and the writeback
tracker after the acknowledge, or at the arrival of a cancelled WbData. The first snoop that finds the line in a writeback tracker before
WbGo takes the data from it (the snoop response is SnpData, M) and the tracker
is marked given. Later snoops find no data there, and the WbData is sent with
the cancelled flag, so the home writes nothing. EvictClean clears the presence
bit and sends nothing to the home.

At least 8 trackers are kept for ``llc_wb`` and 4 for back-invalidation
writebacks, so an eviction can always be accepted while reads fill the pool.

Snoops
~~~~~~

The home sends the snoop of a read as one message to each socket of the
read's snoop set, its own socket included when named. The copies are
independent. They may leave in the same cycle or in any order, and a copy
whose destination has no queue room or no credit holds back neither the other
copies of that read nor the snoops of other reads to other sockets. The home
sends each copy exactly once, and never to a socket outside the set. The
completion waits for the responses of every copy.

SNP messages between two sockets stay in order, as every class does, so the
snoops from one home reach one socket in the order that the home sent them.
The home chooses that order among its reads freely. Two reads of one line are
never snooped at the same time, because the second read is snooped only after
the first has released the line.

A snoop arriving at a socket looks up its region. The snoop records its
requester socket in the entry (Private becomes Shared). If the filter says the
LLC may hold the line (presence bit, or the bit of a back-invalidation slot
that holds the region), the snoop is sent to the LLC and the response reports
what the LLC found. Otherwise the response is I without an LLC snoop. In both
cases a writeback tracker that holds the line and has not given it supplies the
data (SnpData, M). The writeback trackers are checked in the cycle that the
lookup result arrives, or, after an LLC snoop, no earlier than the cycle after
the LLC response is accepted. The search and its timing are given under Unit
interfaces (Writeback search). A SnpInv clears the line's presence bit unless a
read tracker of this socket for that line has looked up and has had no fill
accepted on ``llc_rsp``, which includes a tracker that dropped its completion
for a replay. Only the SnpInv of a request that the home ordered before the
read can arrive in that window, and the fill installs the line after it.

The region-present bit of a snoop response is 1 when the entry is valid with
any presence bit set, or any tracker of this socket is outstanding in the
region, or a back-invalidation slot holds the region.

Replay
~~~~~~

A snoop for region R on behalf of requester socket C marks every read tracker
of the snooped socket in R that has looked up, has not yet received its
completion, and whose snoop set excludes C. The mark is taken in the snoop's
own last pipeline stage, so pipeline order decides the race with a lookup. A
marked tracker drops its completion (no fill is delivered), still sends
CompAck, and sends the request again with the broadcast snoop set and the
replay flag set.

Probe merge
~~~~~~~~~~~

For each snooped socket, a present bit in the completion sets its sharer bit,
and an absent bit clears it unless a snoop from that socket was observed by
the tracker during its lifetime. Unknown becomes Shared, or Private when the
sharer vector ends empty.

A snoop of the region whose result arrives after the merge op has been built
and before the merge's own result can have its sharer bit cleared by that
merge. The requester therefore collects such snoopers while its merge is in
flight and, at the merge result, issues a second merge that sets them
present. Until that second merge has its result, every read of the region
adds those sockets to its snoop set.

Filter entries
--------------

An entry holds a 26-bit tag, 64 presence bits, a 3-bit remote-sharer vector
(bit i names the i-th other socket, in link port order) and a 2-bit region
state, 95 bits in all, packed as {state, sharers, presence, tag} from the most
significant bit down.

.. list-table:: Region states
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - Invalid
     - Empty way
   * - 1
     - Unknown
     - Allocated, nothing learned
   * - 2
     - Shared
     - Some remote sockets may hold lines
   * - 3
     - Private
     - No remote socket holds a line

Filter rules, applied in pipeline order:

1. A read that hits sets its line's presence bit. A read that misses allocates
   a victim way as Unknown with that one presence bit set. A read refused by a
   set reservation, or waiting for the lookup of an Unknown entry (Reads),
   does neither.
2. A snoop from requester socket C to a valid entry sets C's sharer bit and
   turns Private into Shared. A SnpInv clears the line's presence bit, except
   as stated under Snoops.
3. EvictClean and WbDirty clear the line's presence bit. If the region is held
   by a back-invalidation slot instead, they clear the slot's bit.
4. A probe merge applies the rule of its own section. It is issued only when it
   can change the entry.
5. An entry with no presence bits stays valid until it is replaced.

A probe merge gives Shared when the sharer vector ends non-empty and Private
when it ends empty, from any valid state. It does nothing when the entry has
been replaced since the lookup. An entry in a way outside the active way mask
still hits until a sweep has removed it.

The region-present bit and the line answer of a snoop report the entry as the
snoop found it, before a SnpInv clears the line. The state and sharers before
a read (on the result bus) are Invalid and none on a miss.

A victim is chosen among the active ways that are not pinned: an Invalid way
first, then the way with the fewest presence bits (an exact count), with a
rotating tie-break.
An entry is pinned while a read tracker that looked it up is outstanding. A
victim with presence bits moves to a free back-invalidation slot in the same
cycle as the new entry is written. A victim with none is dropped. When no
victim is available the read gets Retry and waits without occupying the
pipeline until a tracker of that set retires or a slot frees, or at most 256
cycles. A read that waits for the lookup of an Unknown entry (Reads) gets
Retry in the same way, and takes no set reservation. A local read to a region
held by a back-invalidation slot waits until the slot frees.

Set reservations
~~~~~~~~~~~~~~~~

New reads that hit can keep every active way of a set pinned for as long as
they keep coming, and a read that needs a way there, or a sweep that must
remove a pinned entry, would then wait without end. The filter therefore
reserves such a set for one waiter at a time and refuses the other local
reads of the set. There are 4 reservations. Each holds a bank and set, and
either the requester tracker of a read (the op's id field) or the sweep. A
released reservation that has not yet been passed on is pending.

1. A read that gets Retry because every active way of its set is pinned takes
   a free reservation for the set, for its tracker. A read that gets Retry
   because its victim has presence bits and no back-invalidation slot is free
   to it takes a free slot reservation for the set, for its tracker.
2. A way or flush sweep op that must revisit its set takes a free reservation
   for the set, for the sweep.
3. A read of a reserved set from any tracker but the holder gets Retry, and so
   does every read of a set whose reservation is pending. A slot reservation
   that is not pending refuses only the reads that miss. The refusal comes
   before the slot check, so the read changes nothing, pins nothing and
   reports no hit.
4. The holder's reads are looked up as usual. A read reservation is released
   when a read of the holder hits or allocates. A sweep reservation is
   released when a sweep op of the set does not have to revisit it. A slot
   reservation becomes a full one when a read of its holder gets Retry
   because every active way of the set is pinned. It stays a slot
   reservation when it is passed on or resolved within its own set, and a
   resolution that gives it to another set makes it a full one.
5. A reservation is taken only when the set holds none, one is free, no
   read or sweep waits in a set that holds none as the pass sees the records
   (Passing on), and no record was made in the two cycles before. A read or
   sweep that takes none becomes a waiter instead.

Snoops, evictions, merges and departure sweeps are never refused and take no
reservation. A replayed read sends its request again without a lookup, so it
keeps its pin and is not refused either. Reservations are taken, released and
passed on in P3 in pipeline order, so every read whose P2 comes after that P3
sees the change.

Passing on
~~~~~~~~~~

The filter keeps a record of each waiter in arrival order, 112 records in
all. A read becomes a waiter when it is refused by a reservation, or when it
gets Retry because every active way of its set is pinned or because no slot
is free to its victim, and it takes no reservation. A way or flush sweep op becomes a waiter when it must revisit
its set and takes no reservation. Each tracker, and the sweep in each set,
has at most one record, made at its first such result, so a waiter keeps its
place while it re-enters. The record is removed when the read hits or
allocates, when the sweep op no longer has to revisit the set, or when the
waiter takes or is passed a reservation. A holder has no record.

When a reservation is released, it passes in the same P3 to the oldest
record of its set, whose tracker or sweep becomes the holder. When there is
no such record, when a record of a set without a reservation is older, or
when that record was removed in one of the two cycles before, the
reservation is left pending. The pass sees the records and reservations as
they stood three cycles before the release.

The resolution of a reservation is due while the reservation is pending,
and while it is free and a record of a set without a reservation exists as
the pass would see it. A resolution is made in the first cycle in which neither of the two cycles before
changed a record or a reservation, the op in P3 is not a read or a way or
flush sweep, and neither the op in P2 nor the op in P1 is of the set that
the resolution would name. It passes to the older of the oldest record of its own set and
the oldest record of a set without a reservation, and in the second case it
then holds that record's set. A pending reservation with neither is freed.
Pending reservations are resolved first, the lowest one first. A
resolution changes a reservation, so two resolutions are at least three
cycles apart.

Each reservation counts the cycles in which its resolution is due and not
made. The count restarts when the resolution is made or is no longer due.
While the resolution of any reservation has been due for 16 cycles, it holds
the filter and no op channel is ready. The hold ends when no such resolution
is still due, either because it was made or because nothing is left to
resolve, as when the waiter of a set without a reservation hits or
allocates. Once the hold rises the pipeline empties, so the first resolution
comes at most five cycles later and each further one three cycles after the
one before. A resolution with k resolutions made ahead of it is therefore
made within 21 + 3k cycles of the first cycle in which it was due. At most
three are made ahead of it, so every resolution is made within 30 cycles,
and a hold lasts at most 15 cycles.

A release, a pass and a resolution pulse ``rfa_rsv_wake_*`` in the next
cycle with the set of the reservation and, when a read tracker now holds it,
that tracker (Requester and filter). Only that tracker re-enters at once.
The other waiters of the set stay parked, because they would be refused.
The wake is the only event that re-enters a parked holder when a resolution
gives it the reservation after the last pin of its set has retired and no
slot is busy, since no retirement or slot release follows.

While a holder waits for a back-invalidation slot, free slots are kept for
the holder that began to wait first: only the victim of that holder's op may
take one. A read holder waits for a slot from a result with Retry because its
victim has presence bits and no slot is free to it, including the result
that took its slot reservation, and a sweep holder from
a result that must revisit the set while no slot is free to it. The wait
ends at the holder's next result without that condition, or at its release.

Waiting bound
~~~~~~~~~~~~~

While a set is reserved, only the holder can add a pin to it. The trackers
that pinned its ways when the reservation was passed or taken have all
looked up, and complete without any lookup of their own, so they retire. The
bound uses the figures below.

.. list-table:: Figures of the waiting bound
   :header-rows: 1

   * - Figure
     - Meaning
   * - R
     - Reservations, 4
   * - S
     - Back-invalidation slots, 4
   * - W
     - Ways, 8
   * - L
     - Longest time that a read tracker stays outstanding after its lookup
   * - B
     - Longest time that a back-invalidation slot stays busy
   * - T
     - Longest time from a result with Retry or park to the next lookup of
       that read. With no wake event the requester re-enters the read within
       256 cycles, plus the wait for ``rqt_rpl``. That wait is at most 17
       cycles for each read that re-enters ahead of it, counted without the
       cycles of a resolution hold (Passing on), and T includes the held
       cycles that fall in it. Two holds are separated by at least one
       counted cycle, so a wait of c counted cycles lasts at most
       c + 15 (c + 1) cycles.
   * - V
     - Longest interval between two visits of a set that a sweep must
       revisit

A holder keeps its reservation for at most H = L + ceil(R/S) B + B +
(R + 2) T + W V cycles. Its pins retire within L. It waits at most ceil(R/S)
B for a slot, because every holder that began to wait before it takes one
slot, and at most B for a slot that holds its own region. Each of its
re-entries takes at most T, and a sweep evicts at least one entry with
presence bits per visit. A holder that hits an Unknown entry waits for the
tracker whose lookup found it, which has looked up already.

A waiter with n records ahead of it when its record was made is served
within (n + 2)(H + 31). Every reservation that is passed on or resolved
while it waits goes to an older record or to it, each record ahead and each
holder of its set when it arrived keeps a reservation for at most H, and no
read takes a reservation while it waits in a set without one. A reservation
that is released without a pass is resolved within 30 cycles and wakes its
new holder one cycle later (Passing on). Because there are at most 111
records ahead, a read of a pinned set is served within 113 (H + 31). A read
that waits only for a slot holds a slot reservation or waits with a record,
so the same bound covers it.

Back-invalidation
-----------------

Each of 4 slots holds one victim region and its presence bits. It sends
BackInv for each present line, one per cycle shared by the slots, and only when
a writeback tracker has been reserved for that line. A dirty response moves
the line into the reserved tracker two cycles after it is accepted (Unit
interfaces, Back-invalidation writebacks), and the line then follows the
writeback flow. A slot frees when every line is answered.
Snoops to a slot's region are answered from the slot's presence bits.

Sweeps walk every set, one op per set at the lowest priority, and yield the
pipeline to waiting reads, snoops, merges and re-entries (Unit interfaces,
Filter op record). A way sweep removes the entries of the ways outside the
active mask and a flush sweep removes every entry. One pass evicts at most
one entry with presence bits (into a free slot) and drops any number without,
and the set is visited again while work remains (a pinned entry, another victim, or no free slot). A set
that must be visited again is reserved for the sweep (Filter entries, Set
reservations), so new reads cannot keep its entries pinned. A
departure sweep clears the departed socket's sharer bit in every entry of the
set, pinned or not, and turns a Shared entry whose vector empties into
Private.

Where requests meet
-------------------

.. list-table:: Outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - Two reads of one line at the home
     - Served one after the other in arrival order at the home. The second is
       snooped after the first has released the line.
   * - Snoops of one read to several sockets
     - Sent independently, in the same cycle or in any order. A destination
       without room or credit delays only its own copy.
   * - A read and a writeback of one line at the home
     - Served in arrival order. A WbReq that waits behind a read may lose its
       data to that read's snoop, and its WbData is then cancelled.
   * - A read and an eviction of one line at one requester
     - The LLC sends the read only after the eviction is accepted. The read
       looks up after the eviction's tracker has retired.
   * - Two reads of one line at one requester
     - Not allowed by the LLC port rules.
   * - A snoop and a local read in one region
     - Pipeline order decides. A read that looked up earlier is marked for
       replay when its snoop set excludes the snoop's requester. A read that
       looks up later sees the requester in the entry.
   * - A snoop and a writeback tracker of the line
     - The first snoop before WbGo takes the data. Later snoops get I.
   * - A snoop and a BackInv of one line
     - The LLC answers them in the order sent. A snoop answered I after the
       BackInv finds the dirty data in the writeback tracker.
   * - Requests from different sources to the home
     - The order of different lines is free. Trackers are given round-robin
       over the sources.
   * - Fills, snoop responses and memory responses
     - The order across lines and tags is free.

Run-time modes
--------------

Filter enable, the active way mask and the member-socket mask are written into
``MODE_SHADOW`` and applied together by a write of 1 to ``APPLY``. The bridge
waits until every tracker of the previous epoch has retired
(``STATUS.PREV_EPOCH_DRAINED``), while acceptance continues, then copies the
shadow mode to ``MODE_ACTIVE`` and flips ``MODE_ACTIVE.EPOCH`` between two
cycles. ``STATUS.APPLY_PENDING`` is high from the write until the flip. Every
filter op carries the mode and epoch it sampled in P0, so nothing in flight
has to drain and acceptance does not stop. A tracker counts for the epoch that
its latest filter op sampled, from that op's result on, and for the epoch of its
acceptance before its first result. A read accepted before a flip that looks up
after it therefore counts for the new epoch, and the next APPLY does not wait
for it.

A way-mask reduction starts a way sweep, and a socket removed from the member
mask starts a departure sweep, one sweep at a time, in the background
(``STATUS.SWEEP_BUSY``). A reduction applied while a way sweep runs or waits is
folded into one further way sweep, which removes every way outside the mask
active when it runs. A way-mask increase takes effect at once. An APPLY
that adds a socket back is held until any departure sweep for that socket has
finished, because the old sweep would otherwise clear the sharer bits that the
socket's new snoops set.

A socket leaves the system when software writes 1 to ``LEAVE`` after stopping
the socket's cores. The bridge refuses new reads on ``llc_req`` (writebacks
and clean evictions still drain), waits for every read tracker to retire and
runs the flush sweep. It then waits until no requester tracker is allocated,
every back-invalidation slot is free and nothing is owed by the LLC, and sets
``STATUS.DEPARTED``. The LLC owes a response for every snoop result that sent
the snoop to the LLC (``rfa_res_line_pres`` high) and for every BackInv sent,
until the response is accepted on ``llc_snp_rsp``. The snoop is counted from
its result rather than from ``llc_snp``, because a SnpInv has cleared the
presence bit while its LLC snoop may still wait for the port. Its home agent
and snoop responder keep working, and no LLC snoop is sent while
``STATUS.DEPARTED`` is set. Software then removes the
socket from the member mask of every other socket. To join, every member adds
the new socket, and once each reports its previous epoch drained, software
sets ``REQ_EN`` on the new socket. Writing 0 to ``LEAVE`` ends a leave,
finished or not, and clears ``STATUS.DEPARTED``, so a socket that rejoins
without a reset clears ``LEAVE`` before it sets ``REQ_EN``. A flush sweep
that has started runs to its end.

Registers
---------

The APB4 slave decodes ``paddr[11:0]`` and ignores ``pprot``. Out of reset
it answers with no wait state (``pready`` high in the access phase), and in
reset as given under Clock and reset. Writes honour
``pstrb``. An access to an unmapped address, a write to a read-only register,
or a write of an illegal value answers with ``pslverr`` and changes nothing.
Reserved bits read as 0, and writes to them are ignored and answered without
``pslverr``, so the only illegal values are a SHIFT outside 12 to 46 and a
WAY_MASK of 0.

The C header ``sw/aeg_regs.h`` gives every register's offset as
``AEG_REG_<register>``, its reset value as ``AEG_<register>_RESET``, and every
field as ``AEG_<register>_<field>_SHIFT`` and ``_MASK``, with ``_MIN`` and
``_MAX`` for a field with a legal range. ``make lint`` checks the header
against the table below.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0xAE650100
     - block identifier
   * - 0x004
     - HOME
     - RW
     - 0x0000E40C
     - [5:0] SHIFT (12 to 46), [15:8] MAP, 2 bits per entry, entry i in
       bits [9+2i:8+2i]
   * - 0x008
     - MODE_SHADOW
     - RW
     - 0x0000FF01, MEMBERS from ``socket_present``
     - [0] FILTER_EN, [15:8] WAY_MASK (never 0), [19:16] MEMBERS
   * - 0x00C
     - MODE_ACTIVE
     - RO
     - 0x0000FF01, MEMBERS from ``socket_present``
     - [0] FILTER_EN, [15:8] WAY_MASK, [19:16] MEMBERS, [31] EPOCH
   * - 0x010
     - APPLY
     - WO
     - 0x00000000
     - [0] GO, write 1 to apply the shadow mode at the next epoch boundary,
       reads as 0
   * - 0x014
     - STATUS
     - RO
     - 0x00000004
     - [0] INIT_DONE, [1] APPLY_PENDING, [2] PREV_EPOCH_DRAINED,
       [3] SWEEP_BUSY, [4] DEPARTED, [5] READS_ACTIVE, a read tracker is
       allocated
   * - 0x018
     - REQ_EN
     - RW
     - 0x00000001
     - [0] ENABLE, accept reads on ``llc_req``
   * - 0x01C
     - LEAVE
     - RW
     - 0x00000000
     - [0] ENABLE, leave the system (refuse reads, drain, flush)
   * - 0x020
     - ERR_STATUS
     - RW1C
     - 0x00000000
     - [0] FLIT, [1] CREDIT, [2] UNEXPECTED, [3] PROTOCOL
   * - 0x024
     - ERR_INFO
     - RO
     - 0x00000000
     - first error since ERR_STATUS was clear, [1:0] PORT, [5:2] OPCODE,
       [9:6] CODE, [31:10] ADDR (low bits of the line address)
   * - 0x028
     - IRQ_EN
     - RW
     - 0x00000000
     - [0] FLIT, [1] CREDIT, [2] UNEXPECTED, [3] PROTOCOL, one enable per
       ERR_STATUS bit
   * - 0x02C
     - LINK_STATUS
     - RO
     - 0x00000000
     - [2:0] UP, one bit per link port
   * - 0x100
     - CNT_LOOKUP
     - RO
     - 0x00000000
     - lookups
   * - 0x104
     - CNT_HIT
     - RO
     - 0x00000000
     - hits
   * - 0x108
     - CNT_MISS
     - RO
     - 0x00000000
     - misses
   * - 0x10C
     - CNT_ALLOC
     - RO
     - 0x00000000
     - allocations
   * - 0x110
     - CNT_VICTIM
     - RO
     - 0x00000000
     - victims
   * - 0x114
     - CNT_BACKINV
     - RO
     - 0x00000000
     - BackInvs sent
   * - 0x118
     - CNT_WRITEBACK
     - RO
     - 0x00000000
     - writebacks
   * - 0x11C
     - CNT_HOME_SNOOP
     - RO
     - 0x00000000
     - snoop messages of the home
   * - 0x120
     - CNT_UNSNOOPED
     - RO
     - 0x00000000
     - requests with an empty snoop set
   * - 0x124
     - CNT_REPLAY
     - RO
     - 0x00000000
     - replays
   * - 0x128
     - CNT_SNOOP_NO_LLC
     - RO
     - 0x00000000
     - snoops answered without the LLC
   * - 0x12C
     - CNT_EPOCH
     - RO
     - 0x00000000
     - epoch switches
   * - 0x130
     - CNT_SWEEP
     - RO
     - 0x00000000
     - sweeps started

``irq`` is high while ``ERR_STATUS & IRQ_EN`` is not zero.

Event counters
~~~~~~~~~~~~~~

Each event counter is a 32-bit read-only register that is cleared by reset,
adds one per event and wraps to 0 after 0xFFFFFFFF. Every other address from
0x134 to 0x1FF is unmapped. An event is registered once before it reaches its
counter, so an event in cycle t is included in a read whose access phase is in
cycle t+2 or later. CNT_HOME_SNOOP adds the number of its events in a
cycle, up to four, and no other counter sees more than one event per cycle.

The events are defined on the result bus and the channels of the unit
interfaces, where a transfer is a cycle with valid and ready both high. A read
result is a result of type RdShared or RdOwn, and a snoop result one of type
SnpShared or SnpInv. Initialization ops have no result, and neither has an op
killed in P1.

.. list-table:: Counted events
   :header-rows: 1

   * - Counter
     - Event
   * - CNT_LOOKUP
     - A read result or a snoop result. A read that is given Retry or waits
       for a slot is counted again at each later result.
   * - CNT_HIT
     - A read or snoop result with ``rfa_res_hit`` high
   * - CNT_MISS
     - A read or snoop result with ``rfa_res_hit`` low, so CNT_LOOKUP is
       the sum of CNT_HIT and CNT_MISS
   * - CNT_ALLOC
     - A read result with ``rfa_res_hit``, ``rfa_res_retry`` and
       ``rfa_res_park_slot`` low, which allocates an entry
   * - CNT_VICTIM
     - A result of any op with ``rfa_res_vic_valid`` high, an entry with
       presence bits moved into a back-invalidation slot by a read or a
       sweep. Victims without presence bits are dropped and not counted.
   * - CNT_BACKINV
     - A transfer on ``llc_snp`` with opcode BackInv
   * - CNT_WRITEBACK
     - A transfer on ``llc_wb`` with opcode WbDirty
   * - CNT_HOME_SNOOP
     - A transfer on any ``hom_snp[d]``, one per snooped socket, the home's
       own socket included. Transfers on several channels in one cycle each
       count.
   * - CNT_UNSNOOPED
     - A transfer on ``rqt_req`` of RdShared or RdOwn whose set field is zero
   * - CNT_REPLAY
     - A transfer on ``rqt_req`` of RdShared or RdOwn with the replay flag
       set
   * - CNT_SNOOP_NO_LLC
     - A snoop result with ``rfa_res_line_pres`` low, which is answered
       without an LLC snoop
   * - CNT_EPOCH
     - A flip of ``MODE_ACTIVE.EPOCH``. The counter shows it one cycle after
       ``MODE_ACTIVE`` does.
   * - CNT_SWEEP
     - A pulse on ``cfg_swp_way_start``, ``cfg_swp_depart_start`` or
       ``cfg_swp_flush_start``, which starts a way, departure or flush sweep

Unit interfaces
---------------

The top level ``aeg_top`` instantiates the reset synchronizer and the eight
units, connected by name. Signals carry the prefix of the unit that drives
them. Filter ops and link messages use the fixed records below.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Contents
   * - ``aeg_rqt``
     - 96 requester trackers, line and region CAMs, replay, epoch tags,
       pinned-way search, writeback trackers, requester line buffer
   * - ``aeg_rfa``
     - filter banks, op arbiter, pipeline P0 to P3 and a write stage, with
       same-set wait and write-buffer forwarding, replacement,
       initialization walk
   * - ``aeg_rse``
     - next state of one filter set in P3, snoop set, presence answers
   * - ``aeg_hom``
     - 48 read and 16 writeback home trackers, blocked-line table, memory
       port, home line buffer
   * - ``aeg_snp``
     - 48 snoop trackers, LLC snoop port and its arbitration with BackInv,
       snoop responses
   * - ``aeg_biv``
     - 4 back-invalidation slots, sweeps
   * - ``aeg_lnk``
     - flit packing and unpacking, credits, receive queues, routing of
       messages between units and ports, local loopback
   * - ``aeg_cfg``
     - APB4 registers, modes and epoch, error capture, counters

Filter op record
~~~~~~~~~~~~~~~~

Every op channel into ``aeg_rfa`` carries a 67-bit op record.

.. list-table:: Op record
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - type
     - 1 RdShared, 2 RdOwn, 3 EvictClean, 4 WbDirty, 5 merge, 6 SnpShared,
       7 SnpInv, 8 way sweep, 9 departure sweep, 10 flush sweep
   * - 45:4
     - addr
     - Line address. A sweep gives bank and set in line address bits 15:6.
   * - 52:46
     - id
     - Source tracker (``aeg_rqt`` or ``aeg_snp``)
   * - 54:53
     - soc
     - Requester socket of a snoop, departed socket of a departure sweep
   * - 58:55
     - mset
     - Merge: snooped sockets
   * - 62:59
     - mpres
     - Merge: region-present vector
   * - 66:63
     - mobs
     - Merge: sockets whose snoops the tracker observed

Op sources in falling priority: initialization (internal), ``rqt_mrg``,
``snp_op``, ``rqt_req_op``, ``rqt_rpl``, ``biv_swp``. A waiting source other
than the highest and ``biv_swp`` is granted within 16 cycles. ``biv_swp`` is
granted only in a cycle in which no op of the other channels can be taken,
until it has waited 12 cycles, and a waiting sweep op is granted within 24
cycles. While foreground ops keep the pipeline busy a sweep therefore takes
about one op in 14. Cycles in which a reservation resolution holds the
filter (Filter entries, Passing on) are not counted in these bounds, so a
wait lasts its counted cycles plus the held cycles that fall in it.
``rqt_cancel_p1`` kills the op in P1 when it came from
``rqt_req_op``, and the op then has no effect and no result.

Pipeline timing
~~~~~~~~~~~~~~~

An op accepted on a channel in cycle t is in P0 in cycle t, P1 in t+1, P2 in
t+2 and P3 in t+3, and its result is on the result bus in cycle t+4. An op
whose set equals that of the op accepted in the cycle before is not accepted
(its channel's ready stays low) in that cycle. Searches that read the state of
other units happen in P2, from registered state: the pinned-way search
(``rqt_pin_mask_p2``) with the learn mask beside it
(``rqt_learn_mask_p2``), the line and region busy searches and the slot search
(``biv_slot_*_p2``). The free-slot check for a victim uses ``biv_free_mask`` in
P3. The set reservation of a read is matched in P2, and reservations are taken
and released in P3. Because two ops of one set are at least two cycles apart,
P2 of the later op follows P3 of the earlier, and every op sees the effects of
every earlier op.

Result bus
~~~~~~~~~~

``rfa_res_*`` is registered and valid for one cycle per op, except for
initialization ops. Every unit watches it. The flags of the bus (hit, retry,
park, wake, the presence answers, slot hit, victim valid and sweep pinned)
are low in cycles without a result. ``aeg_rqt`` and ``aeg_biv`` record an op
at the end of its result cycle, so ``aeg_rfa`` adds the op on the result bus
to its own P2 answers (pins, line and region busy, slot hit) to close the
cycle between.

.. list-table:: Result bus
   :header-rows: 1

   * - Signal
     - Description
   * - ``rfa_res_valid``, ``rfa_res_type``, ``rfa_res_id``, ``rfa_res_addr``,
       ``rfa_res_soc``
     - The op's own fields
   * - ``rfa_res_hit``, ``rfa_res_way``
     - Hit, and the way hit or allocated (reads). A read that gets Retry or
       park reports no hit.
   * - ``rfa_res_retry``
     - No victim available, the set is reserved for another waiter
       (Filter entries, Set reservations), or a filtered read hit an Unknown
       entry whose learning read is outstanding (Protocol, Reads). The read
       must wait.
   * - ``rfa_res_park_slot``
     - The read's region is held by a back-invalidation slot. The read must
       wait for a slot to free.
   * - ``rfa_res_wake``
     - A wake event for this op's set (a retirement on ``rqt_wake_*`` or a
       pulse on ``rfa_rsv_wake_*``), or a slot release, happened while the
       op was in flight. A read that got Retry re-enters at once.
   * - ``rfa_res_sset``
     - Snoop set of a read (socket mask)
   * - ``rfa_res_rstate``, ``rfa_res_rshr``
     - Region state and sharers (socket mask) before the op
   * - ``rfa_res_epoch``, ``rfa_res_filter_en``
     - Mode sampled at P0
   * - ``rfa_res_line_pres``, ``rfa_res_region_pres``
     - Snoop: the LLC may hold the line, and the region-present bit
   * - ``rfa_res_slot_hit``, ``rfa_res_slot``
     - The region is held by this slot (evictions clear its bit there)
   * - ``rfa_res_vic_valid``, ``rfa_res_vic_slot``, ``rfa_res_vic_region``,
       ``rfa_res_vic_pres``
     - A victim with presence bits moves into this free slot
   * - ``rfa_res_swp_pinned``
     - A sweep met a pinned entry and must revisit the set

Requester and filter
~~~~~~~~~~~~~~~~~~~~

``rqt_pin_mask_p2`` has bit w set when an outstanding read tracker recorded
bank, set and way w equal to the P2 op's. ``rqt_learn_mask_p2`` has bit w set
when such a tracker found the entry Unknown or allocated it. ``rqt_line_busy_p2`` is high when a
read tracker of the P2 op's line would keep the presence bit from a SnpInv (Snoops).
``rqt_region_busy_p2`` is high when any tracker is allocated in the P2 op's
region. ``rqt_wake_*`` pulses for one cycle with the bank and set of a read
tracker that retires after having recorded a way. ``rfa_rsv_wake_valid``
pulses for one cycle with ``rfa_rsv_wake_bank`` and ``rfa_rsv_wake_set`` of a
set reservation that was released, passed on or resolved (Filter entries,
Passing on). ``rfa_rsv_wake_rd`` is then high when a read tracker now holds
it, and ``rfa_rsv_wake_id`` names that tracker, which re-enters at once if it
is parked. ``rqt_epoch_active[e]`` is
high while a tracker that sampled epoch e is allocated. ``rqt_read_active`` is
high while any read tracker is allocated. A read that got Retry or park
re-enters on ``rqt_rpl`` with its own tracker in the id field, which is how a
set reservation knows its holder.

Back-invalidation and filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``biv_slot_hit_p2``, ``biv_slot_idx_p2`` and ``biv_slot_pres_p2`` give the slot
that holds the P2 op's region and its presence bits. ``biv_free_mask`` is the
registered set of free slots. ``biv_slot_freed`` pulses for one cycle when a
slot frees.

Messages between units
~~~~~~~~~~~~~~~~~~~~~~

Units exchange messages in the slot format through ``aeg_lnk``, which sends a
message to a link port or, when the destination is this socket, loops it back
to the local unit. The local loopback of SNP has no register. REQ is looped
back through a request queue per class (5 reads and 5 writebacks) that is
bypassed while it is empty, so on an idle bridge a local request reaches the
home in the cycle it is offered.

.. list-table:: Message channels
   :header-rows: 1

   * - Channel
     - Direction
     - Messages
   * - ``rqt_req`` (``_msg``, ``_dst``)
     - ``aeg_rqt`` to ``aeg_lnk``
     - RdShared, RdOwn, WbReq
   * - ``rqt_rsp`` (``_msg``, ``_dst``, ``_data``)
     - ``aeg_rqt`` to ``aeg_lnk``
     - CompAck, WbData
   * - ``lnk_rqt`` (``_msg``, ``_src``, ``_data``)
     - ``aeg_lnk`` to ``aeg_rqt``
     - CompData, WbGo
   * - ``lnk_hom_rd[s]``, ``lnk_hom_wb[s]``
     - ``aeg_lnk`` to ``aeg_hom``
     - Head of the read and writeback request queue of source socket s.
       Ready takes the message into a home tracker and returns its credit.
   * - ``lnk_hom`` (``_msg``, ``_src``, ``_data``)
     - ``aeg_lnk`` to ``aeg_hom``
     - SnpRsp, SnpData, CompAck, WbData
   * - ``hom_snp[d]`` (``_msg``)
     - ``aeg_hom`` to ``aeg_lnk``
     - SnpShared, SnpInv to socket d, one channel per socket (Home snoop
       channels)
   * - ``hom_rsp`` (``_msg``, ``_dst``, ``_data``)
     - ``aeg_hom`` to ``aeg_lnk``
     - CompData, WbGo
   * - ``lnk_snp[h]``
     - ``aeg_lnk`` to ``aeg_snp``
     - Head of the snoop queue of home socket h. Ready takes the snoop into a
       tracker and returns its credit.
   * - ``snp_rsp`` (``_msg``, ``_dst``, ``_data``)
     - ``aeg_snp`` to ``aeg_lnk``
     - SnpRsp, SnpData

``rqt_in_ready`` and ``hom_in_ready`` are high whenever the unit is out of reset
and initialized, because RSP and DAT messages are always sinkable.

Home snoop channels
~~~~~~~~~~~~~~~~~~~

``aeg_hom`` has one snoop channel for each socket d, with its own valid
(bit d of ``hom_snp_valid``), message (bits [80d+79:80d] of ``hom_snp_msg``)
and ready (bit d of ``lnk_snp_ready``). A transfer on channel d is one snoop
to socket d. The channels are independent, so several may transfer in one
cycle, and a channel whose ready stays low holds back only its own snoops.
Each channel carries at most one message per cycle and keeps its valid and
message stable until the transfer.

.. list-table:: Home snoop channel ready
   :header-rows: 1

   * - Destination
     - ``lnk_snp_ready[d]``
   * - A remote socket
     - The SNP transmit queue of that socket's link port has a free entry.
       Credits are taken when a message leaves that queue for a header flit.
   * - This socket
     - ``snp_in_ready`` of this home's snoop queue head in ``aeg_snp``. The
       message is looped back to ``lnk_snp[d]`` with no register.

A snoop transfers on channel d only for a read that owns its line and names d
in its snoop set, once per read and socket. The message is the same on every
channel of one read: opcode SnpShared or SnpInv, the line address, the home
tracker in hid and the requester socket in soc.

Request room
~~~~~~~~~~~~

``aeg_lnk`` drives ``lnk_req_room`` (8 bits) from registers. Bit d is high
when a read request for socket d offered on ``rqt_req`` in this cycle would be
accepted, and bit 4+d likewise for a writeback request. The local socket's
bits give the room of the local request queue of that class, which holds 5
requests. They are high from the cycle after the filter walk has finished
while that queue had a free entry after the previous cycle's accepted
request. A request that the home took in the previous cycle is not yet
subtracted, so an entry that the home frees gives room one cycle later. A
local request is never refused while its bit is high, whether or not the home
has a free tracker. Local requests of one class reach the
home in the order they were accepted. ``aeg_rqt`` keeps one
request queue per home and offers a request only when its room bit is high, so
a home without credits never holds back requests to the others. Only
``aeg_rqt`` takes request credits, so a room bit that was high stays high
until the offered request is accepted, except when the port is
reinitialized. ``lnk_req_ready`` keeps its meaning.

Home line search
~~~~~~~~~~~~~~~~

``aeg_hom`` serves the requests of one line in the order of the cycles in
which it takes them from the queue heads, and of a read and a writeback of
one line taken in the same cycle the read is served first. A request is
given its tracker, its line and its tail in the line's queue (and, for a
read, its blocked-line entry) at the end of the cycle after the one in
which it is taken. A request taken in cycle t searches the blocked-line
entries and writeback trackers for its line in cycle t+1. The search reads
the entries, lines and tails written at the end of cycle t, and leaves out
only the requests taken in cycle t itself. The request then waits for the
holder whose tail it finds.

Let a request R of line X be taken in cycle t.

* A request of X taken in cycle t-1 has its entry or tracker and its tail
  written at the end of cycle t, so R finds it. Its own search in cycle t has
  cleared the tail of the holder before it.
* A request of X taken in cycle t-2 or earlier is found in the same way,
  unless a later request of X has taken over the tail.
* A read and a writeback of X taken together in cycle t miss each other in
  the search. Their lines are compared in cycle t+1 instead, and the
  writeback waits for the read and becomes the line's tail.
* An entry or tracker released at the end of cycle t is not found. One
  released in cycle t+1 is found, but R does not wait for it.

Error reports
~~~~~~~~~~~~~

``aeg_lnk``, ``aeg_hom`` and ``aeg_rqt`` report errors to ``aeg_cfg`` on
``lnk_err``, ``hom_err`` and ``rqt_err`` (``_valid``, ``_code``, ``_info``).
Valid pulses for one cycle per error. The code is the ERR_STATUS bit number
and the info is the ERR_INFO value. For an unexpected message the info holds
the source socket in place of the port. ``aeg_hom`` reports a SnpRsp,
SnpData, CompAck or WbData for a home tracker or blocked-line entry that is
not waiting for it, and ``aeg_rqt`` a CompData or WbGo for a requester
tracker that is not waiting for it or that holds another line address. The message is dropped and no tracker
changes. When several units report in one cycle, ``aeg_cfg`` captures the
link's first, then the home's, then the requester's.

At the home, a read tracker waits for one response from each socket that it
snoops, from the transfer of that snoop on ``hom_snp[d]`` until the response
arrives. A blocked-line entry waits for CompAck from the cycle after the transfer of
its CompData on ``hom_rsp`` until CompAck arrives, and a writeback tracker waits
for WbData from the transfer of its WbGo until WbData arrives. Writeback
trackers never wait for snoop responses and read trackers never wait for
WbData. A response that arrives while its snoop, CompData or WbGo is still
waiting to be sent breaks the protocol, and the home may then either take it
or report it. ``hom_err_valid`` pulses within four cycles of the transfer on
``lnk_hom``, and reports are given in the order of the messages.

Writeback search
~~~~~~~~~~~~~~~~

``aeg_snp`` asks ``aeg_rqt`` for dirty data on ``snp_wbq`` (line address and
snoop tracker). In the cycle of the transfer ``aeg_rqt`` searches its
writeback trackers that hold data and have not given it, together with the
dirty back-invalidation outcome that it takes in that cycle and a WbDirty of
the line accepted on ``llc_wb`` in that cycle. It marks the one found as given,
and later answers once on ``rqt_wbq`` with the snoop tracker, hit and the line,
three cycles after the transfer at the earliest.

``aeg_snp`` registers every LLC snoop response in the cycle it is accepted and
uses it from the next cycle on. A snoop response leaves the register, and its
search is issued, in the first cycle after acceptance in which ``snp_wbq`` is
ready, no parked search or lookup result takes the port, and, for a dirty
response, no search answer writes the snoop line buffer. ``llc_snp_rsp_ready``
is low while a response waits in the register. When no LLC snoop is needed, the
search is issued in the cycle of the lookup result, or later if the port is
taken.

The search of an LLC response always finds dirty data that left the LLC before
the response. Let the response for line X be accepted in cycle t, so its search
runs in cycle t+1 or later.

* A dirty BackInv response for X was sent earlier and, because the LLC answers
  one line in order, was accepted in cycle t-1 or earlier. Its line reaches the
  reserved tracker in cycle t+1 or earlier (Back-invalidation writebacks), so
  the search finds it either as the outcome taken in its own cycle or in the
  tracker.
* A WbDirty of X was accepted on ``llc_wb`` in cycle t or earlier, because the
  LLC holds the response of X while such a WbDirty is presented and not
  accepted. Its tracker holds the line from cycle t+1.

Back-invalidation writebacks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``aeg_biv`` reserves a writeback tracker for a line on ``biv_rsv`` and gets its
number on ``rqt_rsv_id`` with the transfer. It sends the BackInv through
``aeg_snp`` on ``biv_binv`` with tag {1, slot, line}. ``aeg_snp`` uses tags with
bit 8 clear for its own trackers.

An LLC response whose tag has bit 8 set passes through the response register of
``aeg_snp`` and is never held there. If it is accepted in cycle t, ``aeg_snp``
passes it to ``aeg_biv`` on ``snp_biv`` in cycle t+1, and ``aeg_biv`` clears the
line from its slot and presents the outcome to ``aeg_rqt`` on ``biv_fin`` in
the same cycle, dirty with the line or clean. ``aeg_rqt`` registers
``biv_fin`` and takes the outcome in cycle t+2. A dirty line is then written
into the reserved tracker, which starts the writeback flow, and a clean
outcome releases the tracker.

Observation points
~~~~~~~~~~~~~~~~~~

The testbench reads a few internal signals through bound checkers and
hierarchical references. They are part of this specification.

.. list-table:: Observation points
   :header-rows: 1

   * - Signal or instance
     - Description
   * - ``aeg_hom.hom_ser_valid``
     - High for one cycle when a read request becomes the owner of its line
       at the home (its serialization point), before its snoops are sent
   * - ``aeg_hom.hom_ser_addr``, ``hom_ser_opc``, ``hom_ser_rsoc``,
       ``hom_ser_rid``, ``hom_ser_sset``
     - That request's line address, message opcode (4 bits, RdShared or
       RdOwn), requester socket, requester tracker and snoop set (socket
       mask)
   * - ``aeg_hom.hom_ser_tag``
     - The ``mem_req_tag`` of that request's memory reads (6 bits)
   * - ``aeg_hom`` channel ``hom_rsp``, ``aeg_rqt`` channels ``rqt_req``
       and ``rqt_rsp``
     - The message channels of the unit interfaces, watched for CompData,
       CompAck and the replay flag
   * - ``aeg_rfa.g_bank[b].u_ram``
     - The ``aeg_ram_sp_256x768`` wrapper of bank b. Row r holds set r,
       way w in bits [95w+94:95w] in the entry packing above, and macro
       ``g_macro[m].u_macro`` holds row bits [256m+255:256m]. Its macro
       models hold the contents once the bank's write buffer has drained,
       which it does within a few idle cycles.
   * - ``aeg_biv.slot_valid_q``, ``slot_region_q``, ``slot_pres_q``
     - Per slot: busy (bit s of a 4-bit vector), region number (PA[47:12])
       and presence bits (arrays indexed by slot)
