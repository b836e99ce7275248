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

Each socket is one instance of the socket wrapper ``aeg_tb_sock``, which holds
the bridge, the LLC model and the memory model and exposes the bridge's link
and APB ports and a busy flag. The performance bench instantiates the same
wrapper with its parameter ``PERF_LLC`` set, which selects the LLC model for
large capacities in place of the one described below. Both LLC models take
their port list from one include file, so the two cannot drift apart. The
instance paths of a socket are therefore the same in both benches.

.. list-table:: Instance paths of socket s
   :header-rows: 1

   * - Path
     - Contents
   * - ``g_sock[s].u_sock``
     - Socket wrapper
   * - ``g_sock[s].u_sock.u_bridge``
     - ``aeg_top``
   * - ``g_sock[s].u_sock.g_llc.u_llc``
     - LLC model
   * - ``g_sock[s].u_sock.u_mem``
     - Memory model
   * - ``g_sock[s].u_sock.llc_*``, ``g_sock[s].u_sock.mem_*``
     - The bridge's LLC and memory port signals
   * - ``g_from[a].g_port[k].u_link``
     - Link model from socket a on its port k

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/aeg_ref_pkg.sv``
     - Reference model, shared settings, random generator, counters
   * - ``dv/tb/aeg_tb_llc.sv``
     - LLC model
   * - ``dv/tb/aeg_tb_llc_ports.svh``
     - Port list of both LLC models
   * - ``dv/tb/aeg_tb_sock.sv``
     - Socket wrapper, shared with ``tb_perf``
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

``make test`` runs the test list on the team simulator. ``make test SIM=verilator`` runs it
under Verilator through ``dv/sim_verilator.sh``, which builds each bench once into
``$(BUILD)/verilator/<bench>`` and rebuilds it when a source file or the build command changes.
The build command of the top-level bench is::

   verilator --binary --timing --assert -O2 -fno-inline-funcs -Wno-IMPURE \
       --output-groups 0 --output-split-cfuncs 5000 -j 3 \
       -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
       --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
       -Irtl/include -f rtl/macros.f -f rtl/aeg.f -f rtl/sva.f -f dv/tb/tb.f \
       --top-module tb_top -Mdir build/verilator/top/obj -o build/verilator/top/sim
   build/verilator/top/sim +test=random_2s +seed=1 +verilator+seed+1 +verilator+rand+reset+2

``VERILATOR_JOBS`` sets the compile jobs (3 by default) and does not cause a rebuild. The
options that differ from a plain build keep the C++ compile short.

* ``-fno-inline-funcs`` keeps every task and function a C++ function of its own. With inlining,
  every test task folds into the one initial block of ``tb_top``, which became a single
  coroutine of about 307,000 lines in a 25 MB file that the compiler did not finish within 25
  minutes. Without inlining the largest function has about 26,000 lines. The tasks of
  ``tb_top`` write its own variables, which Verilator reports as IMPURE for a task that is not
  inlined, so that warning is switched off and the results are compared with the team simulator
  test by test.
* ``--output-groups 0`` compiles each of the 117 C++ files on its own instead of joining them
  into one file per job, so the jobs stay busy.
* ``--output-split-cfuncs 5000`` splits the largest scheduling functions.
* The C++ compiler runs at ``-O1`` for the model and ``-O0`` for its construction and settle
  code. A 1.5 MB file took 11 s at ``-O0``, 18 s at ``-O1`` and 28 s at ``-Os``, the default.

The four bridges are compiled as four copies of their code, because Verilator gives every
instance its own scheduling functions, and the build holds 77 MB of C++ in all.

``make test SIM=verilator`` builds every bench of the list before the first test
starts, so no test's time limit covers a build. The whole list (149 rows, all four
benches) was run under Verilator, three tests at a time, on a shared 8-core machine
under heavy load. The builds took 791 s (``perf``), 85 s (``rfa``) and 700 s (``top``)
with three compile jobs, and the tests about 40 minutes. 147 rows passed and
``perf/mode_stop`` failed as expected. ``perf/snoop_ratio`` ran out of the usual
limit of 600 s under that load and passed in 509 s when run with the limit of
``make snoop_ratio``. The list was run under the team simulator at the same
time, two tests at a time. Of the 126 rows that finished there within the time
available, every one gave the same verdict as under Verilator, and of the
tests added with the random race knobs, ``search_backpressure``,
``random_races_2s`` seed 1, ``random_races_3s`` seed 2 and ``random_races_4s``
seed 1 were run there on their own and passed. ``wait_pins_nothing`` and
``random_races_3s`` seed 1 ran out of the 600 s limit there under that load,
so they have no verdict from the team simulator yet. The counts in the PASS lines
differ between the two simulators, because the order in which processes of one
time step run differs.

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
* It has at most one read outstanding per line and never reads a line whose
  eviction has not been accepted. It reads a line that it holds only when
  ``upgrade_pct`` is set (``random_upgrade``), and then sends RdOwn for a
  line in S and does not evict the line until the fill.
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
* A BackInv can be given an extra delay (``binv_delay_min`` to
  ``binv_delay_max`` cycles), and BackInv answers can be held until a set cycle
  (``binv_not_before``). A snoop behind a held BackInv of its line is held
  with it, because responses for one line never pass each other.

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
credit stalls of the physical link. A test can give the links into one socket
a stall rate and length of their own. The receiving bridge's ``lnk_rx_ready`` is
honoured. A test can hold a link through its ``hold`` input. A held link
accepts flits as usual but delivers none past the end of the current message,
so the flits queued meanwhile arrive at the line rate once it is let go. The
model decodes header flits to count snoop messages, flags reserved flit
types and reserved opcodes, and in ``tb_top`` checks the line of every SnpData
that it carries. It also passes every message to the reference package, which
times each CompAck from the fill of its line and the snoop copies of each
read from the first copy.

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
   * - Snoop data
     - every SnpData accepted by a link model
     - The line equals the golden value of the line at that moment. The home
       cannot grant the line again before the SnpData has reached it, so no
       later store can have changed the golden value. SnpData that a home
       sends to itself does not pass a link and is checked through the fill
       it supplies.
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
   * - Filter precision
     - every LLC snoop answered I, and every snoop answer with the
       region-present bit set (SnpRsp or SnpData on a link, or a home's own
       answer in the set field of its CompData)
     - Allowed only while the snooped socket has a reason that the
       specification gives: a read of the line from its lookup to its fill, an
       eviction until its filter op, a writeback tracker until WbData, a
       BackInv until its response, a line given up to a SnpShared until a
       SnpInv, BackInv or new read of it, and for the region bit also a read
       tracker until it retires. The random tests fail on any other case, and
       the directed tests only report it.
   * - Port rules
     - every cycle
     - Valid and payload are held until the transfer on ``llc_rsp``,
       ``llc_snp``, ``mem_req`` and ``lnk_tx``. For 256 cycles after
       ``rst_n`` rises no input ready and no output valid is high.
   * - Memory tags, homes and snoop tags
     - every transfer
     - As listed under Models

The directed tests of corner cases also read an event log kept by the package:
``llc_req`` transfers, serializations with their snoop sets, requests with the
replay flag, CompAck with or without a fill, WbData with the cancelled flag,
SnpData messages seen on a link, and fills. A test uses it to find out which
outcome a race took and fails when the race did not happen.

A request whose completion is later dropped for replay may break the snoop-set
rule at its serialization point, because the replay rule exists to repair it.
The check therefore records a violation at the serialization point and reports
it only when the next fill of that line at that socket arrives after that
serialization. A later serialization of the same request (its replay) replaces
the record. A completion counts as on its way from its transfer on the home's
``hom_rsp`` channel until the fill is accepted, or until the requester sends
CompAck without a fill, which marks a dropped completion.

The specification bounds neither the retirement of a read after CompAck nor
the filter op of an eviction, which waits behind an older read tracker of its
line, so the precision check allows each 64 cycles, and a BackInv 8 cycles
after its response reaches the bridge. The longest of these gaps seen in the
random tests was 142 cycles, from an eviction held behind its read to an LLC
snoop, which the hold behind the read covers. A flagged case is printed with
the events of its line and region and the way the LLC gave the line up.

The filter contents are read from the bank macro models at
``g_sock[s].u_sock.u_bridge.u_rfa.g_bank[b].u_ram.g_macro[m].u_macro.mem[set]``,
macro m holding bits 256m+255 to 256m of the set row, and the slots from
``u_bridge.u_biv.slot_valid_q``, ``slot_region_q`` and ``slot_pres_q``. The
port checker requires 200 quiet cycles on every port and link before these are
read, so the write buffers have drained.

Reads inside the bridge
~~~~~~~~~~~~~~~~~~~~~~~

No test forces or deposits a signal inside the bridge. The tests drive the
ports, and most checks use the ports and the bound monitors. The reads below
still reach inside the bridge by hierarchical reference. Those marked as
observation points read signals that the Observation points section of the
interface specification names for the testbench.

.. list-table:: Hierarchical reads into the bridge
   :header-rows: 1

   * - Signals
     - Read by
     - Use
     - Observation point
   * - Filter macro rows and back-invalidation slots
     - ``tb_top`` (inclusion, filter entries, ways in use, slots busy)
     - Inclusion check of every test, entry and way checks of the directed
       and mode tests, slot waits of ``backinv_meets_snoop`` and
       ``mc8_wake``
     - yes
   * - ``hom_ser_*``, ``hom_rsp`` and ``rqt_req`` channels
     - ``counters``, ``counters_exact``, ``learn_*``, ``mc10_learn_wake``,
       ``local_home_block``, the snoop split of ``snoop_ratio``
     - Snoop sets, trackers and request timing
     - yes
   * - ``rfa_res_valid``, ``rfa_res_swp_pinned``, ``rfa_res_addr``
     - ``mask_random``
     - Requires a sweep result that met a pinned entry
     - no
   * - ``snp_wbq_valid``, ``rqt_wbq_ready`` of socket 0
     - ``search_refused``
     - Requires a writeback search offered while the requester refused it
     - no
   * - Filter op channels (``rqt_req_op``, ``snp_op``, ``rqt_mrg``,
       ``rqt_rpl``, ``biv_swp``, their readies and ``rqt_cancel_p1``) and
       ``cfg_epoch``
     - ``tb_perf``
     - Lookups per clock of ``throughput``, the op counts, and the windows
       of the mode-change tests
     - no

The channels in the second row are also watched by the bound monitors, which
log the same events for the reference model.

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
   * - ``reset_traffic_3s``, ``reset_traffic_4s``
     - 3, 4
     - ``reset_traffic`` with three and four sockets. The test fails when no
       read, eviction, snoop, completion or flit was open when the reset came.
   * - ``epoch_random``
     - 4
     - Random traffic while every socket applies ``FILTER_EN`` 0 and 1 in
       turn, six to nine times, each APPLY written as soon as the previous
       flip has been read. Every read accepted after a flip to broadcast mode
       and serialized before the next APPLY must snoop every other socket.
       The test counts the lines that had a WbDirty accepted before a flip
       and a read of the same socket accepted after it with the WbData not
       yet sent, and the lines whose read was accepted before a flip and
       still unfilled when another socket's read of the line was accepted
       after it. Both counts must be above zero.
   * - ``mask_random``
     - 4
     - Five rounds of random traffic with 60% of the reads to the conflict
       set, each applying a random way mask of one to five ways (all eight
       in the third round) under traffic. After a round that removed ways,
       no filter holds an entry outside the mask. A mask may add and remove
       ways in one APPLY. At least one sweep result must report a pinned
       entry in the conflict set. While none has, further rounds follow, up
       to 13 in all, with all eight ways in every third round. On seed 108
       no read held an entry outside the mask when the sweeps reached the
       conflict set in any of the first five rounds.
   * - ``random_upgrade``
     - 3
     - ``random_3s`` with 500 reads per socket in each phase, where 20% of the
       reads are RdOwn of a line the LLC holds in S. The line may be snooped
       away while the upgrade is outstanding. At least one upgrade and one
       snoop that finds such a line in S are required.
   * - ``leave_random``
     - 4
     - Random traffic on every socket over links of 100 to 400 cycles.
       Socket 3, which homes no memory, stops its reads and leaves while the
       others keep reading, and must report ``DEPARTED`` with nothing open at
       its LLC. The others then remove it, and no entry may name it after
       their departure sweeps. It is reset alone, added back, and random
       traffic on all four sockets follows. The test fails when no flit to
       or from socket 3 was on a link when ``DEPARTED`` was read.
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
   * - ``selftest_line_order``
     - 3
     - Checker self-test. ``backinv_meets_snoop`` with an LLC model that
       carries out a BackInv before a later snoop of the line but returns the
       snoop response first. The test passes only if a stale fill is
       reported.

Every test requires at least one fill, one snoop-set check and one request.
The random tests and the ``reset_traffic`` tests also require LLC snoops, replays, back-invalidations,
inclusion checks and memory checks, and ``victim_backinv`` requires
back-invalidations. A count of zero fails the test.

Random race tests
~~~~~~~~~~~~~~~~~

The plain random tests reach the pipeline races of the filter only now and
then, because their reads spread over many sets and their LLC and links keep
up with the bridge. ``random_races_2s``, ``random_races_3s`` and
``random_races_4s`` run the four phases of ``random_2s`` with 2,000 reads per
socket and the knobs below, so that the races are also met by random traffic
and not only by the directed tests. Each knob is drawn from the seed within the
range given, and a plusarg overrides it. A narrow way mask is applied on every
bridge before the traffic starts, and the bridges then run with it to the end.
The test list runs ``random_races_2s`` and ``random_races_4s`` on seed 1 and
``random_races_3s`` on seeds 1 and 2. They apply every check of the random
tests and require the same counts to be above zero. The knobs are drawn after
the reset, from the same generator as the traffic, so one seed gives other
knob values under the team simulator than under Verilator. The ``knobs`` line
of the log gives the values, and the plusargs repeat a run under the other
simulator.

