Aegirine-SF verification
========================

The block is verified at the top level by a module-based SystemVerilog
testbench (``tb_top``) that connects two, three or four bridges as a complete
system. Every socket gets an LLC model, a memory model and an APB master, and
every pair of sockets is joined by a link model in each direction. A
transaction-level reference model in one package holds the golden memory and
the line states of every LLC, and predicts every fill and every allowed snoop
set. Expected values come only from that model, which is written from the
interface specification.

Testbench structure
-------------------

``tb_top`` always instantiates four bridges. The test selects how many take
part (2, 3 or 4). The others are held in reset with their clock stopped, so they
cost no simulation time. Socket s has ``socket_id`` s and every bridge has
``socket_present`` set to all sockets in use. Link port k of socket a is joined
to the k-th other socket in ascending order, as the interface specification
requires.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/aeg_ref_pkg.sv``
     - Reference model, shared settings, random generator, counters
   * - ``dv/tb/aeg_tb_llc.sv``
     - LLC model
   * - ``dv/tb/aeg_tb_mem.sv``
     - Memory model
   * - ``dv/tb/aeg_tb_link.sv``
     - Link model, one direction of one socket pair
   * - ``dv/tb/aeg_tb_port_chk.sv``
     - Port checker, bound to ``aeg_top``
   * - ``dv/tb/aeg_tb_hom_chk.sv``
     - Serialization and completion monitor, bound to ``aeg_hom``
   * - ``dv/tb/aeg_tb_rqt_chk.sv``
     - Request and CompAck monitor, bound to ``aeg_rqt``
   * - ``dv/tb/aeg_tb_bind.sv``
     - Bind statements
   * - ``dv/tb/tb_top.sv``
     - Top level, APB tasks, checks at quiescence, tests
   * - ``dv/tb/tb.f``
     - File list in compile order

All random choices are drawn from one xorshift generator in the reference
package, seeded from ``+seed``, so a seed reproduces a run exactly. The
initial state of the design is randomized by the simulator
(``+verilator+rand+reset+2``), and the reset is held for a random 5 to 20
cycles.

Build and run
~~~~~~~~~~~~~

The testbench is compiled together with the design file lists::

   verilator --binary --timing --assert -O2 -x-assign unique -x-initial unique \
       -Irtl/include -f rtl/macros.f -f rtl/aeg.f -f rtl/sva.f -f dv/tb/tb.f \
       --top-module tb_top -Mdir build/vtop/obj -o tb
   build/vtop/obj/tb +test=random_2s +seed=1 +verilator+rand+reset+2

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+test=NAME``
     - ``random_2s``
     - Test to run
   * - ``+seed=N``
     - 1
     - Seed of the stimulus and of the initial memory contents
   * - ``+reqs=N``
     - 3000
     - Reads per socket in the random tests
   * - ``+trace``
     - off
     - Print every transfer at the LLC and memory ports and every
       serialization
   * - ``+max_cycles=N``
     - 3,000,000
     - Cycle watchdog

Every test ends with exactly one line ``PASS <test> seed=<n> ...`` or
``FAIL <test> seed=<n> ...`` followed by the counts of what was checked, and a
failing test ends with ``$fatal``. A ``COVER`` line with the cover point
counts is printed just before it.

Models
------

LLC model
~~~~~~~~~

The LLC model keeps every rule that the interface specification places on the
LLC.

* It holds at most ``llc_capacity`` lines (32 in the random tests) and evicts
  before it reads once full. An M line leaves with WbDirty and its data, an S or
  E line with EvictClean.
* It has at most one read outstanding per line, never reads a line that it
  holds, and never reads a line whose eviction has not been accepted.
* Evicted lines wait in a victim buffer of 4 entries until they are presented
  on ``llc_wb``. A snoop that finds a line in the victim buffer before it is
  presented takes the line (with its data if M), and the eviction is dropped.
  A snoop to a line whose eviction is presented and not yet accepted is held
  until the eviction is accepted, while snoops to other lines are answered.
* Snoops are answered after a random delay of 0 to 12 cycles, in any order
  across lines and in arrival order for one line, and never wait for a fill.
  SnpShared leaves a held line in S or I at random. SnpInv and BackInv leave
  it in I. A response carries data only for M. Other responses carry random
  data, which the bridge must ignore.
* A store picks a line held in E or M at random, writes a fresh value that is
  unique over the run, and reports it to the reference model.
* ``llc_rsp_ready`` and ``llc_snp_ready`` are random (60% in the random tests,
  70% otherwise), and ``llc_req`` and ``llc_wb`` are presented at random.