.. list-table:: Knobs of the random race tests
   :header-rows: 1

   * - Knob
     - Plusarg
     - Range
     - Effect
   * - Hot sets
     - ``+hot_sets``, ``+hot_pct``
     - 2 to 3 sets, 40% of reads
     - Each hot set has 12 regions of 3 lines, more regions than ways, so
       reads of one set follow each other closely, pin every active way and
       take set reservations
   * - LLC size
     - ``+llc_lines``
     - 8 to 12 lines
     - Evictions and WbDirty on nearly every read
   * - LLC port stalls
     - ``+llc_ready``, ``+binv_delay``
     - 30% to 45% ready, BackInv answers 40 to 80 cycles late
     - Fills and snoops wait at the LLC port, and victim regions stay in
       their back-invalidation slots
   * - Reads behind BackInv
     - ``+binv_chase``
     - 25% of reads
     - While a BackInv is outstanding, the LLC reads another line of its
       region, so the read parks until the slot frees
   * - Link stalls
     - ``+link_stall``
     - 5% to 10% of cycles, 1 to 40 cycles each
     - Completions, snoop responses and WbGo arrive late and in bursts
   * - Way mask
     - ``+way_mask``
     - 1 to 3 adjacent ways
     - Fewer victims, so pinned sets and Retry are common

Snoop answers are delayed by up to 20 cycles. The tests print these counts of
port-visible events, taken by the LLC model: reads of one filter set accepted
on ``llc_req`` in consecutive cycles (``set_back_to_back``), reads accepted
while other reads of at least as many other regions of the set as there are
active ways were outstanding (``read_full_set``), reads of a region whose
BackInv was outstanding at the LLC (``read_binv_region``), cycles with a
snoop or BackInv waiting on ``llc_snp`` (``snoop_waits``), cycles with a
WbDirty or EvictClean presented and refused (``wb_refused``), and the cover
point ``snoop_held_cycles``. The replays are counted by the reference model.
The counts show that the conditions arise at the ports. Cover points bound to
the units confirm that the pipeline races themselves were hit.

Corner-case tests
~~~~~~~~~~~~~~~~~

These tests drive one race many times, with the link latency fixed at 20
cycles and no link stalls where the timing between sockets matters, and use a
fresh region for every trial. Each trial asserts the outcome that the
interface specification allows, and each test fails when the race it is
built for never happened. A, B and C are sockets 0, 1 and the last socket.

.. list-table:: Corner-case tests
   :header-rows: 1

   * - Test
     - Sockets
     - What it covers
   * - ``downgrade_race_2s``, ``downgrade_race_3s``
     - 2, 3
     - A holds a region Private and reads line x of it unsnooped while C reads
       line y of it, homed at socket 1. C's read is issued from 60 cycles per
       link hop before A's read to 120 cycles after it, in steps of 6 (30
       trials with two sockets, 40 with three). Each trial ends in one of
       three outcomes: A's read is replayed, and the replay must snoop every
       other socket; A's read is ordered after C's snoop and its snoop set
       holds C; or the two do not overlap, and A's fill must then come no
       later than 60 cycles after C's snoop can have reached A. Every replay
       must follow exactly one dropped completion. A replay and a read
       ordered after the snoop are both required.
   * - ``dr04_sweep``
     - 2
     - A's read of line y and C's read of the same line in a region Private at
       A and homed at A. The first trial measures the cycles from C's read to
       its serialization at A's home, then A's read is issued from 14 cycles
       before to 11 cycles after that point, one cycle apart. Both a replay
       and a read ordered after the snoop are required.
   * - ``replay_count``
     - 3
     - Random traffic with 30% of reads to the socket's own regions. Replays
       must be non-zero and equal to the dropped completions. The counts of
       replays after an unsnooped serialization and after one that met dirty
       data are printed.
   * - ``backinv_meets_snoop``
     - 3
     - A holds two dirty lines in each of eight regions of one filter set
       (homed at B). BackInv answers are delayed by 120 to 200 cycles. In four
       rounds A fills a new region of the set, and once the victim shows in a
       slot, C reads one of its dirty lines while A reads another line of
       the victim region and, once the BackInv has taken it, the dirty line
       again. The snoop from C must queue behind the BackInv at A's LLC, be
       answered I, and C's fill must carry A's data. The victim is the
       region that turns up in a slot that was free when the round began,
       and the lines A reads back are stored again where they are granted E,
       because a region can be a victim in two rounds.
   * - ``dr02_given``
     - 3
     - A holds x dirty (homed at B). B sends RdOwn x and C RdShared x while A
       evicts x with WbDirty 0 to 11 cycles later. A's WbData must be
       cancelled exactly when A gave its data to a snoop, A gives it at most
       once, and memory must hold the last value. At least one trial must
       have C serialized with A in its snoop set before A's WbData.
   * - ``dr01_dirty_replay``
     - 3
     - A's entry is Shared with B, B holds y in M, and A sends RdOwn y with
       snoop set {B} while C reads z of the region (homed at C) from 10 cycles
       before to 62 cycles after. A replayed RdOwn must fill with B's value,
       memory must hold it, and at least one replay must follow a
       serialization that met the dirty line.
   * - ``dr06_backinv_dirty``
     - 3
     - Eight regions of one set with six dirty lines each at A. Three more
       regions are filled while B and C read lines of the old regions, so
       victims with six dirty lines are back-invalidated while reads and
       snoops go on. The test must drain, memory must match after the final
       flush, and at least one victim must have had more than four dirty
       lines.
   * - ``mc6_pin``
     - 2
     - Seven ways of a set hold a region with two lines each, then two misses
       of new regions of that set are accepted one cycle apart. The first
       takes the invalid way and must keep it, the second must evict one of
       the older regions (exactly two BackInvs), and both entries must hold
       their lines. Six trials.
   * - ``mc8_wake``
     - 2
     - Twelve misses in one set fill the ways and all four slots, whose
       BackInv answers are held. A thirteenth miss is issued and the answers
       are released from 0 to 11 cycles after it. The miss must leave the
       requester within 100 cycles of the first slot freeing, well short of
       the 256-cycle re-entry. Twelve trials.
   * - ``llc_order``
     - 3
     - Random traffic with LLC snoop answers delayed by up to 150 cycles,
       BackInv by up to 250, and returned in random order across lines and in
       order for one line. At least one response must pass an older one.
       Ends with the flush and the final memory check.
   * - ``wb_meets_binv``
     - 2
     - A holds six dirty lines in each of eight regions of one filter set.
       Twelve more regions of the set are filled, and while each one's
       victim is back-invalidated A's LLC evicts 32 dirty lines of other sets
       with WbDirty presented in every free cycle. WbDirty acceptances in the
       cycle of a dirty BackInv response are counted and must be non-zero.
       B then reads every written line, and memory must match after the
       final flush.
   * - ``snoop_burst_wb``
     - 4
     - In eight rounds A holds 48 dirty lines homed at the other three
       sockets (links at a fixed 40 cycles). A evicts half of them while
       each home reads all of them and eight lines of the region A does not
       hold, so snoops meet A's writeback trackers before WbGo. Snoop data,
       fills and memory are checked by the reference model. At least one
       snoop must be answered from a writeback tracker and one with dirty
       LLC data.
   * - ``pinned_set_snoop``
     - 3
     - In six trials A reads lines of eight new regions of one filter set with
       every fill held, so all eight ways are pinned. Each of the eight must
       be serialized while the fills are held. A ninth read of a new region
       of the set must wait, and C then misses in that region and snoops A.
       After the fills are released the ninth read must be serialized once,
       with C in its snoop set, and never replayed.
   * - ``search_backpressure``
     - 4
     - In four rounds A learns 12 regions homed at the other sockets and
       holds 24 dirty lines homed there. The links into A are then held for
       200 to 320 cycles while A evicts the dirty lines and the others read
       36 lines of the learned regions that A does not hold. When the links
       are let go, A receives the WbGo of its writebacks and the snoops in
       one burst, and answers the snoops without its LLC. Every read must
       fill, memory must match, and at least one snoop must have waited on
       a held link.
   * - ``wait_pins_nothing``
     - 2
     - Six trials with a ``WAY_MASK`` of 0x01. A first reads 100 new regions
       of one set, so every read tracker last looked up the one active way
       of that set. A then evicts a dirty line y homed at B and reads it
       again over links of 200 cycles, so the read of y waits behind its
       writeback without a lookup. A miss of a new region of the set follows.
       The entry in the active way has no tracker that looked it up, so the
       miss must leave the requester within 100 cycles of its acceptance on
       ``llc_req``, before y is filled. The bound is the test's own, since the
       specification gives none.

The scenarios of the protocol model map onto these tests as follows. MC-1 is
``backinv_meets_snoop``, MC-2 is ``dr02_given``, MC-3 is
``dr01_dirty_replay``, MC-6 is ``mc6_pin``, MC-7 is ``dr04_sweep`` and
``mc7_mark``, MC-8 is ``mc8_wake``, MC-10 is ``mc10_learn_wake`` and MC-11 is
``mc11_merge_snoop``. MC-6, MC-7 and MC-8 are pipeline races, so the tests see only
their outcome at the ports and cannot tell which pipeline stage acted. MC-4
and MC-5 are both ``mc4_leave_read``, and MC-5 is also part of
``leave_join``.

Writeback path and snoop spread tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/tb_tests_wbpath.svh``. They fill the writeback
path of socket 0 (A) from the ports until a unit refuses work, and spread the
snoops of one read over links of different speed. The list runs
``search_refused``, ``eviction_refused``, ``eviction_refused_link`` and
``snoop_split_4s`` on seeds 1 and 2 and ``snoop_split_3s`` on seed 1. Every fill and every SnpData on a
link is checked by the reference model.

.. list-table:: Writeback path and snoop spread tests
   :header-rows: 1

   * - Test
     - Sockets
     - What it covers
   * - ``search_refused``
     - 4
     - In four rounds A writes 32 lines homed at A and 36 lines homed at the
       others. The links into A are held while the other sockets read the 36
       remote lines, and A's memory is stalled while A evicts all 68 lines
       back to back. After 150 cycles memory (2 to 4 cycles, always ready)
       and links are let go together. The held snoops find their lines in
       A's writeback trackers, and their search answers carry data, while
       the local home sends WbGo as its writes are acknowledged and A's
       WbData read the same buffer port. The test requires a cycle in which
       ``aeg_snp`` offered a search on ``snp_wbq`` and ``aeg_rqt`` refused
       it, read inside the bridge. Every read must fill with the stored
       value and memory must match.
   * - ``eviction_refused``
     - 3
     - In three trials A writes 128 lines homed at A, then memory is stalled
       and A evicts them all. The home's writeback trackers stay busy, A's
       trackers fill with writebacks waiting for WbGo, and ``llc_wb`` must
       be refused for 64 cycles in a row. B then reads the line of the held
       WbDirty and C a line still in the victim buffer. After 400 cycles the
       held eviction must still be refused and B must have no fill. Memory
       is then let go. B's fill must carry A's data, taken from the
       writeback tracker after the LLC answered I, and that line's WbData
       must be cancelled. C's line is given up from the victim buffer and
       must send no WbData. The LLC model must have held a snoop behind the
       presented eviction.
   * - ``eviction_refused_link``
     - 4
     - The writeback path is filled through the links instead. A writes 120
       lines homed at D and one line x homed at C, and the links from C and
       D into A are held, so WbGo and writeback credits stay on them. In a
       first pass A evicts D's lines one at a time until one is refused for
       64 cycles, which gives the number that A accepts. In two trials B
       then reads x, whose snoop waits on the held link from C, A evicts
       that number of D's lines, each of which must be accepted, and then
       x, which must be refused. The link from C is let go first. After 200
       cycles x must still be held, and the link from D is then let go. B's
       fill and the one SnpData of x on the link must carry A's data, and
       the WbData of x must be cancelled.
   * - ``snoop_split_3s``, ``snoop_split_4s``
     - 3, 4
     - Random traffic as in ``random_3s`` with 1,600 reads per socket and
       70% of reads outside the socket's own regions. ``lnk_tx_ready`` of
       every link into the last socket drops at 12% of cycles for up to 60
       cycles, against 3% and 12 cycles on the other links. The link models
       count the reads whose snoops left their home on two or more links and
       how far apart in cycles, keyed by home and line and restarted at each
       serialization, because a home serializes the reads of one line one
       after another. The test requires at least one such read. Either order
       of the copies is allowed, so no order is checked.

Register, link error and mode tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/tb_tests_modes.svh``, which is included in
``tb_top``. The link model can put a test's flits on the receive side of a
bridge port. It inserts them only between messages, never between a header
flit and its data flits.

.. list-table:: Register, link error and mode tests
   :header-rows: 1

   * - Test
     - Sockets
     - What it covers
   * - ``regs``
     - 3
     - Every register is read in the first cycles after reset and must hold
       its reset value (``MEMBERS`` equal to ``socket_present``, the first
       counter 0, ``STATUS`` and ``LINK_STATUS`` 0). After the walk
       ``STATUS`` must read ``INIT_DONE`` alone and ``LINK_STATUS`` every member
       port. On every bridge, ``HOME``, ``MODE_SHADOW``, ``REQ_EN`` and
       ``IRQ_EN`` are written one byte lane at a time, and the other lanes
       must keep their values. ``pslverr`` with every register unchanged is
       required for ``HOME.SHIFT`` of 0, 11, 47 and 63, a ``WAY_MASK`` of 0,
       a write to each read-only register and to the first counter, and any
       access to four unmapped addresses. A read presented with ``REQ_EN``
       clear must not be accepted for 400 cycles and must complete once it is
       set. ``PREV_EPOCH_DRAINED`` is not checked at reset.
   * - ``link_errors``
     - 2
     - After random traffic, socket 0 port 0 receives a flit of type 3, a
       header with opcode 8 and a read credit return of 7 on full credits.
       ``ERR_STATUS`` must then read ``FLIT`` and ``CREDIT``, ``ERR_INFO``
       must keep the first error, and ``irq`` must follow ``ERR_STATUS &
       IRQ_EN`` over eight enable values. Write-1-to-clear is checked per bit.
       Opcode 12, snoop and writeback credit overflows and a flit of type 0
       are then injected one at a time, each captured after a clear
       (``ERR_INFO`` code is the ``ERR_STATUS`` bit number, and for a
       reserved opcode also the opcode and line address). Six more malformed
       flits are injected between the flits of live traffic. Socket 1 must
       report nothing, and traffic before, during and after must pass every
       check.
   * - ``way_mask_reduce``
     - 2
     - Each socket fills one filter set with eight regions. Under random
       traffic, both bridges apply a ``WAY_MASK`` of 0x0F. ``MODE_ACTIVE``
       must show the new mask with the epoch flipped, ``STATUS`` must show
       ``SWEEP_BUSY`` and then clear it, and afterwards no filter bank may hold
       a valid entry in ways 4 to 7. Six regions of a fresh set must then end
       in ways 0 to 3 exactly. A mask of 0xFF applied on an idle system must
       let eight regions of a fresh set fill all eight ways at once. The same
       is done for a single way (0x20), then 0xFF is restored, with inclusion
       and memory checked after each phase.
   * - ``filter_toggle``
     - 3
     - Under random traffic, every bridge applies ``FILTER_EN`` 0 and later 1,
       then 0 and 1 back to back. Every read accepted after its bridge showed
       broadcast mode and serialized before the APPLY that ends it must carry
       the snoop set of every other socket. After the filter returns, some
       reads must snoop fewer sockets. The epoch must flip on every APPLY, and
       at least one back-to-back APPLY must show ``APPLY_PENDING`` while the
       previous epoch drains.

Target measurements
-------------------

The throughput, snoop-ratio and mode-change targets of the interface
specification are measured by a bench of their own (``tb_perf``), and each is a
test that prints its figure and fails when the target is missed. The bench
holds four bridges with their memory models and link models, as ``tb_top``
does, and three socket models. A test either connects bridge 0 to the three
socket models and holds the other bridges in reset with their clocks stopped,
or runs the four bridges against each other. The reference model, the bound
monitors and the port checker are the same as in ``tb_top``, so every fill is
checked against the golden value and every serialization against the snoop-set
rule. The socket models hold no lines in the reference model, so with them the
snoop-set rule has no holder to check. Every run ends with a drain, and ``ERR_STATUS`` of every running bridge
must then read zero.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/perf/aeg_perf_pkg.sv``
     - Workload settings, address streams, per-socket counts, pipeline stall
       and stop counts
   * - ``dv/perf/aeg_perf_rfa_mon.sv``
     - Monitor bound to ``aeg_rfa``, pipeline stall causes
   * - ``dv/perf/aeg_perf_stop_mon.sv``
     - Monitor bound to ``aeg_top``, what holds ``llc_req_ready`` low
   * - ``dv/perf/aeg_perf_llc.sv``
     - LLC model for large capacities
   * - ``dv/perf/aeg_perf_sock.sv``
     - Socket model, the far end of one link of bridge 0
   * - ``dv/perf/tb_perf.sv``
     - Top level, APB tasks, lookup and filter op counters
   * - ``dv/perf/tb_perf_tests.svh``
     - The three measurements
   * - ``dv/perf/perf.f``
     - File list in compile order

Models
~~~~~~

The LLC model keeps every line it holds in a table with a random pick in
constant time, so it can hold 16,384 lines. It presents a new read whenever its
request channel is free and the workload offers one. A drawn line that the LLC
holds, reads or evicts counts as a hit and another line is drawn, up to eight
times in a cycle. A fill of a RdOwn is written at once, so the share of dirty
evictions follows the share of RdOwn. Once the model holds more lines than its
capacity, every fill makes a random resident line a victim, which is presented
on ``llc_wb`` in order. Snoops are answered after 1 to 4 cycles, in order for
one line, and held behind a presented WbDirty of their line. ``llc_rsp_ready``
and ``llc_snp_ready`` are always high. The rules of the LLC port are kept as in
the ``tb_top`` LLC model.

A socket model is the home of the regions that map to its socket and speaks
the flit format of the interface specification. It sends an initialization
flit granting 16 read, 8 writeback and 16 snoop credits, sends no header flit
before the bridge's initialization flit has arrived, and returns a credit when
a message leaves its queue for one of its 64 trackers. It serializes requests
per line in arrival order. A read is reported to the reference model as a
serialization with its snoop set and answered at once with CompData, then
waits for CompAck. A WbReq is answered with WbGo, then waits for WbData. The
line comes from the model's own line values, which WbData and SnpData update,
so a lost writeback shows up as a wrong fill. The model sends snoops only when
it holds a snoop credit, to lines that none of its trackers owns. The
region-present bits it returns name the sockets that one of its snoops has
given a line of the region, and a RdShared is granted S when any snooped
socket has the region present, else E. A snoop from the bridge's home is
answered I with the region-present bit.

Throughput
~~~~~~~~~~

``throughput`` runs bridge 0 as socket 0 of four, with the socket models on
its three links. Each link delays every flit by exactly 80 cycles and never
stalls, so a request to a remote home is answered in a 160-cycle round trip.
``HOME.SHIFT`` is 14 and ``HOME.MAP`` names socket i in entry i. The LLC model
holds 16,384 lines and offers a read in every cycle, 70% RdShared and 30%
RdOwn, to a uniform line of a uniform region among 4,096 consecutive regions,
half the filter. Snoops are offered in 30% of cycles. Each offer goes to one
socket model chosen at random, which snoops a uniform line of a uniform region
among the 1,024 of those regions homed at it, 70% SnpShared and 30% SnpInv, on
behalf of one of sockets 1 to 3 chosen at random. A model keeps at most eight offers
waiting and drops further ones. The memory model answers in 10 to 60 cycles.

The LLC fills up before the warmup starts, because the budget counts an
eviction for every fill, and an LLC that is not yet full evicts nothing. At
the measured read rate it is full after about 49,000 cycles. The warmup then
runs 20,000 cycles, and the lookups are counted over the next 20,000 cycles.
A lookup is a transfer on the ``rqt_req_op`` or ``snp_op`` channel into
``aeg_rfa``, less the ``rqt_req_op`` ops killed by ``rqt_cancel_p1`` in the
next cycle. Replays, re-entries, merges and sweeps are not lookups. The
lookup counter of the bridge is not read, because the count is taken at
the channels independently of it. The test fails below 0.85
lookups per clock, and when the window holds no eviction or no snoop.

Snoop ratio
~~~~~~~~~~~

``snoop_ratio`` runs the packet workload on four bridges, twice on the same
seed. The first run keeps the filter enabled. The second applies
``FILTER_EN`` 0 on every bridge through ``MODE_SHADOW`` and ``APPLY`` before
the traffic starts. Between the runs the system is reset and the memory
contents are cleared.

Each socket has 8 cores. Core c of socket s streams through its own ring of
4,096 lines (256 KB, 64 regions) in the 16 KB granules homed at socket s
(``HOME.SHIFT`` 14). Every request of a socket is drawn for one of its cores
at random, and the core moves on to its next ring line. Ring reads are 70%
RdShared and 30% RdOwn. 10% of the requests go instead to the shared data, half
of them to a flow table of 1 MB (256 regions, 80% RdShared and 20% RdOwn) and
half to counters of 64 KB (16 regions, RdOwn), both interleaved over the four
sockets in 16 KB granules, at a uniform line. Each LLC model holds 16,384 lines
and offers a request in 40% of cycles. The links delay every flit by 5 to 40
cycles and never stall.

The specification fixes neither the split of the 10% between the two
structures, nor the opcodes of the ring reads, nor the request rate, so these
are choices of the test. At 40% of cycles the LLC models keep 30 to 60 reads
outstanding in filtered mode, and the read trackers fill up in broadcast mode.

The warmup lasts until every socket has had 20,000 requests accepted on
``llc_req``, and the measurement until every socket has had 5,000 more. The
snoop messages of the window are counted at every home as the sockets named in
``hom_ser_sset`` at each serialization, one message for each, including the
home's own socket. The figure is the snoop messages per serialized read in
filtered mode divided by the same in broadcast mode. In broadcast mode every
read must name the three other sockets, which the test checks. The test fails
above 0.15. The two runs take about 240,000 cycles and 5 minutes of simulator
time, so ``make snoop_ratio`` allows 30 minutes instead of the usual 10.

A ring of 256 KB per core is not passed through once in 20,000 requests, so
the window still reads ring regions for the first time. A new region is
Unknown until the merge of its first read, and every read of it before that
merge snoops all three other sockets. The figure ``ring_passes`` gives how far
the rings were read by the end of the window.

The serializations and snoop messages of the filtered window are also split
by the region of the line, and each class is printed as snoop messages over
serialized reads.

.. list-table:: Region classes of the snoop split
   :header-rows: 1

   * - Figure
     - Reads counted
   * - ``ring_first``
     - The first serialization of a ring region in the run (warmup included)
   * - ``ring_later``
     - Every later serialization of a ring region
   * - ``flow``
     - Flow table
   * - ``counters``
     - Counters

A ring region is read only by the socket that homes it, so its first
serialization is its first read. A serialized line outside these regions
fails the test. A replayed read is serialized twice and counts twice.

Filter op counts
~~~~~~~~~~~~~~~~

``snoop_ratio`` and both mode-change tests count the ops on the five op
channels into ``aeg_rfa`` of every bridge (``rqt_req_op``, ``snp_op``,
``rqt_mrg``, ``rqt_rpl`` and ``biv_swp``). An op is offered in every cycle in
which its channel's valid is high, so an op that waits counts once per cycle,
and accepted in the cycle of its transfer. The counts restart at every change
of the bridge's ``cfg_epoch``, so each epoch has its own. The figures line
gives offered/accepted ops per clock for every bridge in turn (``ops_...``),
and the log splits the accepted ops of each bridge and epoch into reads,
evictions (``rqt_req_op`` ops of type EvictClean and WbDirty), snoops,
merges, re-entries and sweeps. ``snoop_ratio`` counts over the measurement
window of each run. Offered less accepted is the number of ops waiting per
clock.

A monitor bound to ``aeg_rfa`` counts, per bridge and epoch, the cycles in
which an op is offered and none is accepted, and gives each such cycle one
cause, checked in this order:

.. list-table:: Stall causes
   :header-rows: 1

   * - Cause
     - Condition
   * - urgency bar
     - an offered op is neither in the set of the op in P1 nor in a full
       bank, and is still not granted
   * - bank full
     - an offered op is held only by its full bank
   * - cancel
     - an offered op is held by the same-set wait, and the op in P1 is
       killed by ``rqt_cancel_p1``
   * - same-set hold
     - an offered op is held by the same-set wait
   * - other
     - none of the above

The figures line gives the counts of every bridge as
set/full/urgency/cancel/other (``stalls_...``), in the same windows and
epochs as the op counts.

Mode changes
~~~~~~~~~~~~

``mode_stop`` runs the packet workload on four bridges and, after 10,000
requests per socket (half the snoop-ratio warmup, to keep the run short),
applies five mode changes in turn on every bridge at
once: ``FILTER_EN`` 0, ``FILTER_EN`` 1, ``WAY_MASK`` 0x0F, ``WAY_MASK`` 0xFF
and a member-mask change. For the last, socket 3 stops its traffic, waits for
its reads, writes ``LEAVE`` and waits for ``STATUS.DEPARTED``, and then
sockets 0 to 2 apply ``MEMBERS`` 0x7. Every APPLY is written as soon as the
previous change has flipped ``cfg_epoch`` (the epoch that ``aeg_cfg`` gives the
units and filter ops sample) on every bridge, and after the way-mask reduction
and the member-mask change the test also waits for ``STATUS.SWEEP_BUSY`` to
clear. This order is part of the workload.

A stop that a change causes can come after its epoch flip, for example while
the reads of the old epoch drain through the homes. The window of a change on
a bridge therefore runs from the APB transfer that writes 1 to its ``APPLY`` to
the transfer of the next APPLY on that bridge, and the window of the last
change on a bridge runs to the end of traffic. The figure of a change is the
longest run of cycles in its windows with ``llc_req_valid`` high and
``llc_req_ready`` low, over the bridges that applied it. A stop that spans the
edge of a window is split there, and each part counts on its own side. Cycles
in which the bridge's sweep runs (``biv_swp_busy``) belong to no window,
because the target leaves out background sweeps, and the longest stop among
them is printed apart, as is the longest stop before the first APPLY. The test
fails when a change's figure is above 32 cycles. For each change and bridge the
log gives the APPLY and flip cycles, the longest stop, the cycle in which it
ended and whether that was before or after the flip.

A monitor bound to ``aeg_top`` sums, over every cycle of a stop, what holds
``llc_req_ready`` low, and the log prints the sums of the longest stop in each
window. The read trackers are split by state (waiting on an older tracker of
the line, offering their op, in the pipeline, parked or waiting to re-enter,
woken, waiting to send the request, waiting for the completion, filling,
merging), and given as the mean count per cycle, with the writeback and
back-invalidation trackers, the busy snoop trackers, and the read trackers of
the bridge's own home (busy, waiting on a blocked line, waiting for snoop
responses, with snoops not yet sent, waiting for memory). The cycles are
counted in which the request-op channel is full, a merge, re-entry or snoop op
is offered, a sweep op is accepted or waits, APPLY is pending, the previous
epoch drains, and ``REQ_EN`` is low. The monitor counts the whole stop, so a
stop that began before the APB transfer shows more cycles than the figure.