The model also checks the bridge side of the port: every fill matches an
outstanding read, no snoop opcode is reserved, no snoop tag is reused while
its snoop is outstanding, and no snoop to a line is accepted while that line's
fill is valid and not accepted.

Random traffic draws lines from three pools: lines of regions private to the
socket (three regions, two homed locally and one remotely), all lines of the
system (these and four shared regions), and a conflict pool of one line in each
of 16 regions that fall into one filter set, so the filter must replace entries
with lines present. A read goes to the conflict pool with 30% probability, else
to the socket's own regions with 60% probability, else to any line. Reads are
60% RdShared and 40% RdOwn.

Memory model
~~~~~~~~~~~~

Each socket's memory model answers requests after 10 to 60 cycles, in any
order, with ``mem_req_ready`` random and ``mem_rsp_ready`` honoured. Writes
take effect when accepted. The model checks that each request is for a line
homed at its socket and that no tag is reused while outstanding. The memory
contents of a line that was never written are a function of the line address
and the seed.

Link model
~~~~~~~~~~

Each direction of a socket pair is a FIFO. Every flit is delayed by 5 to 40
cycles, and a flit never leaves before the one ahead of it, so order is kept.
``lnk_tx_ready`` is dropped for 1 to 12 cycles at random (3% of cycles) to model
credit stalls of the physical link. The receiving bridge's ``lnk_rx_ready`` is
honoured. The model decodes header flits to count snoop messages and flags
reserved flit types and reserved opcodes.

APB tasks
~~~~~~~~~

``apb_write``, ``apb_read`` and ``apb_expect`` run one APB4 transfer on a given
socket. A wait state or ``pslverr`` is reported as an error.

Reference model
---------------

The package holds the golden memory, the last value stored to every line in
the order the LLC models perform their stores, and the state of every line in
every LLC (lines in a victim buffer included until their eviction is accepted).
It receives events from the LLC models and from the bound monitors.

.. list-table:: Checks
   :header-rows: 1

   * - Check
     - When
     - Rule
   * - Fill value
     - every ``llc_rsp`` transfer
     - The data equals the golden value of the line at that moment
   * - Granted state
     - every ``llc_rsp`` transfer
     - S or E, and E for RdOwn
   * - Single writer or multiple readers
     - every fill, store, snoop response and at quiescence
     - At most one socket holds the line in E or M, and then no other socket
       holds it
   * - Snoop set
     - every ``hom_ser_valid``
     - Every socket other than the requester that holds a line of the region
       in its LLC, or has a completion of the region sent by a home and not yet
       filled or dropped, is in ``hom_ser_sset``. The snoop set never names the
       requester or an absent socket, and the line is homed at that socket.
   * - Inclusion
     - at quiescence and at the end
     - Every line an LLC holds has its presence bit set in its filter entry,
       or its region is held by a back-invalidation slot with the line's bit set
   * - Final memory
     - at the end
     - Memory holds the golden value of every line that no LLC holds in M.
       After the final flush this holds for every line.
   * - Port rules
     - every cycle
     - Valid and payload are held until the transfer on ``llc_rsp``,
       ``llc_snp``, ``mem_req`` and ``lnk_tx``. For 256 cycles after
       ``rst_n`` rises no input ready and no output valid is high.
   * - Memory tags, homes and snoop tags
     - every transfer
     - As listed under Models

A request whose completion is later dropped for replay may break the snoop-set
rule at its serialization point, because the replay rule exists to repair it.
The check therefore records a violation at the serialization point and reports
it only when the next fill of that line at that socket arrives after that
serialization. A later serialization of the same request (its replay) replaces
the record. A completion counts as on its way from its transfer on the home's
``hom_rsp`` channel until the fill is accepted, or until the requester sends
CompAck without a fill, which marks a dropped completion.

The filter contents are read from the bank macro models at
``u_bridge.u_rfa.g_bank[b].u_ram.g_macro[m].u_macro.mem[set]``, macro m holding
bits 256m+255 to 256m of the set row, and the slots from
``u_bridge.u_biv.slot_valid_q``, ``slot_region_q`` and ``slot_pres_q``. The
port checker requires 200 quiet cycles on every port and link before these are
read, so the write buffers have drained.

Watchdogs
~~~~~~~~~

A test fails when it runs past ``+max_cycles``, when no fill is accepted for
40,000 cycles while any port or link is busy, when a directed read gets no fill
within 20,000 cycles, or when the system does not become quiet within 200,000
cycles of a drain.