In broadcast mode the filter pipeline of a bridge has more work per read than
in filtered mode. With every LLC model offering a request in a share r of
cycles, each bridge takes per clock r lookups of its own reads and 3r lookups
of incoming snoops, since every read of the three other sockets snoops it.
Once the LLC model is full, each fill brings one eviction (r per clock), and
each completion can bring one probe merge (r per clock). The demand is
therefore at most 6r ops per clock, against the one op per clock of the
pipeline, so the broadcast epoch is carried when r is at most 1/6. Re-entries
after Retry, second merges and sweeps are left out of the bound and are
reported by the op counts.

``mode_stop`` offers requests in 40% of cycles, which can ask up to 2.4 ops
per clock of every bridge in the broadcast epoch, more than the pipeline takes
whether or not a mode changes. ``mode_stop_carried`` runs the same sequence with requests in 16% of cycles,
the largest whole percentage within the bound (at most 0.96 ops per clock),
so that the stop that the mode change itself causes is measured apart from
the saturation. The rate is fixed by this bound and not by the results, and
neither test replaces the other. ``make mode_stop`` runs both.

In the last ``make mode_stop`` run (seed 1) ``mode_stop`` met the target.
The longest stop was 20 cycles, on bridge 3 in the window of the way-mask
reduction, before that bridge's epoch flipped. Over that stop the read
trackers held on average 19.7 reads waiting to send their request and 56.9
waiting for the completion, and the bridge's own home held 47.5 of its 48
read trackers, 41.5 of them waiting for snoop responses and 7.2 with snoops
not yet sent. The other figures were 0 cycles for the filter disable, 7 for
the filter enable, 0 for the way-mask increase and 7 for the member-mask
change, and the longest stop while a sweep ran took 12 cycles.
``mode_stop_carried`` stopped ``llc_req`` in no cycle of any window.

Progress in a pinned set
~~~~~~~~~~~~~~~~~~~~~~~~

``pin_progress`` runs in ``tb_top`` with three sockets. Socket 0 applies a way
mask of one way (0x01) and its sweep finishes on the idle system. Every socket
then writes 16 lines of one counter region R1 with RdOwn and stores, from an
LLC of 6 lines, so socket 0 keeps missing on R1 and a tracker of R1 is always
outstanding. Socket 0 then reads a line of a region R2 of the same set, which
must complete within the waiting bound of the specification (Filter entries,
Waiting bound), and then applies the way mask 0x02, whose way sweep must
evict R1 and must finish within 20,000 cycles of the APPLY, a generous bound
of the test. The bound of the read is checked from socket 0's ports and the
slot observation point alone. The read must fill within (n + 2) H plus its
own latency. The terms of H are taken as follows while the read waits.

.. list-table:: Terms of the pinned-read bound
   :header-rows: 1

   * - Term
     - How it is taken
   * - n
     - Measured. The most reads outstanding at socket 0's LLC port, which
       counts every waiter ahead of the read.
   * - L, read part
     - Measured. The longest time from a read's acceptance on ``llc_req`` to
       its fill on ``llc_rsp``.
   * - L, CompAck part (C)
     - Measured. The longest time from a fill handshake on ``llc_rsp`` to the
       CompAck of that line leaving socket 0, as the link model sees it. The
       counter region is homed at socket 1, so every CompAck passes a link,
       and the test fails when it sees none while the read waits.
   * - L, merge part (M)
     - Not visible at the ports, so taken from the interface specification
       (Filter op record, Pipeline timing). A merge is the first op source
       after initialization, so it waits only for the merges of the other n
       reads, two cycles apart in one set, and has its result four cycles
       after it is taken. Two merges are allowed for (the second merge of
       Probe merge), M = 2 (2 (n + 1) + 4).
   * - B
     - Measured. The longest busy time of a slot in
       ``aeg_biv.slot_valid_q``.
   * - T
     - 256 + 17 (n + 1) with n as measured. The re-entry timer and the wait
       for ``rqt_rpl`` are not visible at the ports, and with wake events the
       timer never runs out, so the specification's figures are used.
   * - V
     - 0, because no sweep runs while the read waits.

L is then the read part plus C plus M, and H = L + 2B + 6T. The PASS line
gives the bound and each term. The traffic then stops, and inclusion, single
writer and the final memory are checked.

Results
~~~~~~~

The figures below were measured by ``make test`` on this design, seed 1,
except where a make target is named.

.. list-table:: Measured targets, seed 1
   :header-rows: 1

   * - Target
     - Specification
     - Measured
     - Make target
   * - Lookups per clock
     - at least 0.85
     - 0.969
     - ``make throughput``
   * - Filtered snoops as a share of broadcast snoops
     - at most 0.15
     - 0.1014 (6,079 snoop messages for 19,985 serialized reads filtered,
       59,910 for 19,970 broadcast)
     - ``make snoop_ratio``
   * - Longest ``llc_req`` stop at a mode change, requests in 40% of cycles
     - at most 32 cycles
     - 20 cycles (FILTER_EN 0: 0, FILTER_EN 1: 7, way-mask reduction: 20,
       way-mask increase: 0, member-mask change: 7)
     - ``make mode_stop``
   * - Longest ``llc_req`` stop at a mode change, requests in 16% of cycles
     - at most 32 cycles
     - 0 cycles at every change
     - ``make mode_stop``
   * - Progress in a pinned set
     - read within the waiting bound, sweep within 20,000 cycles (bound of
       the test)
     - met
     - ``make test FILTER=top/pin_progress``

The snoop share was 0.1043 on seed 2 and 0.1045 on seed 3
(``make run BENCH=perf T=snoop_ratio S=2``, and ``S=3``) before the changes
to the filter arbiter and write buffers.

.. list-table:: Filtered snoops by region class, seed 1
   :header-rows: 1

   * - Class
     - Reads
     - Snoop messages
   * - Ring region, first read
     - 285
     - 855
   * - Ring region, later reads
     - 17,942
     - 0
   * - Flow table
     - 991
     - 2,923
   * - Counters
     - 767
     - 2,301

First reads of ring regions snoop all three sockets, as they must. Later
reads of a ring region wait for the merge of its first read (the learning
wait) and then find it Private, so they snoop nobody. Before the learning
wait they sent 37.7% of the filtered snoops and the share was 0.1597. The
flow table and the counters are held by several sockets and are snooped on
nearly every read, which alone gives 0.087.

In the snoop-ratio windows every bridge was offered 1.32 to 1.38 ops per
clock and accepted 0.94 to 0.95 in filtered mode, and was offered 1.67 and
accepted 0.99 in broadcast mode. The re-entries of reads
that wait for a learning read are part of the filtered figure.

An op waited with none accepted in 3.2% to 5.4% of the filtered window
(12,606 cycles) and in 1.2% to 1.4% of the broadcast window (25,399 cycles).

.. list-table:: Stall cycles per bridge, snoop-ratio windows, seed 1
   :header-rows: 1

   * - Run
     - Same-set hold
     - Bank full
     - Urgency bar
     - Cancel
     - Other
   * - Filtered
     - 197 to 249
     - 210 to 426
     - 2 to 6
     - 0
     - 0
   * - Broadcast
     - 143 to 176
     - 163 to 205
     - 0 to 1
     - 0
     - 0

Before the changes to the arbiter and the write buffers the split was 221 to
255, 265 to 480 and 23 to 29 in the filtered window, and 505 to 620, 167 to
326 and 1 to 3 in the broadcast window (49,022 cycles), where the bridges
accepted 0.61 to 0.66 ops per clock. The pipeline was thus idle with ops
waiting in at most 5.8% of cycles, and most of the gap between the offered
and the accepted ops is ops waiting on several channels at once while one op
is accepted per clock. The broadcast op rate follows the read rate of the
window, which rose from 0.10 to 0.16 requests per clock and socket.

Before the home sent a read's snoops on one channel per destination, the
long stops of ``mode_stop`` fell in the windows of the filter enable and the
way-mask reduction (93 cycles at most, measured from each APPLY to the next).
In them the home held all 48 read trackers with up to 47 of them waiting to
send snoops, because one snoop port sent a single message per cycle and a
copy waiting for one link held it for every destination. With a channel per
destination the home's unsent snoops in the longest stop fell to about 7 of
48. On the first build with a channel per destination (longest stop 30
cycles, at the filter enable) a monitor run outside the bench found the
stopped bridge's home with its link ports out of snoop credits in 55% to 100%
of the last 11 cycles of the stop, while the receiving sockets held 0.7 snoops
or fewer in their queues and 4 to 9 of 48 snoop trackers busy. The limit
therefore moved to the snoop credits of the links, since 16 credits over a
loop of at least 160 cycles carry about 0.1 snoops per clock and port. ``mode_stop_carried`` stopped ``llc_req`` in no cycle, inside the
windows or outside them.

Reset, stray message, stall and membership tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/tb_tests_system.svh``, which is included in
``tb_top``. They use two features of the link model. It can put a test's
flits on the receive side of any bridge port, a header flit and its data
flits always together, and it can hold back the read and writeback credit
returns of one direction. Held credits are taken out of the header flits
that carried them and returned later in credit-only header flits of at most
seven credits each. A socket can also be reset alone while the others keep
running. Socket 3 in ``leave_join`` and socket 2 in ``mc4_leave_read`` home no
memory, as the interface specification requires of a socket reset alone.

.. list-table:: Reset, stray message, stall and membership tests
   :header-rows: 1

   * - Test
     - Sockets
     - What it covers
   * - ``apb_reset``
     - 2
     - An APB read and a write are started in six resets of random length:
       with both phases while ``rst_n`` is low, with the setup phase at the
       last edge of the reset, and with the access phase in the first cycle
       after reset ends. No transfer may complete while ``rst_n`` is low or
       at the first two edges after it rises, every transfer must complete
       by the fourth edge, the one in the first cycle after reset ends at
       the third, reads must return the reset values of ``ID``, ``HOME`` and
       ``MODE_SHADOW``, and the write must take effect. Each reset is
       followed by a read on each socket.
   * - ``unexpected``
     - 3
     - Sockets 1 and 2 run random traffic to regions homed at 1 and 2, so
       socket 0 has no requester or home tracker in use. Socket 0 receives
       from socket 2 a stray CompData, SnpRsp, SnpData, WbData, CompAck and
       WbGo, one at a time. Each must set ``ERR_STATUS.UNEXPECTED`` alone,
       with ``ERR_INFO`` holding source socket 2, the opcode, code 2 and the
       line address bits, and ``irq`` must follow ``IRQ_EN``. A flit with
       three strays must keep the first in ``ERR_INFO``, a reserved opcode
       ahead of a stray must be captured first, and strays arriving on two
       ports in one cycle must leave one of them in ``ERR_INFO``, not a mix.
       No stray may be filled or written to memory, the other bridges report
       nothing, and traffic passes every check.
   * - ``stalled_home``
     - 4
     - Socket 0 fills lines of homes 0, 2 and 3 under random traffic on
       every socket, first with every home open. Home 1 then holds back
       every request credit it returns to socket 0, 24 reads to home 1 are
       sent (8 of them must still wait), and the same traffic runs for
       2,000 cycles. Socket 0 must fill at least 70% as many reads as with
       every home open, and every waiting read must be filled once the
       credits are returned.
   * - ``local_home_block``
     - 2
     - Socket 1 learns four regions of home 0 and then sends 56 reads to
       them while memory answers take 3,000 cycles, so 48 of them take every
       read tracker of home 0 and 8 wait in its queue. Socket 0 then reads a
       line of home 0 and a line of home 1. The busy read trackers of home 0
       are counted from its serialization point and its CompData, and all 48
       must be busy when the local read is first offered on ``rqt_req`` and
       until the bound has passed. The read to home 1 must be serialized
       there within 100 cycles plus the link latency of 20 after its
       acceptance on ``llc_req``, and every read must be filled once memory
       answers again.
   * - ``departed_llc``
     - 3
     - Socket 2 holds lines of four regions, so the flush fits the four
       back-invalidation slots. Its LLC holds every BackInv answer for 3,000
       cycles and other snoop answers for up to 400, while sockets 0 and 1
       take some of its lines with RdOwn. ``STATUS`` is polled from the
       write of ``LEAVE``. When ``DEPARTED`` is first read, the LLC must hold
       no line and have no snoop, BackInv, read or eviction open, and this
       must come after the held answers were let go. The filter must then
       be empty.
   * - ``leave_join``
     - 4
     - Under random traffic socket 3 stops its reads and leaves, with the
       same check at ``DEPARTED``, and a read presented afterwards must not
       be accepted. The others remove socket 3 from their member masks.
       Socket 0 applies the return of socket 3 as soon as its departure
       sweep shows in ``STATUS``, and while ``SWEEP_BUSY`` is read high
       ``APPLY_PENDING`` must be high and ``MODE_ACTIVE`` must not change.
       Reads accepted after a removal must not snoop socket 3. Socket 3 is
       then reset alone, and its ports must come up with its peers'
       answers. After the sweeps no filter entry may name socket 3 and no
       Shared entry may have an empty vector. Once every member has socket
       3 back and reports its previous epoch drained, socket 3 reads a line
       of a region Private at socket 0 (set 255, swept last). The entry at
       socket 0 must become Shared with socket 3 alone, and a RdOwn by
       socket 0 must snoop socket 3. Random traffic then runs on all four.
   * - ``mc4_leave_read``
     - 3
     - Four rounds of MC-4 and MC-5. Socket 2 writes back a dirty line and
       reads it again, so the read waits behind the writeback tracker, and
       ``LEAVE`` is written 0 to 9 cycles after the read is accepted. The
       read must be filled, ``DEPARTED`` must find the LLC empty, and the
       filter must be empty. Sockets 0 and 1 remove socket 2, it is reset
       alone, both take it back, and it must complete a read from each
       home. At least one read must be serialized after its ``LEAVE``.
   * - ``mask_pinned``
     - 4
     - Socket 0 fills the eight ways of set 255 of one bank and applies a
       ``WAY_MASK`` of 0x0F. With fills held, it then hits the regions in ways
       0 to 3 and 5, and once those reads are serialized, misses a ninth
       region of the set. For 2,000 cycles ``SWEEP_BUSY`` must stay high, the
       pinned entry in way 5 must stay, and the miss must not be sent. Once the
       fills are let go the sweep must end, no entry may remain in ways 4 to
       7, and the new region must sit in ways 0 to 3.
   * - ``leave_rsp_on_link``
     - 4
     - Socket 3 holds six dirty lines homed at sockets 0, 1 and 2, whose
       RdOwn take them while every link has a latency of 1,500 cycles. Socket
       3 writes ``LEAVE`` as soon as its LLC has answered, and ``DEPARTED``
       must be read while its answers are still on the links, with the same
       check as ``departed_llc``. Every RdOwn must get the dirty data. The
       others then remove socket 3, their filters must no longer name it, and
       their reads of the same regions must not snoop it. While ``DEPARTED``
       is set, in this test and in ``departed_llc``, ``leave_join`` and
       ``mc4_leave_read``, no snoop may be sent on ``llc_snp`` until the
       socket is reset.
   * - ``link_errors_ports``
     - 3
     - Socket 0 receives a reserved flit type on one port and a read credit
       return above the grant on the other port one cycle later, in four
       orders of port and error. ``ERR_STATUS`` must show both errors and
       ``ERR_INFO`` the first, with its port. Random traffic follows.
   * - ``link_errors_same_cycle``
     - 3
     - Socket 0 receives a reserved flit type on one port and a read credit
       return above the grant on the other in the same cycle, in four trials
       that swap the two errors between the ports. ``ERR_STATUS`` must show both errors and
       ``ERR_INFO`` the error of port 0. Random traffic follows.
   * - ``epoch_line``
     - 4
     - In three trials socket 0 sends an unsnooped RdOwn of line x of a
       Private region with its fill held, then applies ``FILTER_EN`` 0, which
       must flip while the read is open. Another socket's RdOwn of x must
       not be serialized meanwhile. A second APPLY (``FILTER_EN`` 1) must stay
       pending, with ``PREV_EPOCH_DRAINED`` low and ``MODE_ACTIVE``
       unchanged, for 100 polls. Once the fills are let go, both reads must
       complete, the other read snooping socket 0, the epoch must flip, and a
       new read of the region by socket 0 must snoop the socket that took x.
   * - ``snoop_then_read``
     - 3
     - Socket 0 holds a region Private (homed at 1) and socket 2 reads
       another line of it. In 15 trials socket 0 reads a third line from 14
       to 28 cycles after the point where the read of socket 2 is
       serialized, so its lookup falls around the snoop's. A read whose first
       serialization has socket 2 in its snoop set looked up after the snoop
       and must be serialized once with no replay. The other trials are
       judged as in ``downgrade_race_2s``, and at least one read must look
       up after the snoop.

The rate asked of ``stalled_home`` and the bound of ``local_home_block`` are
the tests' own, because the interface specification gives none. The rule that
``apb_reset`` checks, no transfer before the synchronized reset has ended, is
stricter than the Clock and reset section of the interface specification,
which lets a read complete in the first cycle after ``rst_n`` rises.

Learning wait, line check and exact counter tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The learning-wait and line-check tests live in ``dv/tb/tb_tests_learn.svh``
and ``counters_exact`` in ``dv/tb/tb_tests_counters.svh``, both included in
``tb_top``. Snoop sets are taken at the home's serialization point and counted
per requester and region. The tracker of a request is read from the
``rqt_req`` channel of its requester.

.. list-table:: Learning wait, line check and exact counter tests
   :header-rows: 1

   * - Test
     - Sockets
     - What it covers
   * - ``learn_burst_2s``, ``learn_burst_4s``
     - 2, 4
     - Socket 0 and then the last socket read 12 lines of a new region homed
       at themselves, back to back, every third read of the second burst a
       RdOwn. Exactly one read of a burst must be serialized with every other
       socket in its snoop set and the other eleven with an empty set, and the
       entry must end Private. Socket 0 then reads 12 lines of a region whose
       line 63 is held by another socket (1 with two sockets, 2 with four).
       One read must snoop every other socket and eleven the holder alone, and
       the entry must end Shared with the holder. In broadcast mode every read
       of a burst must snoop every other socket, and after the filter is
       enabled again a new region must learn once more. The snoop messages
       of each burst are printed as ``snoop_messages_per_region``. With two
       sockets the holder is the only other socket, so that burst cannot tell
       the rule from its absence.
   * - ``learn_rd_own``
     - 3
     - Four trials, with the region homed at socket 0, 1, 2 and 0. Socket 0
       reads line x of a new region with every fill held, and once x is
       serialized it reads line y of the region, a RdOwn in three trials. For
       1,200 cycles after y is accepted, several 256-cycle re-entries, y must
       not leave the requester and the entry must stay Unknown with the
       presence bit of x alone. Once the fills are let go, y must be
       serialized once with an empty snoop set, a RdOwn must be granted E, and
       the entry must end Private.
   * - ``mc10_learn_wake``
     - 2
     - MC-10 in two phases. In twelve trials socket 0 reads two lines of a
       new region back to back with every fill held, and the fills are let
       go 40 to 293 cycles after the first read is serialized, in steps of
       23, so the release moves against the 256-cycle re-entry. The read
       serialized second must leave the requester after the first read's
       CompAck and within 100 cycles of it, with an empty snoop set. In the
       second phase latencies are fixed and nothing is held. The cycles from
       a lone read to its CompAck are measured, and in 17 trials the second
       read is sent from 8 cycles before that point to 8 after it, so it can
       look up while the first one retires. The same bound applies, and at
       least one of these reads must have waited, seen as a second lookup in
       ``CNT_LOOKUP``. The worst gap is printed as ``worst_gap``. The bound of
       100 cycles is the test's own, well short of the 256-cycle re-entry,
       because the specification gives none.
   * - ``mc7_mark``
     - 3
     - MC-7 with fixed latencies. In each trial socket 0 makes a region homed
       at itself Private and evicts its line y, socket 2 reads line z of the
       region, and socket 0 reads y again from 10 cycles before to 10 after
       the point where the read of socket 2 is serialized, one cycle apart,
       so the read enters the filter next to the snoop. Trials are judged as
       in ``downgrade_race_2s``, and both a replay and a read ordered after
       the snoop are required.
   * - ``mc11_merge_snoop``
     - 3
     - MC-11 with fixed latencies. Socket 0 reads y of a new region homed at
       itself while socket 2 reads z of it, serialized from 12 cycles before
       socket 0's CompAck to 12 after, so the snoop of socket 2 meets the
       probe merge of socket 0. The entry at socket 0 must end Shared with
       socket 2 alone, and a RdOwn of z by socket 0 must snoop socket 2
       alone. At least one read of socket 2 must be serialized within 6
       cycles of the CompAck (printed as ``close``).
   * - ``snpinv_after_fill``
     - 2
     - Fixed latencies and links of one cycle. Socket 1 reads line x of a
       new region with RdOwn, and socket 0's RdOwn of x is accepted on
       ``llc_req`` from 24 cycles before socket 1's fill to 24 cycles after,
       one cycle apart, with the region homed at socket 0 and then at socket
       1 (98 trials). A RdOwn taken before the fill waits at the home for socket
       1's CompAck, so its SnpInv can reach socket 1 while the read waits
       for its probe merge. The SnpInv must reach socket 1's LLC once,
       after the fill, and the answer must report the region present.
       Socket 0 then evicts x and reads x and line 30 of the region
       together, and both reads must snoop socket 1. Socket 1's LLC holds
       no line of the region, so both answers must report it absent and x
       must be answered I without an LLC snoop. The region-present bit is
       read from the SnpRsp on the link from socket 1, or from the
       region-present vector of the CompData when socket 1 is the home. The
       trials that failed are printed as ``stale_cases``.
   * - ``unexpected_line``
     - 3
     - Links at a fixed 300 cycles. Socket 0 has a read (two trials) or a
       WbDirty (two trials) of a line x homed at socket 2 open. As soon as
       its request has left, a CompData or WbGo that names its tracker with
       another line y is injected from socket 2 or socket 1. It must set
       ``ERR_STATUS.UNEXPECTED`` alone, with ``ERR_INFO`` holding the source
       socket, the opcode, code 2 and the address bits of y, and raise
       ``irq``, and no fill or WbData may follow it. After ``ERR_STATUS`` is
       cleared, the tracker's own completion must fill x with the right value
       and send one CompAck, or send one WbData that is not cancelled so that
       memory holds the stored value, and no bridge may report an error.
       Socket 0 then reads every y.
   * - ``counters_exact``, ``counters_exact_4s``
     - 2, 4
     - A directed sequence in which every read is drained before the next,
       with all 13 counters of every bridge compared with exact values after
       each step. The steps are listed below.

The expected counts of ``counters_exact`` are summed from the counted events
of the interface specification. A read adds a lookup at its socket, a hit
when that socket has read the region before and a miss with an allocation
otherwise, and an unsnooped request when its snoop set is empty. Each socket
of the snoop set adds a home snoop at the home and a lookup at itself, a hit
when it has an entry for the region, and is counted as answered without the
LLC when its LLC does not hold the line. The LLC model keeps its line on
every SnpShared, so presence bits match the lines it holds. The steps are:

#. Socket 0 reads four new regions in distinct sets, spread over the homes.
#. It reads another line of each (Private, unsnooped).
#. Socket 1 reads a line that socket 0 holds and one that it does not, then
   socket 0 reads a third line of that Shared region.
#. Socket 0 writes back one line with WbDirty and evicts two with
   EvictClean.
#. Socket 0 reads eight new regions of one set, evicts the line of one of
   them and reads three more regions of the set. The emptied entry is
   replaced with no victim and no BackInv, and the next two replace entries
   with one line each, adding one victim and one BackInv each.
#. Socket 1 reads two regions absent at socket 0 and takes a line from
   socket 0 with RdOwn.
#. Both bridges apply the unchanged mode, which adds one epoch and no sweep.
#. Socket 1 leaves. Its flush sweep adds one sweep, one victim for each
   region and one BackInv for each line that its LLC holds.

Netlist sign-off
----------------

Three checks run on the synthesized netlist outside CI. Each takes the
netlist that ``make synth`` writes for seed 0, with one module for each unit,
or another netlist given as ``NETLIST=``. ``make equiv`` with ``ROUTED=1``
takes the routed netlist of the unit's own layout from ``make pnr`` instead.
A check that cannot run fails, as does a time-out or a proof left undecided.

.. list-table:: Sign-off targets
   :header-rows: 1

   * - Target
     - Check
     - Passes when
   * - ``make gates``
     - A top-level test on the netlist, from unknown values, with the cell
       models of the platform and timing checks off
     - the test prints its ``PASS`` line and the simulator exits 0
   * - ``make xreset``
     - Reset of the netlist from unknown values
     - every control output is known in each of the 400 cycles after reset
   * - ``make equiv UNIT=<unit>``
     - Equivalence of one unit of the netlist with its RTL
     - the equivalence checker ends with a proof
   * - ``make equiv UNIT=<unit> ROUTED=1``
     - Equivalence of the unit's routed netlist with its RTL
     - the equivalence checker ends with a proof

Gate-level test
~~~~~~~~~~~~~~~

The netlist takes the place of the RTL in ``tb_top``, beside the macro
simulation models and the standard-cell models of the platform, which are
read where they lie. No register is given a start value. The test is
``random_2s`` with seed 1 and 200 reads per socket (``GATES_TEST``,
``GATES_SEED`` and ``GATES_REQS`` change them), so every check of the random
test runs, the data checks against the reference model included.

The bound checkers of the RTL are left out, because they bind to module
internals that the netlist does not have. The bench's own monitors of
serializations and requests, and its reads of the filter rows and the
back-invalidation slots, also look into unit internals. The gate run
therefore places a copy of the RTL with renamed modules beside the netlist
in each bridge. The copy is driven by the same inputs, its outputs drive
nothing, and the monitors and reads go to it. Every cycle after reset, each
valid and ready of every channel, ``irq``, ``pready`` and ``pslverr`` of the
netlist must equal those of the copy, and any difference is an error. The
payloads at the ports are judged by the test against the reference model.
The bench copies and the wrapper are written into the build folder by
``dv/gate/bench.py`` for each run, so they follow the RTL.

Reset from unknown values
~~~~~~~~~~~~~~~~~~~~~~~~~

A bench of its own instantiates the netlist of ``aeg_top``. The straps are
set, every input valid is low and every input ready is high, and all payload
inputs stay unknown. Reset is asserted one cycle after the start and held
for 8 cycles. The bench prints the outputs that it checks: every output whose
name ends in ``_valid`` or ``_ready``, together with ``irq``, ``pready`` and
``pslverr``. It fails if any of these is unknown in the 400 cycles after
reset, which covers the filter walk, and also if none is unknown ahead of
reset, because the run would then not have started from unknown values.

Equivalence
~~~~~~~~~~~

Each unit is proved on its own. The reference is written from the RTL of the
unit, and the candidate is the unit's module cut from the netlist. The RAM
macros are compared at their pins. Registers are paired by behaviour rather
than by name, and the proof shows that every power-up state of the netlist
acts as some power-up state of the RTL. Where the RTL leaves a value unknown,
the netlist may take any value there. ``EQUIV_BUDGET_S`` sets the time limit
(3,600 s by default), and two threads are used.

Synthesis may give a kept module ports that the RTL does not have and drop
others. An added input that the top ties to a constant becomes that constant
inside the module, and an added output is dropped. An added input that
carries logic of another unit cannot be resolved, so that unit fails as not
separable. Output ports that synthesis dropped are taken off the reference,
and dropped input bits are left free. Where only some bits of an output port
were dropped, the equivalence checker refuses the netlist. An input that
synthesis found constant through another unit is free in the proof, so the
proof can fail although the netlist is correct in place. Units of the full
netlist are therefore proved only once synthesis keeps the RTL ports of
every unit.