Tests
-----

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Sockets
     - What it covers
   * - ``rd_shared_local``
     - 2
     - RdShared to a line homed locally and to one homed remotely. Fills are E
       with the memory value, and the first read of a region snoops every other
       socket.
   * - ``rd_shared_remote``
     - 2
     - Socket 0 reads a line homed at socket 1 (E), then socket 1 reads it.
       Socket 1 must snoop socket 0 and be granted S.
   * - ``rd_own_remote_with_sharer``
     - 2
     - A line shared by both sockets is read with RdOwn by socket 0. The sharer
       must be snooped and left in I, and the grant is E. A store follows and
       socket 1 then reads the dirty value through a snoop, after which memory
       must hold it.
   * - ``wb_dirty``
     - 2
     - RdOwn, store and WbDirty of a line homed remotely and of one homed
       locally. Memory must hold the stored values, and later reads by the other
       socket must return them.
   * - ``evict_clean``
     - 2
     - EvictClean clears the line's presence bit and a later read fills E.
   * - ``private_relearn``
     - 2
     - A region read by socket 0 alone becomes Private and the next read is
       serialized with an empty snoop set and sends no snoop over the link. A
       read by socket 1 makes it Shared with socket 1 as sharer. After socket 1
       evicts its line, the next snooped read finds no remote holder and the
       region is Private again.
   * - ``victim_backinv``
     - 2
     - Socket 0 writes one line in each of 10 regions of one filter set. The
       ninth and tenth allocations replace entries with a line present, so the
       LLC must see BackInv, lose those lines, and the dirty data must reach
       memory. Inclusion is checked after every step.
   * - ``latency``
     - 2
     - An idle bridge reads a Private region homed locally. The cycles from the
       ``llc_req`` transfer to ``mem_req_valid`` are printed as
       ``latency_cycles=<n>``, and the test fails above 6.
   * - ``reset_first_cycle``
     - 2
     - An APB read of ID and an ``llc_req`` are presented in the first cycle
       after reset. APB must answer at once, ``llc_req_ready`` must stay low
       until ``STATUS.INIT_DONE`` and for at least 256 cycles, and the read
       must then complete.
   * - ``random_2s``
     - 2
     - Random RdShared, RdOwn, stores, WbDirty and EvictClean over the pools
       above, with backpressure on every channel, in four phases with a
       quiescence check after each, then a flush of every LLC and the final
       memory check. 3,000 reads per socket by default.
   * - ``random_3s``
     - 3
     - The same with three sockets
   * - ``random_4s``
     - 4
     - The same with four sockets
   * - ``reset_traffic``
     - 2
     - Random traffic, a reset of the whole system with traffic in flight,
       then random traffic again with every check. After the reset the golden
       memory restarts from the memory contents.
   * - ``selftest_fill``
     - 2
     - Checker self-test. Every 40th store is recorded with a wrong golden
       value, and the test passes only if a fill or memory check reports it.
   * - ``selftest_sset``
     - 2
     - Checker self-test. Every 8th serialization is checked as if its snoop
       set were empty, and the test passes only if a missed holder is reported.
   * - ``selftest_inclusion``
     - 2
     - Checker self-test. A line the bridge never saw is added to an LLC, and
       the test passes only if the inclusion check reports it.

Every test requires at least one fill, one snoop-set check and one request.
The random tests and ``reset_traffic`` also require LLC snoops, replays, back-invalidations,
inclusion checks and memory checks, and ``victim_backinv`` requires
back-invalidations. A count of zero fails the test.

Cover points
------------

The ``COVER`` line reports the following counts.

.. list-table:: Cover points
   :header-rows: 1

   * - Name
     - Event
   * - ``unsnooped``
     - A read serialized with an empty snoop set
   * - ``replays``
     - A read sent with the replay flag
   * - ``dropped``
     - A CompAck sent for a completion that was not filled
   * - ``violations_dropped``
     - A serialization that broke the snoop-set rule and was repaired by replay
   * - ``backinv``
     - A BackInv at an LLC
   * - ``victims_given``
     - A dirty line taken from the victim buffer by a snoop
   * - ``snoop_held_cycles``
     - Cycles in which a due snoop waited behind a presented eviction
   * - ``wb_cancelled``
     - A WbData sent with the cancelled flag
   * - ``granted_s``, ``granted_e``
     - Fills granted S and E

Not covered
-----------

The testbench does not yet change run-time modes (filter enable, way mask,
join and leave), inject malformed flits or credit errors on the links, or
reset one socket alone. The cover point ``snoop_held_cycles`` has stayed at
zero in every run so far, because the bridge accepts ``llc_wb`` before a
snoop to the same line falls due, so the rule that holds a snoop behind a
presented eviction is kept by the model but not exercised.