``make equiv UNIT=<unit> STAGES=1`` first synthesizes the unit alone with
the same cells and rules and uses its inner stages to guide the proof. That
netlist keeps the ports of the RTL, and ``NETLIST=`` can name it to prove
the synthesis of the unit alone.

A routed netlist holds one unit as its top, with the ports of the RTL, the
clock tree and the cells that timing repair added or resized. The flow writes
it without fill, decap and tap cells. It is proved in the same way as a unit
of the full netlist, in the equivalence folder of the unit's layout.

Results
~~~~~~~

On this design ``make gates`` passed ``random_2s`` with seed 1 and 200 reads
per socket on the seed 0 netlist of ``make synth``, synthesized with the
450 ps and 350 ps port budgets, in 140 s. The run lasted 3,763 cycles and
checked 400 fills, 407 snoop sets, 211 inclusion points and 151 memory lines,
with 7 replays and 19 back-invalidations. ``make xreset`` passed on the same
netlist, with 11 of its 12 outputs unknown ahead of reset.
The routed netlists of ``aeg_cfg``, ``aeg_rse``, ``aeg_snp``, ``aeg_biv``,
``aeg_hom``, ``aeg_rfa`` and ``aeg_lnk`` from ``make pnr`` on this design,
laid out under the 350 ps and 450 ps port budgets counted from the reference
register, were proved equal to their RTL with ``make equiv UNIT=<unit>
ROUTED=1`` (1 to 80 s each, on a loaded machine). ``aeg_rqt`` and the whole bridge have no
passing layout on this design, and their routed netlists were not proved. The rest of
this section is about the previous design.

The figures below are for the netlist of seed 0 of ``make synth`` at three
threads on the previous design (before the last changes to the home's snoop
channels and arrival stage, the filter's set reservations and the requester's
grant registers), and were taken on a shared 8-core machine.

``make gates`` passed ``random_2s`` with seed 1 and 200 reads per socket in
137 s, build included. The run lasted 3,567 cycles and checked 400 fills,
410 snoop sets, 213 inclusion points and 146 memory lines, with 10 replays
and 32 back-invalidations. On an earlier design, a run with 20 reads per
socket ended after 2,410 cycles with no data error but failed, because no
replay and no back-invalidation happened. ``make xreset`` passed in 11 s,
and eleven of the twelve outputs were unknown ahead of reset.

No unit of the full netlist has been proved. ``aeg_cfg`` and ``aeg_hom`` can
be cut out, since their only added input is tied high. ``aeg_cfg`` differs
at 111 outputs with the 123 input bits that synthesis dropped left free, and
``aeg_hom`` is refused because part of ``hom_snp_msg`` went. The other units have added inputs that carry logic of other units.

.. list-table:: Equivalence by unit
   :header-rows: 1

   * - Unit
     - Added inputs from other units
     - Full netlist
     - Unit synthesized alone
   * - ``aeg_cfg``
     - 0
     - not equivalent, 29 s
     - equivalent, 15 s
   * - ``aeg_rse``
     - 8
     - not separable
     - equivalent, 21 s
   * - ``aeg_snp``
     - 5
     - not separable
     - equivalent, 355 s (335 s with stages)
   * - ``aeg_biv``
     - 7
     - not separable
     - equivalent, 98 s
   * - ``aeg_hom``
     - 0
     - netlist refused
     - equivalent, 90 s
   * - ``aeg_rfa``
     - 1
     - not separable
     - equivalent, 246 s
   * - ``aeg_lnk``
     - 26
     - not separable
     - equivalent, 187 s
   * - ``aeg_rqt``
     - 160
     - not separable
     - not run

The table above was not repeated on the previous design. The routed netlists of the
units laid out on the previous design (``make pnr`` with three threads) were proved
with ``make equiv UNIT=<unit> ROUTED=1`` and one thread of the checker.
``aeg_rse``, ``aeg_snp`` and ``aeg_biv`` were not laid out on the previous design,
so their routed netlists were not proved.

.. list-table:: Equivalence of routed unit netlists (``make equiv ROUTED=1``)
   :header-rows: 1

   * - Unit
     - Macros compared at their pins
     - Result
   * - ``aeg_cfg``
     - 0
     - equivalent, 2 s
   * - ``aeg_hom``
     - 8
     - equivalent, 37 s
   * - ``aeg_rfa``
     - 12
     - equivalent, 64 s
   * - ``aeg_lnk``
     - 0
     - equivalent, 58 s
   * - ``aeg_rqt``
     - 16
     - equivalent, 449 s, on the netlist of the second layout, which failed
       its router DRC and extraction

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
   * - ``race_replay``
     - A replay whose dropped serialization had an empty snoop set
   * - ``race_ordered``
     - A raced read whose snoop set held the snooping socket
   * - ``sweep_points``
     - Trials of the race sweeps
   * - ``snoop_behind_binv``
     - A snoop accepted by an LLC while a BackInv of its line was pending
   * - ``snoop_after_dirty_binv``
     - A snoop answered I right after a BackInv of its line answered M
   * - ``given_twice``
     - A cancelled WbData after at least two reads snooped its socket
   * - ``dirty_replay``
     - A replay whose dropped serialization met another socket's line in M
   * - ``binv_dirty_over4``
     - A victim region with more than four lines in M at its first BackInv
   * - ``same_set_pair``
     - Two misses of one set accepted within two cycles
   * - ``slot_wake``
     - A slot freed within 12 cycles of a miss that needed it
   * - ``rsp_reordered``
     - An LLC response returned ahead of an older snoop of another line

Formal proofs
-------------

``make formal`` proves, with SymbiYosys, the properties that random traffic
reaches least easily: loss, duplication and reordering in the link queues,
credit bounds, the order in which a blocked line is served, tracker
allocation, tracker-id reuse at the requester and the home, the row seen by
each filter op and the filter arbiter's grant bound. Each proof reads one or a
few modules of the design, unchanged, beside a harness in ``dv/formal`` that
drives their inputs freely within the rules of their neighbours. The
properties themselves are the concurrent assertions of the sub-unit checkers
listed below, which are bound to the same modules in every simulation, so
a proof and a test check the same expressions. Each assertion is one
clocked boolean expression, because the proof front end takes no implication
or sequence.

The loss and order properties follow one tracked item, the classic
magic-index argument. The harness chooses, through a free ``pick`` input, which
message, request or line the checker follows, and the checker counts how many
items are ahead of it. It must reach the head at exactly that position with
its own contents and leave once, while a count of every push and pop must
equal the design's own. Because the choice is free, the proof holds for every
item. In simulation ``pick`` is tied high, so each checker follows the next
item as soon as the previous one has left.

The id reuse properties keep a shadow of the ids in use, built from the
allocate and free ports alone. At the requester these are ``alloc_rd``,
``alloc_wb`` and ``alloc_bv`` from the pool and the retirement vector
``retire_vec``. At the home they are ``rd_take`` with ``rd_new``, ``wb_take``
with ``wb_new`` and ``rd_take`` with ``blt_new``, freed by ``rd_done``,
``wb_done`` and the blocked-line table's release. An id may be given only while
it is not in the shadow, two sources may not take one id in the same cycle,
and an id may be freed only while it is in the shadow. The harnesses add, as
further assertions, that the shadow equals the design's own valid vector,
which makes the properties inductive.

The row property uses the tracked-address argument. The harness picks one set
and bank through a free ``watch`` input that holds still after reset. The
checker keeps the row that the last op of that key left (``rse_row``), or the
zero row of the initialization walk before any op, and requires the next op
of the key to find exactly that row in P3, whether it came from the P4
register, the P2 merge, a write buffer entry or the macro. In the proof the
RAM wrapper is replaced by a model with the same ports that keeps the watched
row and returns free data for every other address, and after a write, as the
macro does. Helper assertions state that the rows of a watched op in P1, P2
and P4, the write buffer entry and the macro row of the watched key agree
with the shadow, that the watched set holds at most one buffer entry, that an
op never follows one of its own set, that no bank has more than four writes
buffered and in flight, and that nothing is in flight during the walk. The
walk variant, a bounded run, leaves the helpers out, so that a fault fails
the property itself. In simulation the checker follows every key at once,
each with its own shadow row.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Modules read
     - Property
     - Engine
     - Depth
     - Time (s)
   * - ``lnk_fifo_tx``
     - ``aeg_lnk_fifo`` at 4 entries, up to 3 pops
     - No message of a transmit staging queue lost, duplicated or reordered, count within depth
     - ``abc pdr``
     - unbounded
     - 2
   * - ``lnk_fifo_rx``
     - ``aeg_lnk_fifo`` at 8 entries, 1 pop
     - The same for the credited receive queues
     - ``abc pdr``
     - unbounded
     - 13
   * - ``lnk_local``
     - ``aeg_lnk_local_queue`` at 5 entries of 2 bits
     - Local requests reach the home once each, in order, whether they pass or wait
     - ``abc pdr``
     - unbounded
     - 9
   * - ``lnk_merge_hom``
     - ``aeg_lnk_merge`` at 5 sources, ``aeg_rr_pick``
     - Grant within 5 open cycles, one grant only to a waiting source, message leaves once unchanged
     - ``abc pdr``
     - unbounded
     - 9
   * - ``lnk_merge_rqt``
     - ``aeg_lnk_merge`` at 4 sources, ``aeg_rr_pick``
     - As above, within 4 open cycles
     - ``abc pdr``
     - unbounded
     - 13
   * - ``lnk_credit``
     - ``aeg_lnk_tx``, ``aeg_lnk_fifo``, ``aeg_rr_pick``
     - Read, writeback and snoop credit never above the grant and never below the credits just taken
     - ``abc pdr``
     - unbounded
     - 7
   * - ``hom_blt``
     - ``aeg_hom_blt``
     - Each read or writeback arrival waits for exactly the newest earlier holder of its line
     - ``smtbmc`` bitwuzla, k-induction
     - unbounded (k = 8)
     - 46
   * - ``rqt_pool``
     - ``aeg_rqt_pool`` at 4 trackers
     - Picks only free trackers, one per source, distinct, counts equal to the valid trackers
     - ``smtbmc`` yices
     - bounded, 8 cycles
     - 7
   * - ``rfa_arb``
     - ``aeg_rfa_arb``
     - Sources 1 to 3 granted within 16 cycles and the sweep within 24 without a full bank, no op behind one of its own set
     - ``abc bmc3``
     - bounded, 26 cycles
     - 30
   * - ``hom_id``
     - ``aeg_hom`` and all its sub-units at full size (48 read and 16 writeback trackers, 64 table entries), register files free
     - A read tracker, writeback tracker or blocked-line entry is given only while free and freed only while in use
     - ``smtbmc`` yices, k-induction
     - unbounded (k = 6)
     - 18
   * - ``rqt_id``
     - ``aeg_rqt_pool`` at 4 trackers
     - A tracker is given to one source at a time, only while free
     - ``smtbmc`` yices, k-induction
     - unbounded (k = 4)
     - 2
   * - ``rfa_row``
     - ``aeg_rfa`` with ``aeg_rfa_arb``, ``aeg_rfa_wbuf``, ``aeg_rfa_rank``, ``aeg_rfa_repl`` and ``aeg_rfa_rsv`` at full size, one watched row in each bank's RAM model, rows with one free bit in each compared chunk
     - Every op of the watched set and bank sees in P3 the row left by the op of that key before it
     - ``smtbmc`` bitwuzla, k-induction
     - unbounded (k = 3)
     - 915
   * - ``rfa_row_walk``
     - As ``rfa_row``, started at the end of the initialization walk
     - The same
     - ``smtbmc`` bitwuzla
     - bounded, 12 cycles
     - 579

Unbounded proofs are by ``abc pdr`` or by k-induction (``smtbmc`` in prove
mode). The blocked-line table is proven with Bitwuzla, because Yices needed
more than 5 minutes for its induction step on a loaded machine and Bitwuzla
under one. The filter row proofs use Bitwuzla for the same reason: with Yices
the walk variant spent more than 5 minutes on step 6 at full row width. A bounded proof covers every input sequence of its depth from reset,
and a property that needs more cycles than that to fail is not covered by it.
The walk variant of the row proof starts instead where the initialization
walk ends, from the state given under Environment, because an op can enter
the filter only after the 256-cycle walk.
Times are the wall time of each proof in one run of ``make formal``, two
proofs at a time (``FORMAL_JOBS=2``), on a shared 8-core machine whose load
average stood near 50. That run passed all 13 proofs in 915 s of wall time,
as long as ``rfa_row`` alone, which ran beside all the others.

Sizes
~~~~~

The link queues are proven at the sizes of the design where the harness can
keep them: 4 entries for the transmit staging queues and 8 for the credited
receive queues (the writeback queue's own size). The read and snoop receive
queues use the same module with 16 entries. The proof at 16 passed once on
its own but took 3 minutes, so the target proves 8. Messages
and data are cut to two bits in the harnesses of the local queue and the
merge, and ops to the bank and one set bit in the arbiter's, because these
modules move or compare every bit alike. The local queue is also built with
two-bit entries, which keeps its proof at 5 entries well inside its limit.
The blocked-line table is read with two line bits and four lines, under its own sizes of 64 read entries and 16
writeback trackers, since it only compares lines for equality. The tracker
pool is a parameterized module and is proven with 4 trackers, 1 kept for
writebacks and 1 for back-invalidation. Its id reuse proof uses the same size. At
96 trackers and at 16 the base case passed, but the induction step had no
answer after 15 minutes with Yices at 16 and with Bitwuzla at 96, because the
helper counts are sums over every tracker. The home's id proof reads the whole home at its own sizes. This is
possible because its invariants hold from one cycle to the next: the shadow
of each pool equals the pool's own valid vector. The filter row proofs read the filter at its own sizes (four
banks of 256 sets, 768-bit rows, four-entry write buffers). Only the macros
are cut down, to one watched row each, by the tracked-address argument, since
rows of other sets never reach the watched op except through a fault that the
property catches. The rows are also narrowed by an assumption. Every row that
enters the filter (from the state engine or from a macro) may carry a free
bit only at the lowest position of each of the 16 chunks that the P3 write
compares (bits 0, 48, 96 and so on), and is zero elsewhere. The datapath
moves whole rows and compares them chunk by chunk, so each chunk can still
differ or match on its own, but a fault that treats some bits of a chunk
unlike the others is outside these proofs. At full width the induction had
not answered after 13 minutes.

Environment
~~~~~~~~~~~

Each harness assumes only what the neighbouring units guarantee, and each of
those rules is itself an assertion in simulation.

* Link FIFOs: a pop never exceeds the count, a push only finds room after the
  pops of its cycle, and at most three messages (one in a receive queue) are
  popped per cycle.
* Credit counters: requests and snoops are pushed only while their staging
  queue has room, an initialization flit grants the full credits of the
  interface specification, and message contents are held at zero, because they
  never reach the credit logic.
* Blocked-line table: a read takes a free entry, a writeback a tracker that is
  not live, and writeback trackers are live from the cycle after they are taken
  until the cycle after their release. Completions and acknowledges are free,
  so releases may come in any order.
* Tracker pool: trackers are valid from the cycle after allocation to the
  cycle after retirement, and each retirement path retires at most one tracker
  of its class per cycle. The id reuse proof of the pool uses the same rules, so
  the rule that only a valid tracker retires is assumed there.
* Home ids: every input of the home is free, apart from the socket number,
  which holds still after reset. The register files behind the data buffers
  return free data, since no property reads it.
* Filter rows: every input of the filter is free, apart from the socket number
  and the watched key, which hold still. The state engine's row is free, but
  equals the P3 row whenever ``rse_row_write`` is low, which is the state
  engine's own rule and is asserted in simulation as ``a_row_keep``. The walk
  variant holds no reset and starts where the initialization walk ends, with
  the pipeline, the P4 register and the write buffers empty, the watched row
  zero and the arbiter and reservation state free.
* Arbiter: the enable stays high once the filter walk has ended, the op granted
  in one cycle is the P1 op of the next, and a waiting source keeps its valid
  and its op until it is granted, as every channel must. Otherwise source
  valids, ops and ``bank_full`` are free. The hold matters because an op of
  another bank may pass a held urgent op, and an op that changed while it
  waited could meet the set of each op that passed it. Cycles in which a
  bank is full are not counted towards the bound, because no op to that bank can be granted in them.

Sub-unit checkers
~~~~~~~~~~~~~~~~~

.. list-table:: Checkers that hold the proven assertions
   :header-rows: 1

   * - File
     - Bound to
     - Assertions
   * - ``rtl/lnk/aeg_lnk_fifo_sva.sv``
     - ``aeg_lnk_fifo``
     - ``a_fifo_count``, ``a_fifo_depth``, ``a_fifo_track_held``,
       ``a_fifo_track_head``, with ``a_fifo_pop_filled`` and
       ``a_fifo_push_room`` for the users
   * - ``rtl/lnk/aeg_lnk_local_queue_sva.sv``
     - ``aeg_lnk_local_queue``
     - ``a_local_no_extra``, ``a_local_pass``, ``a_local_track_held``,
       ``a_local_track_head``
   * - ``rtl/lnk/aeg_lnk_merge_sva.sv``
     - ``aeg_lnk_merge``
     - ``a_merge_wait``, ``a_merge_grant``, ``a_merge_out``,
       ``a_merge_track``
   * - ``rtl/lnk/aeg_lnk_tx_sva.sv``
     - ``aeg_lnk_tx``
     - ``a_credit_max``, ``a_credit_positive``
   * - ``rtl/hom/aeg_hom_blt_sva.sv``
     - ``aeg_hom_blt``
     - ``a_blt_rd_pred``, ``a_blt_wb_pred``, ``a_blt_wb_same``, and in
       simulation only ``a_blt_newest_last``
   * - ``rtl/rqt/aeg_rqt_pool_sva.sv``
     - ``aeg_rqt_pool``
     - ``a_pool_one``, ``a_pool_distinct``, ``a_pool_free``, ``a_pool_count``
   * - ``rtl/rfa/aeg_rfa_arb_sva.sv``
     - ``aeg_rfa_arb``
     - ``a_arb_bound``, ``a_arb_spacing``
   * - ``rtl/rfa/aeg_rfa_sva.sv`` (last block)
     - ``aeg_rfa``
     - ``a_fwd_row``, simulation only
   * - ``rtl/hom/aeg_hom_id_sva.sv``
     - ``aeg_hom``
     - ``a_hid_rd_alloc``, ``a_hid_rd_free``, ``a_hid_wb_alloc``,
       ``a_hid_wb_free``, ``a_hid_blt_alloc``, ``a_hid_blt_free``
   * - ``rtl/rqt/aeg_rqt_id_sva.sv``
     - ``aeg_rqt``
     - ``a_id_alloc_free``, ``a_id_alloc_once``, and in simulation only
       ``a_id_free_used``
   * - ``rtl/rfa/aeg_rfa_row_sva.sv``
     - ``aeg_rfa``
     - ``a_row_seen``, and ``a_row_keep``, which the proof assumes

``a_blt_newest_last`` requires that the newest holder of a line lets go only
after every older one. The table alone cannot order the releases, which come
from the trackers of the whole home, so this assertion is checked in
simulation, where it ties the table's order to the service order.
``a_fwd_row`` follows one filter set from one P3 op to the next and requires
the row in P3 to equal the row that the op before left, whether it comes from
the P4 register, the P2 merge, a write buffer or the macro. It takes another
set once the tracked one has been idle for 64 cycles. The same requirement
is proven as ``a_row_seen``, which follows every key from reset, so
``a_fwd_row`` itself is checked in simulation only. ``a_id_free_used`` is not
proven, because the requester's retirements come from the whole unit and the
pool proof assumes them. ``a_retire_quiet`` in the
requester's checker and ``a_rd_free_quiet`` in the home's are likewise checked
in simulation only. They require that no requester tracker is retired while
its request may still leave or its completion may still arrive, and that no
home read tracker is freed while a snoop response or a memory read for it is
outstanding.

The properties cover the requirements as follows.

* Home serialization: every read or writeback that arrives at a line waits for
  exactly the newest earlier holder of that line still in the table, and for
  none when there is none, so the holders of a line form one chain in arrival
  order and only its head owns the line.
* Link layer: the transmit staging queues, the credited receive queues, the
  local request queue and the merges into the home and requester channels
  neither lose, duplicate nor reorder a message. A credit counter stays
  between the credits just taken and the credits granted. Responses and data
  are sinkable because ``hom_in_ready`` and ``rqt_in_ready`` are high once the
  units are initialized and each merge then grants a waiting source within as
  many cycles as it has sources.
* Trackers: a requester tracker is allocated only while free, to one source,
  and the pool's counts agree with the valid trackers after every allocation
  and retirement, so each is allocated once and freed once. At the home, a
  read tracker, a writeback tracker and a blocked-line entry are each given
  only while free and freed only while in use, so an id carried by a message
  names one request at a time. That no id is reused while a message for it
  can still arrive is checked in simulation only, by ``a_retire_quiet`` and
  ``a_rd_free_quiet``.
* Filter pipeline: an op never follows one of its own set in the next cycle,
  every source but the first and the sweep is granted within 16 cycles in
  which no bank is full, and the sweep within 24 such cycles. Every op finds
  the row that the op of its set before it left, through the P4 register, the
  P2 merge, the write buffers and the macros.

Open proofs
~~~~~~~~~~~

The tracker pool's own properties and the arbiter did not close without a bound. The
arbiter's depth of 26 is the shortest that shows a sweep op waiting past 24
cycles, and a copy in which the sweep never turns urgent fails there at step
25. ``abc pdr`` ran for more than 5 minutes on the pool at 4 trackers and reached frame 28
after 20 minutes on the arbiter, and neither has induction helpers yet. The
helpers of ``rqt_id`` (per-class counts, the free set and the registered room
in terms of the trackers outside the free set) may serve the pool's other
properties too, which has not been tried. The requester's id proof is at 4
trackers only, and the requester's retirement rule (``a_id_free_used``) has no
proof. The filter row proof covers rows narrowed as described under Sizes,
and the walk variant is bounded. The modules read by each proof are listed in
the proof table, and a proof must be run again after any of them changes. The
row proof reads ``aeg_rfa_rsv``, ``aeg_rfa_rank`` and ``aeg_rfa_repl`` only
because ``aeg_rfa`` instantiates them. The flattened model that the solver
gets holds no cell of these three, so a change in them alone cannot change the
proof's verdict.

Run and failure
~~~~~~~~~~~~~~~

``dv/formal/run.sh`` runs the proofs listed in ``dv/formal/proofs.txt`` in
parallel, as many as ``nproc`` gives (``FORMAL_JOBS`` sets another number),
each under its own time limit, and writes the logs to ``$(BUILD)/formal``. A
proof passes only when SymbiYosys reports PASS. A failed, undecided or
timed-out proof, an error and a missing tool (``sby``, ``yosys``,
``yosys-abc``, ``yices-smt2``, ``bitwuzla``) fail the target. A single proof
runs with ``make formal FILTER=name``. ``TMPDIR`` is set to ``/tmp`` and ``TERM`` to a
real terminal type, because ``abc`` can stall with a long temporary path or
an unset terminal.

To show that each proof can fail, ``make formal_faults`` (``dv/formal/faults.sh``
with the faults of ``dv/formal/faults.txt``) puts a one-line fault into a copy
of the design under ``$(BUILD)/formal/faults`` and runs the proof on the copy,
which must fail. The target fails on a proof without a fault, on a fault that
changes no line or more than one, on a time-out and on any verdict but FAIL.

On this design every one of the 13 proofs failed on its faulted copy, one
proof at a time, on a shared 8-core machine. The time of each proof is its
wall time, including the writing of the counterexample trace, and
``rfa_row_walk``, whose trace holds full-width rows, takes the longest.

The fault of ``rfa_row`` is in the reset of the initialization walk. The base
case of that proof covers three cycles from reset, all inside the 256-cycle
walk, so a fault that shows only after the walk leaves the induction step
undecided, which does not count as caught. Such faults are caught by
``rfa_row_walk``, which starts where the walk ends. The transmit and receive
queue proofs share one fault, as do the two merge proofs.

.. list-table:: Faults
   :header-rows: 1

   * - Proof
     - Fault
     - Result
     - Time (s)
   * - ``rfa_row``
     - In ``aeg_rfa``, the initialization walk counts as done from reset
     - the helper that the macro row of the watched key equals the shadow row fails at step 1
     - 32
   * - ``lnk_fifo_tx``
     - In ``aeg_lnk_fifo``, a single pop leaves the read pointer in place
     - ``a_fifo_track_head`` fails at step 5
     - 1
   * - ``lnk_fifo_rx``
     - The same fault as ``lnk_fifo_tx``
     - ``a_fifo_track_head`` fails at step 4
     - 2
   * - ``lnk_local``
     - In ``aeg_lnk_local_queue``, a request that passes straight to the home is also queued
     - ``a_local_track_head`` fails at step 5
     - 1
   * - ``lnk_merge_hom``
     - In ``aeg_rr_pick``, the priority mask is never moved
     - ``a_merge_wait`` fails at step 6
     - 3
   * - ``lnk_merge_rqt``
     - The same fault as ``lnk_merge_hom``
     - ``a_merge_wait`` fails at step 5
     - 3
   * - ``lnk_credit``
     - In ``aeg_lnk_tx``, a credit return above the grant is added
     - ``a_credit_max`` fails at step 3
     - 1
   * - ``hom_blt``
     - In ``aeg_hom_blt``, the search hits every valid holder of the line, not only the tail
     - ``a_blt_rd_pred`` fails at step 3
     - 5
   * - ``rqt_pool``
     - In ``aeg_rqt_pool``, the read pick may take the writeback pick
     - ``a_pool_distinct`` fails at step 2
     - 1
   * - ``rfa_arb``
     - In ``aeg_rfa_arb``, a source turns urgent after 12 cycles instead of 6
     - ``a_arb_bound`` fails at step 17
     - 1
   * - ``hom_id``
     - In ``aeg_hom_arv``, the pick of a read tracker whose tag is idle ignores whether it is live
     - ``a_hid_rd_alloc`` fails at step 4
     - 15
   * - ``rqt_id``
     - In ``aeg_rqt_pool``, a tracker taken for a back-invalidation stays in the next cycle's free set
     - the helper that keeps valid trackers out of the free set fails at step 2
     - 1
   * - ``rfa_row_walk``
     - In ``aeg_rfa``, the P1 row never comes from a write buffer entry
     - ``a_row_seen`` fails at step 8
     - 413

The assertions were also seen to fire in the simulator on faulted copies.
With the read pointer fault of ``aeg_lnk_fifo``, ``top/random_2s`` failed on
``a_fifo_track_head`` in the transmit and receive queues before any other
check. With the search fault of ``aeg_hom_blt``, ``hom/random`` failed on
``a_blt_rd_pred`` beside the home checker's own owner checks. With the P2
merge of ``aeg_rfa`` switched off, ``rfa/random`` failed first on
``a_fwd_row``. With the write buffer forward into the P1 row removed, ``rfa/random``
seed 1 failed first on ``a_row_seen``, ahead of ``a_fwd_row`` and of the
bench's own result checks.

Not covered
-----------

The testbench does not yet drive a header flit before a port is up. The event counters of
lookups, hits, allocations and victims are checked exactly only in the
directed sequence of ``counters_exact``, and against bounds and sums under
random traffic in ``counters``. The cover point ``snoop_held_cycles`` has stayed at
zero in every run so far, because the bridge accepts ``llc_wb`` before a
snoop to the same line falls due, so the rule that holds a snoop behind a
presented eviction is kept by the model but not exercised.

Coverage
--------

``make coverage`` runs every row of the test list under Verilator with line,
branch and user coverage. It fails unless every unit of the design, and the
design as a whole, reach 90% of lines and 90% of branches, and unless every
cover point of the bound cover modules is hit by at least one test. It also
fails when a test fails, when a test that passed left no coverage data, and on
any line of the coverage data that the report cannot parse.

Running
~~~~~~~

``dv/coverage.sh`` sets ``COVERAGE=1`` for ``dv/sim_verilator.sh``, which then
builds each bench into ``$(BUILD)/verilator_cov/<bench>`` with
``--coverage-line --coverage-user`` and ``dv/coverage/coverage.vlt`` added to
the options of the plain build, and gives every run its own data file in
``$(BUILD)/coverage/dat``. The four benches are built at once. The top-level
bench takes ``VERILATOR_JOBS`` compile jobs and each of the others a quarter
of them, because the top level takes longest to compile. The tests then run
``JOBS`` at a time, those named in ``dv/coverage/order.txt`` first because they
run longest, with a limit of 1,800 s each. ``JOBS`` and ``VERILATOR_JOBS``
default to the number of cores.

A test whose verdict under Verilator is known to differ from the team
simulator's is named in the exclusions file with its reason and is left out of
the run, because such a run stops on a checker without its verdict line. A
failing test ends in ``$fatal`` or ``$stop`` and writes no data, so it adds
nothing to the figures.

.. list-table:: Files of a coverage run
   :header-rows: 1

   * - File in ``$(BUILD)/coverage``
     - Contents
   * - ``summary.txt``
     - lines and branches per unit, hits and tests of every cover point, and
       the excluded lines
   * - ``missed.txt``
     - the lines and branches that no test reached, per file
   * - ``coverage.info``
     - line data of every file in lcov format, from ``verilator_coverage``
   * - ``merged.dat``
     - the merged coverage database
   * - ``tests.txt``, ``tests.log``
     - the list as it was run and the verdicts

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

Only the shipped design is counted: the files under ``rtl/`` other than the
macro simulation models in ``rtl/lib/sim`` and the bound checkers
(``*_sva.sv``). ``dv/coverage/coverage.vlt`` switches coverage off in the
testbench, the models and the checkers, which also keeps the runs short. A unit
is a folder of ``rtl/``. The functions of ``rtl/include`` are counted as a unit
of their own.

``dv/coverage/report.py`` merges the data files with ``verilator_coverage``.
A line is taken from its lcov output and is hit when any point on it was hit in
any instance. A branch is an ``if`` or ``else`` arm or an arm of a conditional
operator at one place in the source, and is hit when it was taken in any
instance. Continuous assignments without a conditional operator have no points.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.txt`` with its reason. A
``code`` row names a file and a text. Every line of the file that holds the
text is left out, with every branch whose condition or first line is on it,
and a row whose text is found nowhere fails the target, so an exclusion cannot
outlive its code. A ``test`` row names a test whose verdict under Verilator
differs.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in modules bound to the
units (``dv/cov``), so they read the units' own signals and change no design
file. They are listed in ``dv/cov/cov.f``, which every
bench reads, and also run under the team simulator, which does not report them.
Under Verilator a cover property counts the cycles in which it holds. A point is hit when its count summed over
every instance and test is above zero. ``summary.txt`` lists the tests that
hit each point. The table gives the tests of the final run that hit it.

.. list-table:: Cover points of the bound modules
   :header-rows: 1

   * - Point
     - Event
     - Hit by
   * - ``replay_unsnooped``
     - A snoop of a region marks for replay a read of that region that was
       serialized with an empty snoop set
     - ``top/counters``, ``top/downgrade_race_2s``, ``top/downgrade_race_3s``
   * - ``replay_downgrade``
     - A snoop that finds its region Private, and so turns it Shared, marks a
       read for replay (the downgrade race)
     - ``top/counters``, ``top/downgrade_race_2s``, ``top/downgrade_race_3s``
   * - ``replay_missing_sharer``
     - A snoop marks for replay a read whose snoop set was not empty but left
       out the snooping socket
     - ``top/counters``, ``top/dr01_dirty_replay``, ``top/filter_toggle``
   * - ``downgrade_meets_unsnooped``
     - A snoop turns a Private region Shared while a read of the region with
       an empty snoop set has looked up and not retired (first corner case)
     - ``top/counters``, ``top/downgrade_race_2s``, ``top/downgrade_race_3s``
   * - ``backinv_meets_snoop_and_read``
     - While a back-invalidation slot holds a region, a remote snoop of the
       region and a local read parked on the slot both reach the result bus
       (second corner case)
     - ``top/backinv_meets_snoop``, ``top/llc_order``, ``top/selftest_line_order``
   * - ``way_sweep_pinned``
     - A way sweep op finds a pinned entry and must visit its set again (third
       corner case)
     - ``rfa/reserve_sweep``, ``rfa/sweep``, ``top/counters``
   * - ``leave_with_answers_on_link``
     - A SnpRsp or SnpData leaves on a link after ``LEAVE`` was written
       (fourth corner case)
     - ``top/departed_llc``, ``top/leave_join``, ``top/leave_rsp_on_link``
   * - ``search_refused``
     - ``aeg_snp`` offers a writeback search on ``snp_wbq`` while ``aeg_rqt``
       holds its ready low, so the search must wait (mutant row 20)
     - ``top/search_refused``
   * - ``eviction_held``
     - A WbDirty or EvictClean is refused on ``llc_wb`` for two cycles or more,
       longer than a buffer write conflict
     - ``top/eviction_refused``, ``top/eviction_refused_link``
   * - ``snoop_meets_held_eviction``
     - A SnpShared or SnpInv is sent on ``llc_snp`` for the line of an
       eviction that is presented and refused, so the LLC must hold its
       answer
     - ``top/eviction_refused``, ``top/eviction_refused_link``
   * - ``snoop_copies_apart``
     - Two snoops that one home tracker sent for one line leave the bridge on
       different link ports in different cycles
     - ``top/snoop_split_3s``, ``top/snoop_split_4s``
   * - ``epochs_on_line``
     - A new tracker is written behind an older tracker of the same line that
       sampled the other epoch (fifth corner case)
     - ``top/counters``, ``top/filter_toggle``, ``top/leave_join``
   * - ``epochs_on_line_read``
     - The same, with a read as the new tracker (requests of two epochs on one
       line)
     - ``top/counters``, ``top/filter_toggle``, ``top/leave_join``
   * - ``snoop_suppressed_private``
     - A filtered read of a Private region is looked up with no other socket in
       its snoop set
     - ``rfa/init``, ``rfa/merge``, ``rfa/random``
   * - ``relearn_private``
     - A probe merge turns an Unknown region Private
     - ``rfa/init``, ``rfa/merge``, ``rfa/random``
   * - ``shared_to_private``
     - A probe merge turns a Shared region Private, because no remote socket
       reported the region present
     - ``rfa/init``, ``rfa/merge``, ``rfa/random``
   * - ``read_zero_credit``, ``writeback_zero_credit``, ``snoop_zero_credit``
     - A message of the class waits in a port's transmit queue while the
       port's credit for the class is zero
     - ``top/counters``, ``top/dr06_backinv_dirty``, ``top/leave_join``
   * - ``slots_all_busy``
     - Every back-invalidation slot is busy
     - ``top/departed_llc``, ``top/link_errors``, ``top/mc8_wake``
   * - ``slot_freed_while_full``
     - A slot frees in a cycle in which exactly one slot is free
     - ``top/departed_llc``, ``top/link_errors``, ``top/mc8_wake``
   * - ``link_flit_error``, ``link_credit_error``, ``link_protocol_error``
     - The link reports an error of the kind FLIT, CREDIT or PROTOCOL
     - ``top/link_errors``, ``top/link_error_protocol``, ``top/link_errors_ports``
   * - ``home_unexpected_error``, ``requester_unexpected_error``
     - The home or the requester reports an unexpected message
     - ``top/unexpected``
   * - ``forward_write_buffer``
     - An op in P1 takes its row from the bank's write buffer
     - ``rfa/init``, ``rfa/random``, ``rfa/random_busy``
   * - ``forward_last_write``
     - An op in P1 takes its row from the write stage, three cycles behind an
       op of the same set
     - ``rfa/init``, ``rfa/random``, ``rfa/random_busy``
   * - ``reservation_read``, ``reservation_sweep``
     - A set reservation is taken by a read or by a sweep
     - ``rfa/pinned_retry``, ``rfa/reserve_sweep``, ``rfa/reserve``
   * - ``reservation_released``
     - A set reservation is released
     - ``rfa/pinned_retry``, ``rfa/reserve``, ``rfa/reserve_sweep``
   * - ``reservation_passed_read``, ``reservation_passed_sweep``
     - A released set reservation passes on to the oldest waiting read, or to
       a waiting sweep
     - ``rfa/rsv_pass_sweep``, ``rfa/random_starve``
   * - ``reservation_assigned``
     - A pending or free reservation is given to the oldest waiter of a set
       without one
     - ``rfa/rsv_take_order``, ``rfa/random_starve``

The error kinds were first a covergroup bound to ``aeg_cfg``. Under Verilator
a covergroup bin has a single entry in the database for every instance of the
covergroup, and that covergroup counted no sample in tests that reported
errors, so every cover point is now a cover property, which is named by
instance. The table names up to three tests that hit each point in the run given under
Results, directed tests first. ``search_refused``, ``eviction_held``,
``snoop_meets_held_eviction`` and ``snoop_copies_apart`` were added later and
name the tests written for them. Their hits were seen in the smaller run
described under Results, which did not include ``eviction_refused_link``.

``link_error_protocol`` (``dv/tb/tb_tests_cov.svh``) was written for
``link_protocol_error``, which no other test reached. With two sockets, socket
0 receives on its port to socket 1 an initialization flit that names socket 0,
2 and 3 in turn. Each must set exactly ``ERR_STATUS.PROTOCOL`` with the port
and code in ``ERR_INFO``, and none at socket 1. Random traffic follows, which
must complete with no further error and the final memory check.

Results
~~~~~~~

On the final design the whole list (177 rows) ran under Verilator with
coverage in 1,510 s with seven tests at a time, with the same verdict for
every row as under the team simulator, 99.8% of lines and 99.3% of branches
(lowest unit ``aeg_lnk``, 98.6% and 97.9%) and every cover point hit. The
table below was measured earlier, on the design before the timing, set
reservation and arbiter changes were merged, and come from every row of the
list for the ``top``, ``rfa`` and ``hom`` benches (140 rows) except
``search_backpressure``, run under
Verilator with coverage on a shared 8-core machine, three tests at a time.
The four ``perf`` rows were not run under coverage. Every row that ran gave the
same verdict as under the team simulator, and ``link_error_protocol`` passes
under both. With these rows every cover point is hit and the target passes.

.. list-table:: Line and branch coverage of the design
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Excluded lines, arms
   * - ``aeg_biv``
     - 224 of 224 (100.0%)
     - 84 of 84 (100.0%)
     - 0, 0
   * - ``aeg_cfg``
     - 201 of 201 (100.0%)
     - 87 of 87 (100.0%)
     - 0, 0
   * - ``aeg_hom``
     - 508 of 508 (100.0%)
     - 236 of 238 (99.2%)
     - 0, 0
   * - ``rtl/include``
     - 15 of 15 (100.0%)
     - 2 of 2 (100.0%)
     - 0, 0
   * - ``rtl/lib``
     - 35 of 35 (100.0%)
     - 15 of 15 (100.0%)
     - 0, 0
   * - ``aeg_lnk``
     - 414 of 417 (99.3%)
     - 183 of 186 (98.4%)
     - 1, 2
   * - ``aeg_rfa``
     - 438 of 438 (100.0%)
     - 136 of 136 (100.0%)
     - 0, 0
   * - ``aeg_rqt``
     - 659 of 659 (100.0%)
     - 326 of 326 (100.0%)
     - 2, 1
   * - ``aeg_rse``
     - 88 of 88 (100.0%)
     - 33 of 33 (100.0%)
     - 0, 0
   * - ``aeg_snp``
     - 189 of 197 (95.9%)
     - 97 of 101 (96.0%)
     - 0, 0
   * - All
     - 2771 of 2782 (99.6%)
     - 1199 of 1208 (99.3%)
     - 3, 3

Nothing is missed outside ``aeg_hom``, ``aeg_lnk`` and ``aeg_snp``, and
``aeg_top`` holds no statement that Verilator counts. In ``aeg_snp`` the
parking of a writeback search behind a busy ``snp_wbq`` port (8 lines, 4 arms)
is reached only by ``search_backpressure``. ``search_refused``, which makes
the requester refuse searches, was added after this run. ``make coverage``
with a list of only ``search_refused``, ``eviction_refused`` and
``snoop_split_3s`` (seed 1 each) reached every line (199) and branch (100) of
``aeg_snp``, and hit the four cover points added with them. That run fails
the target as a whole, because three rows cannot reach the other units. In ``aeg_lnk`` no test sends a
message beyond the granted credits, so the CREDIT error of a receive-queue
overflow (1 arm) is not reached, and the transmit side's answer to an
initialization flit at a port that is still idle (3 lines, 1 arm) needs a flit
from a socket that is not a member. The other three missed arms are the
untaken side of conditions that held in every run: the output load of
``aeg_lnk_merge``, and two selections by tracker number in ``aeg_hom`` whose
writeback-tracker side no run took.
