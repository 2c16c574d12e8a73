Top-level test plan
===================

The top-level testbench drives every port of ``csl_lsu`` from Python models
written from the Interface specification. It runs under cocotb 2.1 on
Verilator and on the simulator. Expected load values and the final memory
come from one transaction-level reference model, never from the design.

Testbench
---------

All models run once a cycle in a fixed order. Each drives its inputs just
after the rising edge and samples the outputs in the read-only phase before
the next edge, so a transfer is recorded in the cycle in which valid and ready
are both high.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Behaviour
   * - Core
     - Dispatches groups of one to four µops in program order and holds a
       group until it is accepted. Issues dispatched µops out of order, under
       random timing, on the port of VA[7:6], or on another port to force a
       reroute. Commits completed loads and stores in program order, up to
       four and two a cycle, and withdraws the loads of a commit once it
       sees ``redispatch_valid_o`` high in the same cycle. Answers a
       redispatch request by flushing to the load's identifiers and
       dispatching again from it, with ``skip_stb1`` set on the load when the
       request asked for it. Dispatches blocks of
       wrong-path µops and flushes them itself. Takes a trap on a µop that
       completes with an exception. Issues nothing before the cycle after
       ``predict_o`` has given the predictions of its group. A valid
       prediction replaces the core's own: a load or store is issued on the
       predicted bank's port, a store predicted not to forward on any free
       port with ``nfs`` set, and a load with a store-set wait is held until
       that store has issued.
   * - L2
     - Performs each request when it accepts it and answers after a settable
       latency (20 cycles by default), with write acknowledgements in order.
       Probes before every remote write, probes the old alias before a fill
       under a new one, and follows a fill carrying data from before a remote
       write with a probe, also when the fill left inside the probe window.
       Runs the link handshake and can inject fill errors,
       write-acknowledgement errors and long request stalls. A directed test
       can hold all requests, hold chosen responses and release them, and
       make the L2 notice a reset some cycles late.
   * - Walker
     - Walks real Sv48 tables (4 KiB, 2 MiB and 1 GiB pages, one root per
       ASID, global mappings) after a settable delay, and reports page and
       access faults.
   * - Remote agent
     - Writes, through the L2, bytes of shared lines that the hart never
       touches, so that every probe reaches a line in use while the final
       memory stays exactly predictable.
   * - Register driver
     - Reads and writes registers and checks that each response comes in the
       cycle after its request.

Checks
------

The reference model executes the program in order, byte by byte, and gives
each load the bytes of the youngest older store that overlaps it, and memory
otherwise. It translates with the same Sv48 tables and gives the cause and
``tval`` of every fault. A load's value is its last non-cancelled return
before completion and is compared when the core commits the load.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Fails when
   * - Load value
     - A committed load differs from the reference model, or completes
       without data
   * - Faults
     - A µop completes with an exception the model does not expect, with
       another cause or ``tval``, or without an expected one
   * - Identifiers
     - Dispatch returns identifiers other than the next in allocation order,
       or a redispatch names identifiers other than those of its load
   * - Stale outputs
     - Load data, a completion or a redispatch names a µop that is not in
       flight, or load data follows completion
   * - Write order
     - An L2 WRITE carries a byte that no committed, unwritten store holds,
       or repeats or reorders stores of a byte, or a WRITE leaves one byte
       of a store that crosses a granule inside one line certainly written
       and another certainly not
   * - Final memory
     - After STATUS shows STB2 empty and every write acknowledged, the L2
       memory differs from the model
   * - Reset
     - A ready or valid output, ``probe_ack_o``, ``link_active_o`` or
       ``complete_o`` is high in reset, or a ready is still low in the second
       cycle after reset
   * - Link
     - A request is sent while ``link_ready_i`` is low, or ``link_active_o``
       rises before ``link_ready_i`` has fallen
   * - Watchdog
     - No µop is dispatched, issued, completed or committed and no L2
       transfer takes place for the test's watchdog period (4,000 cycles
       unless the test sets another)

Tests
-----

Every test runs from random initial state (``+verilator+rand+reset+2``) with
assertions on. Random tests use fixed seeds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - single_loads_and_stores
     - Loads and stores of each size, then each store read back
   * - load_after_store
     - Stores each followed by a load of some of the same bytes
   * - load_from_two_stores_and_cache
     - A granule loaded into the cache, two single-byte stores into it, and a
       load of the whole granule
   * - crossing_accesses
     - Accesses that cross a granule, a line or a page
   * - line_reuse
     - 2,500 random accesses to three lines
   * - random_stream_seed1, random_stream_seed2
     - 3,000 random accesses to 64 lines with L2 backpressure and fills out of
       order
   * - wrong_path_and_mispredictions
     - Wrong-path blocks after 8% of µops and 30% of µops issued on a wrong
       port
   * - order_violation_redispatch
     - Stores held back until the younger load of the same bytes has
       returned data, so the store finds a performed load
   * - tlb_misses_page_sizes
     - Sv48 accesses to 4 KiB, 2 MiB and 1 GiB pages, then the same virtual
       pages under a second ASID
   * - tlb_faults
     - Unmapped, read-only, user and dirty-clear pages, a walk with an access
       fault and a non-canonical address
   * - fill_error
     - Three lines whose fills always carry the error flag. A load of those
       lines whose bytes older stores wrote whole may complete from STB1
       without the fault, and the test prints how many did
   * - write_ack_error
     - One WRITE_ACK with the error flag, then ERROR read and cleared
   * - remote_writes_and_probes
     - A remote agent writing the upper bytes of the hart's lines
   * - alias_probe
     - Three virtual pages with different alias bits mapped to one
       physical page
   * - drain_under_backpressure
     - A store-heavy stream against an L2 that accepts 30% of requests and
       stalls for up to 300 cycles
   * - reset_in_mid_traffic
     - Three resets of one to six cycles with misses and probes outstanding,
       each followed by a dispatch and a register read in the first cycle
   * - register_bus
     - Identification registers, refused accesses, counters after a stream,
       and their clear
   * - load_to_use_latency
     - Isolated loads of cached lines
   * - sustained_loads
     - A stream of loads rotating over the four banks, dispatched and issued
       four a cycle
   * - check_latency
     - Random loads of cached lines
   * - bare_high_addresses, m_mode_high_addresses
     - With ``sv48`` off in S mode, and in M mode with ``sv48`` on, an
       8-byte load of 0x0000_8000_0012_3470, stores between 2\ :sup:`47` and
       2\ :sup:`56` each read back, accesses that cross a granule, a line, a
       page and 2\ :sup:`47`, and loads of six lines above 2\ :sup:`47`
       whose upper halves another agent writes. No access may fault, and
       every READ and WRITE must name a line at VA[55:0]
   * - top_byte_access_faults
     - Loads and stores with VA[63:56] not zero, canonical or not, with
       ``sv48`` off and then in M mode, between loads of a warm line. Each
       must take an access fault (cause 5 or 7) with ``tval`` its address
   * - sv48_noncanonical_faults
     - Under Sv48 in S mode, loads and stores whose bits 63 to 47 are not all
       equal, among accesses to mapped pages at both ends of the canonical
       range. Each must take a page fault (cause 13 or 15), and an access
       that crosses from a mapped page into 2\ :sup:`47` faults in its second
       part
   * - split_check_fill_error
     - A split load L with one part on a line whose FILL carries the error
       flag and the other on an uncached line. A younger load of the error
       line misses first, so L's part merges into its MSHR, and a younger
       store covering L's other part issues after L. That part's replay after
       its own FILL takes the store's bytes from STB1 and fails its check.
       The error FILL is held at the L2 and released 3 to 16 cycles after
       the other FILL, with either part on the error line. The core holds
       ``redispatch_ready_i`` low and commits nothing until the error has
       reached the lead load. Each round must show either a request for L or
       its completion with cause 5, never both, and L must then end with
       the model's fault. The FILLs must be placed so that the error reaches
       the MSHR's loads in the cycle of the failed answer in some round, for
       every delay up to the lead load's fault completion
   * - miss_check_fill_error
     - An unsplit load L that misses on an error line and takes the bytes of
       a younger store from STB1, so its missed access fails its check. A
       younger load of the line misses first, and its error FILL is released
       from 2 cycles before L's issue to 8 after it. A control round with
       the store on another granule follows each, in which L passes its
       check and, when it merged, faults in the same cycle as the lead load.
       Each round must show one outcome as above, and the merged rounds must
       place the FILL in every cycle from the first that lets L merge to
       the cycle of the failed answer
   * - split_check_e3_fault
     - A split load with one part that faults in E3 without a walk and a
       younger store, issued one cycle or more before it, covering the
       other part. The faults are a permission fault of a page that the
       DTLB holds (a user page in S mode with SUM clear, in part 0 or part
       1), a non-canonical part 1 under Sv48, and part 1 above
       2\ :sup:`56` with translation off. The load is issued on the port of
       each part in turn. Two controls of each measure the fault alone
       (the store on other bytes) and the failed check alone (pages that
       translate). The case must show one outcome and end with the model's
       fault, no walk may be sent, and in one shape at least the two
       controls must put the completion and the request in one cycle

Forwarding tests
----------------

The forwarding tests are in ``dv/tb/forward_tests.py``. They warm their lines
first, so that every miss they see comes from the store buffers. A load
*needs forwarding* when one of its bytes comes, by the reference model, from
a store that the core had not committed when the load first issued. A load
that a flush for an older µop removes is dispatched again as a new µop, so
its first issue after the last such dispatch is the one that counts. STB1
*serves* a load that needs forwarding when that issue returns non-cancelled
data on its own port in cycle 4, that data is the committed value, and no
redispatch of the load itself follows. Every miss is printed with the cause
seen at the ports, followed by a count per cause. The causes are: cancelled or
absent in cycle 4, data replaced later, a redispatch with or without
``skip_stb1``, an issue with ``skip_stb1`` left from an earlier redispatch, a
rerouted issue, a source store issued after the load, 16 or more STB1
allocations in the bank since the source store, or a younger store to the
same bytes issued first. Every redispatch request is printed too, with what
the ports showed before it. A split store allocates one entry for each
granule it touches, in that granule's bank, and is counted so.

Some tests keep the core inside the conditions that forwarding assumes. A
load then waits until each in-flight store it reads has issued at least 4
cycles earlier (3 in the coverage stream), which is what a perfect
store-set prediction gives, and overlapping stores issue in program order. A
store may also be held in STB2 until the loads that read it have issued.
The round-based tests that hold stores give every round granules of its own
and keep a limited number of rounds open, so that fewer than 16 stores reach
a bank between a store and its load. They fail if a load that needs
forwarding finds 16 or more.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass condition
   * - load_from_two_stores_in_stb1
     - 96 rounds of two single-byte stores into a cached granule and a load
       of the whole granule, a granule of its own for each round. Both
       stores are in STB2 and issued 4 or more cycles before the load, and
       stores issue at most 16 rounds ahead of the oldest load not yet
       issued. Every load must return in cycle 4.
   * - stb1_overwritten_store
     - 8 rounds of a store, 17 stores to other lines of the same bank and a
       load of the first store, issued in program order with commits held.
       Every load must be redispatched with ``skip_stb1``, issued again with
       ``skip_stb1`` set and return the store's value.
   * - reroute_during_stb1_purge
     - Rounds of a store, a wrong-path block of stores to the same bytes
       and a load of them, and rounds in which a load issues ahead of an
       older store to its bytes. Wrong-path stores and half of the others
       are issued on a wrong port and wrong-path blocks are flushed 0 to 3
       cycles after dispatch. At least 20 wrong-path flushes and 5 redispatch
       flushes must meet a store in its first 3 cycles after a wrong-port
       issue. No load may return in cycle 4 bytes of a store removed before
       the load issued.
   * - split_forwarding
     - 120 stores across a granule, a line (and so a bank) or a page, each
       read back by a load of the same bytes, a byte load and a granule
       load, with the stores held in STB2. No two rounds touch one granule,
       and stores issue at most 4 rounds ahead of the oldest load not yet
       issued. No load may be redispatched with ``skip_stb1``.
   * - forward_latency
     - 48 isolated store and load pairs and 48 hits on cached lines.
       Prints both latencies, which must be 4 cycles for every load.
   * - older_store_after_forwarded_load
     - Counterexample M5 of the store pipeline model with STB1: a store, a
       load of its bytes issued 4 cycles later, and an older store to the
       same bytes issued once the load has returned data, with commits ready
       at once. At least half of the loads must be redispatched, and every
       load must retire with the older store's value.
   * - stb1_coverage
     - The coverage stream below, 3,000 µops. Prints the stream's peak rate
       of STB1 allocations per bank, every redispatch, every miss and the STB1
       coverage figure, and fails below 98%.
   * - predicted_stream
     - The coverage stream, 2,000 µops, issued by the core's use of
       ``predict_o`` without the store-set discipline. Prints the bank
       prediction accuracy and loads per cycle, and fails if no prediction
       is ever valid.

The other counterexamples of the store pipeline model (M6 and M7) concern
the write buffer, the drain and the MSHR and do not involve STB1.

Every test adds the ``CSL_SEED`` value minus one to its stream seed, so you
can run another stream with, for example::

   CSL_SEED=5 bash tools/sim_tb.sh forward_tests:stb1_coverage

Coverage stream
~~~~~~~~~~~~~~~

The coverage stream is built by ``forwarding_stream`` in
``dv/tb/streams.py`` over 64 cached lines of one page. Each µop starts a
store group with probability 0.3, and 35% of the groups add a second store
to other bytes of the same granule, so about a third of the µops are
stores. A store goes to a granule that no µop touched in the
previous 48, and no bank takes more than 12 stores in any 64 consecutive
µops. 75% of the loads read a store of the previous 24 µops: the same bytes,
part of them, or a wider access that adds cache bytes. The others read a
random granule. Every access lies inside one granule, because a split load
returns its data through a replay slot and never in cycle 4.

The core dispatches with probability 0.8 a cycle, issues with 0.8 a port,
commits with 0.6 a cycle and predicts every bank correctly. Only loads
whose youngest in-flight source store issued at most 24 cycles before them
are counted. The test prints the most STB1 allocations that one bank took in
any 24 cycles, which must stay within the stream's rate of at most 16
forwarding stores per STB1 within 24 cycles, and how many loads found 16 or
more allocations in their bank since their source store. Such a load has a
source store more than 24 cycles old and is not counted, but its redispatch
removes the younger loads, which are then judged by their next issue.

Measurements
------------

The measurements are printed by their tests, and a measurement that misses
its target fails its test.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measurement
     - Definition
     - Target
   * - Load-to-use latency of an L1 hit
     - Cycles from issue acceptance to the first non-cancelled return
     - 4 for every load
   * - Sustained loads per cycle
     - Loads accepted per cycle over the middle half of the stream
       (``sustained_loads``, and ``pair_sustained_loads`` with two loads a
       pair a cycle in variant B)
     - 4
   * - STB2 check after the bank access
     - Completion cycle minus issue cycle minus 2
     - At most 4 for every load
   * - Load-to-use latency of an STB1 forward
     - Cycles from issue acceptance to the first non-cancelled return of a
       load that needs forwarding (``forward_latency``)
     - 4 for every load
   * - STB1 coverage
     - Loads served from STB1 over loads that need forwarding, reuse
       distance up to 24 cycles (``stb1_coverage``)
     - At least 98%
   * - Bank prediction accuracy, loads per cycle
     - Valid bank predictions that name the bank of the address, and loads
       issued over the cycles from the first to the last
       (``predicted_stream``)
     - Printed only

Cover points
------------

The cover points are written with cocotb-coverage and sampled from the
models' events. Each top-level test writes its coverage database to
``build/tb/coverage_a`` or ``build/tb/coverage_b`` by variant, in either
simulator, and ``make coverage`` merges both folders and names every bin
that no test hit. Unhit bins are reported and do not fail the target.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Bins
   * - top.load.size, top.store.size
     - 1, 2, 4 and 8 bytes
   * - top.load.crossing, top.store.crossing
     - Inside a granule, across a granule, a line or a page
   * - top.load.offset
     - Byte offset in the granule
   * - top.load.size_x_crossing
     - Size crossed with crossing
   * - top.load.sources
     - Bytes from memory only, one store, one store and memory, several
       stores, two or more stores and memory
   * - top.fault.cause
     - Causes 5, 7, 13 and 15
   * - top.walk.page_size, top.walk.result
     - 4 KiB, 2 MiB and 1 GiB leaves, page fault, access fault
   * - top.l2.event
     - Fill, fill error, write, write-acknowledgement error, probe, alias
       probe, fill followed by a probe, remote write, link reset, reset with
       misses and probes outstanding
   * - top.core.event
     - Redispatch, redispatch of a completed load, wrong-path flush, trap,
       mispredicted issue
   * - top.forward.sources
     - Bytes of a committed load by the reference model: no in-flight store,
       one in-flight store, several, one with cache bytes, several with cache
       bytes
   * - top.forward.check
     - First issue of the load at the ports: data in cycle 4, cancelled, no
       return in cycle 4, redispatch with ``skip_stb1``, other redispatch
   * - top.forward.sources_x_check
     - Sources crossed with check outcome
   * - top.forward.case
     - Two stores and cache bytes in cycle 4, a source store followed by 16
       or more stores into its bank (and its retry with ``skip_stb1``), a
       flush meeting a wrong-port store in its first 3 cycles (wrong-path or
       redispatch flush), and a forwarding load split across a granule, a
       line or a page

A few outcomes that the rules allow are left out of the cover points,
because this design never produces them:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bin left out
     - Reason
   * - ``cycle4_replaced`` of top.forward.check
     - The Interface page lets a later return replace cycle-4 data, but the
       design releases data in cycle 4 only to a load whose STB2 check then
       either passes with that data or names it in a redispatch request, and
       such a load never completes (Data release in the design
       description). The check outcome of a replaced value is therefore a
       redispatch
   * - ``flushed`` of top.forward.check
     - A load that a flush for an older µop removes is dispatched again and
       judged by its first issue after the last such dispatch, so the
       judged issue is never one that such a flush ended. Flushes of loads
       are counted by ``wrong_path_flush`` of top.core.event
   * - ``r0=1 r1=1`` of top.litmus.LB.rvwmo
     - A store reaches the L2 only after it commits, and it commits only
       after the older load of its thread has completed with its value, so
       no other hart can read the store before that load has read memory.
       The same outcome under TSO is forbidden and checked
   * - ``r2=0 r0=0 r1=0`` of top.litmus.SB+amo.rvwmo
     - With ``r1=0`` the other hart reads x before the AMO writes it, and so
       after its own write of y, so the AMO completes only after the probe
       of that write has been acknowledged. For ``r0=0`` the load of y must
       hold a value read before that probe's slot, and every such load is a
       candidate of the probe and is squashed, because an older AMO has not
       completed (Probes and squashes on the Interface page). A load that
       reads again after the acknowledgement gets y=1 (rules 3 and 5 of the
       L2 contract). The same outcome under TSO is forbidden and checked.
       ``sequential_orders_rvwmo`` checks the squash

The litmus outcomes among them are checked as well as left out. A test that
sees one of them fails, although the model allows it.

Litmus tests
------------

The litmus tests check the memory model across harts. This hart runs one
thread of a litmus shape through the core model, with random issue order,
timing and backpressure, and the L2 model plays the other threads. A remote
thread performs its steps in program order at the L2, each after a random
gap: a write is preceded by a probe and performed when the probe is
acknowledged, and a read takes the value in L2 memory, which holds every
WRITE that the L2 has accepted. The other threads are therefore
sequentially consistent, which the models allow.

Each test runs 160 instances of its shape, four at a time, on fresh lines.
The hart's accesses of the instances in one group are interleaved at random
in its program, and half of the next group's locations are loaded first so
that their lines are cached when the probes come. Locations are 1, 2, 4 or 8
bytes, naturally aligned, and share a line in 30% of the instances. Every
write stores its value in each of its bytes, so a torn read names no write.
The other threads of an instance start up to 600 cycles after the hart
dispatches or retires the first access of an instance at most eight places
earlier. The L2 latency (6 to 30 cycles), fill jitter, request acceptance
rate and stalls are drawn from the seed (``CSL_SEED``).

Allowed outcomes come from ``dv/model/litmus.py``. It enumerates every
reads-from map and coherence order of a test and keeps those that are
coherent per location and whose preserved program order, external
reads-from, coherence and from-reads relations are acyclic. Preserved
program order is RVWMO's for plain accesses (same-address rules and fences)
or TSO's (every pair except a store followed by a load, unless a fence with
W in its predecessor set and R in its successor set lies between them). The
model's own tests (``dv/model/test_litmus.py``) check the relaxed outcome of
MP, SB, LB, CoRR, 2+2W and IRIW, with and without fences, against the
published verdicts for both models, and check that the TSO enumeration
equals a store-buffer machine and contains every sequentially consistent
outcome.

A test prints the histogram of outcomes for each role of the hart and mode
and fails on any outcome that the model forbids or that no write produced.
A test whose name ends in ``_tso`` runs with TSO in force. It reads STATUS
first and selects TSO through the ordering-mode register if the design
started in RVWMO.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Hart runs
     - Stimulus
   * - mp_rvwmo, mp_tso
     - writer or reader
     - MP: ``x=1; y=1`` against ``r0=y; r1=x``
   * - sb_rvwmo, sb_tso
     - one side
     - SB: ``x=1; r0=y`` against ``y=1; r1=x``
   * - lb_rvwmo, lb_tso
     - one side
     - LB: ``r0=x; y=1`` against ``r1=y; x=1``
   * - corr_rvwmo, corr_tso
     - reader or writer
     - CoRR: ``x=1`` against ``r0=x; r1=x``
   * - two_plus_two_w_rvwmo, two_plus_two_w_tso
     - one side
     - 2+2W: ``x=1; y=2`` against ``y=1; x=2``, final values checked
   * - iriw_rvwmo, iriw_tso
     - a writer or a reader
     - IRIW: two writers and two readers in opposite order
   * - mp_fences_rvwmo, sb_fences_rvwmo, sb_fences_tso, lb_fences_rvwmo,
       two_plus_two_w_fences_rvwmo, iriw_fences_rvwmo
     - as above
     - The same shapes with the fences that forbid the relaxed outcome,
       dispatched as ``MEM_FENCE`` and given the go at the head of the ROB
   * - corr_hammer_rvwmo, corr_hammer_tso
     - reader
     - 300 loads, 70% of them to one word, while a remote writer writes
       that word with rising values every 20 to 45 cycles. Every pair of
       loads in program order is checked against CoRR with two writes, and
       the largest issue-to-completion time is printed. The two values of a
       pair are renamed 1 and 2 in rising order, so a pair can give only
       ``r0=0 r1=0``, ``r0=0 r1=1``, ``r0=1 r1=1`` and ``r0=1 r1=2``. The
       watchdog is 3,000 cycles
   * - mode_switch_during_litmus
     - all shapes
     - 200 mixed instances while MODE is written at random points, toggling
       TSO or SSBD. An instance is held to TSO when every one of its hart
       accesses was last dispatched after a write that selected TSO, and to
       RVWMO otherwise
   * - tso_switch_invalidation
     - reader
     - 24 rounds of the MP reader ``r0=y; r1=x`` with the load of y held
       back and two to six stores between the loads, so that the stores
       cannot commit. Once the younger load of x has data, TSO is selected,
       and its switch waits for those stores. The remote writer then writes
       x and y, and only then is the load of y released. Outcome
       ``r0=1 r1=0`` is forbidden, and at least half of the rounds must
       probe x while the younger load has data and STATUS still shows the
       switch pending. The core receives each round's µops only after the
       previous round has switched back to RVWMO, so no switch waits for a
       store behind a later round's held load
   * - switch_time
     - random stream
     - Twelve switches of mode and SSBD during a 2,400-access load and
       store stream, whose load values and final memory are checked
   * - bank_fence_during_litmus
     - all shapes
     - As mode_switch_during_litmus, with BANKS also written at random
       points, fencing to two banks and back
   * - rvwmo_switch_keeps_tso
     - reader
     - 16 rounds of the MP reader ``r0=y; r1=x`` under TSO. The load of y
       misses and its READ is held at the L2 port, so it is translated but
       not performed, while the younger load of x hits. RVWMO is selected
       and its switch ends, then the remote writer writes x and y, and only
       then does the L2 take the READ. Both loads were dispatched under TSO,
       so ``r0=1 r1=0`` is forbidden, which RVWMO alone would allow here.
       At least half of the rounds must probe x after the switch has ended,
       with the younger load performed and the older one not

Switch time
~~~~~~~~~~~

Every MODE write in these tests and in the reconfiguration tests below is
measured at the ports. The stores older than the switch are the committed
stores whose last dispatch was in the cycle of the write or earlier. A store
removed by a flush and dispatched again later is younger, as the rule for
flushes on the Interface page requires. The testbench finds the WRITE that
carried each store from the write log, which it matches with the committed
stores of each line as described under Reconfiguration tests, and takes that
WRITE's acknowledgement, since acknowledgements come in order. When equal
stores leave the match open, it keeps the earliest WRITE that may carry the
store and the first that certainly does, and the checks below use whichever
of the two makes a failure certain.

*d* is the latest of the write's cycle, the last such WRITE_ACK and the
last flush after the write that removes a store dispatched in the write's
cycle or earlier (wrong-path stores included), as the Interface page
states. STATUS is read every other cycle until it shows the new TSO and SSBD
values with SWITCHING clear. The test fails when a read after the write
shows the new values in the cycle of the last such WRITE_ACK or earlier,
when a read in cycle *d* + 32 or later has not shown the end, and when a
read between the write and the end shows the old values without SWITCHING.
The figure printed for each switch is the first read that shows the end,
minus *d*, with the flush that moved the point when there was one.

Reconfiguration tests
---------------------

The bank fence tests are in ``dv/tb/reconf_tests.py``. Every fence is
checked at the ports: the BANKS write must be accepted without error,
``issue_ready_o`` must be low in every cycle from the one after the write
to the last STATUS read that shows FENCING, STATUS bits 11:8 must show the
new active banks (0x3 for variant A, 0x5 for variant B, 0xF for the full
map) and BANKS must read back the value written. From the write on, the
core offers new µops on the ports of the new map (VA[6] in the fenced map).
A µop already offered on port 2 or 3 stays offered, because a valid/ready
sender may not withdraw it. Load values, faults and the final memory are
compared with the reference model as in every test, and the L2 write log
is matched with the committed stores: every WRITE of a line must carry the
merged bytes of the next run of that line's stores in program order, and
every store must be carried exactly once. The bytes that a store writes in
one line count as one item, so a store that crosses a granule inside a line
must leave in one WRITE, and a store that crosses a line is an item of each
of its two lines.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass condition
   * - fence_with_fill_in_flight
     - 1,600 random accesses to 48 lines. Six times, the L2 holds back the
       next FILLs, BANKS is written while one is held, and the FILLs are
       released 20 to 60 cycles later. FENCING must stay set until the last
       held FILL has been taken
   * - fence_time
     - Eight bursts of loads to 48 fresh lines with stores and loads of
       some of them, against a 20-cycle L2 that accepts a request every
       cycle. Each burst fences in the other direction once 16 READs are
       outstanding at the L2. Prints the worst fence time in each
       direction and fails above 3,000 cycles or without a fence in each
       direction with all 16 MSHRs busy
   * - fence_write_refused
     - Four fences during bursts of misses. Before each, a write of the map
       in force must be answered without error and leave FENCING clear.
       During each, a second BANKS write while FENCING is set must be
       refused with ``error`` = 1 and leave BANKS and the map as the first
       write set them
   * - fence_under_traffic
     - 2,500 random accesses to 40 lines with a remote agent writing bytes
       the hart never touches, while MODE and BANKS are written at random
       points. Needs a fence in each direction
   * - switch_while_pending
     - Eight pairs of MODE writes during a 2,000-access stream. The L2
       holds every WRITE_ACK from before the first write of a pair until
       after the second, so the first switch is still pending when the
       second write moves the point. STATUS must show SWITCHING from the
       first write until the second switch ends, must never show the end
       of the first, and the second is timed as above

The Spike programs list and misaligned also run with MODE writes at random
points (``spike_<program>_switching`` in
``dv/tb/spike_tests.py``) and with MODE and BANKS writes
(``spike_<program>_fencing``). Every load must return Spike's value and the
final memory must match Spike's.

The fence time is measured from the cycle in which the BANKS write is
accepted to the first STATUS read that shows FENCING clear. A test fails
when a STATUS read in cycle *t* + 3,000 or later still shows FENCING.

.. list-table:: Reconfiguration tests that fail on this release
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - fence_under_traffic
     - The probe handshake assertion ``a_probe_stable`` of ``csl_l2_port``
       fires in the last cycle of a fence to the two-bank map while probes
       arrive. The test's own checks pass

The cover points ``top.litmus.<shape>.<mode>`` have one bin for each outcome
that the model allows for that shape and mode, except those left out under
Cover points, and ``top.litmus.hart_thread`` one bin for each thread of each
shape. ``top.switch.event`` records
switches to TSO and to RVWMO, SSBD on and off, a switch with stores still
pending, a switch in the fenced map, a MODE write while a switch is
pending, a switch whose point a flush moved back, a probe that
invalidates a performed, unretired load during a switch to TSO, and a probe
of a load dispatched under TSO after a switch to RVWMO has ended. ``top.fence.event``
records fences to two and to four banks, a fence written with a READ in
flight and with 16 READs in flight, a µop offered at the fence, a FILL and
a probe taken during a fence, a fence written while a switch is pending,
and a second BANKS write during a fence, refused.

Coverage tests
--------------

The tests in ``dv/tb/cover_tests.py`` reach the bins that the other tests
leave open. The litmus runs use the machinery of the litmus tests above,
with the same checks. The other tests run rounds of one litmus instance
each and order the hart's accesses against the other harts' steps by
holding the L2 request channel (``l2_req_ready_i`` low) or the hart's
issue. They judge every round's
outcome with the litmus model and fail on a forbidden outcome. A
relaxed-outcome test also fails when fewer than half of its rounds give the
relaxed outcome.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - mp_fences_tso, lb_fences_tso, two_plus_two_w_fences_tso
     - 64 instances of the fenced shape under TSO, the hart on either thread
   * - iriw_fences_tso
     - 240 instances of fenced IRIW under TSO, the hart on any of the four
       threads
   * - litmus_other_threads
     - 96 instances under RVWMO with the hart on the threads that the
       litmus tests never give it: the second side of SB, LB, 2+2W and
       fenced SB, the second writer and reader of IRIW, and the writer of
       CoRR with two writes
   * - mp_relaxed_rvwmo
     - Eight rounds of the MP reader ``r0=y; r1=x``. The line of x is warm
       and the READ of y is held, so the younger load of x performs first.
       The remote writer then writes x and y, and the READ is taken.
       Needs ``r0=1 r1=0``, which RVWMO allows
   * - iriw_relaxed_rvwmo
     - Eight rounds of IRIW with the hart as the reader ``r0=x; r1=y``. The
       line of y is warm and the READ of x is held, so the load of y
       performs first. One remote hart writes y, another reads y and x, a
       third writes x, and the READ is taken. Needs
       ``r0=1 r1=0 r2=1 r3=0``
   * - two_plus_two_w_relaxed_rvwmo
     - Eight rounds of 2+2W with the hart writing ``x=1; y=2`` after a store
       to another word of the line of y, so that the store of y merges into
       the older drain entry of its line and leaves first. The L2 takes no
       request after the WRITE of that line until the remote hart has
       written ``y=1; x=2``. Needs final ``x=1 y=1``
   * - iriw_orders_rvwmo, iriw_orders_tso
     - IRIW and fenced IRIW with the hart as the writer of x. For each of
       the 15 sequentially consistent outcomes, the other harts' steps that
       come before the hart's write in an order giving that outcome run
       while the L2 holds its requests, after the hart's store has
       committed. The L2 then takes the WRITE of x, and the other steps
       follow. Needs every one of the 15 outcomes of both shapes
   * - misaligned_atomics
     - 48 misaligned LR, SC and AMOs of both sizes, each after an aligned
       store to its word and before an aligned load of it. Every atomic
       must trap with the reference model's cause, and the loads and the
       final memory must match the model
   * - sequential_orders_rvwmo, sequential_orders_tso
     - One round for each sequentially consistent outcome of CoRR with two
       writes, the hart as the reader, and of SB under RVWMO or
       SB+amo.aq.rl under TSO, the hart on the first thread (9 rounds).
       The hart's lines are warmed, and its accesses then issue one at a
       time in the order that gives the outcome, each once the step before
       it has ended: a load or AMO when it retires, a store when STATUS
       shows it acknowledged, and the other hart's steps when the L2 has
       performed them. Needs every planned outcome. Under RVWMO, two more
       SB+amo rounds issue the load of y and let it return data while the
       AMO is held, write y and read x at the L2, and then issue the AMO.
       The probe must squash the load, so ``r0=1`` is needed

Pair tests
----------

The tests in ``dv/tb/pair_tests.py`` run in variant B only, because variant
A has no pairs. Each issues two loads of one address on both ports of a pair
in the same cycle and compares their cycle-4 returns, which must agree
because both banks hold the same lines.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - pair_replacement
     - A cold line misses in both banks and then hits in both. Four more
       lines of the same set miss in both. A sweep over the five lines must
       give the same result in both banks for every line, and at least one
       line must miss in both
   * - pair_issued_stores
     - Twelve stores to lines that are not cached are pair-issued, and each
       is read by a load on each port of its pair one or more cycles later.
       Every load must return the store's bytes in cycle 4 without a
       redispatch, which only an STB1 entry in its own bank allows
   * - pair_store_alone
     - Eight stores are offered with ``pair_issue`` set on the lower port of
       their pair only. A load on that port must forward in cycle 4, and a
       load on the upper port must not take the store's bytes from STB1
   * - pair_probe
     - A line cached in both banks is written by another agent. Exactly one
       probe is sent and acknowledged, and loads on both ports then miss and
       return the new bytes
   * - pair_sustained_loads
     - Loads of cached lines, two a pair in every group of four, issued four
       a cycle. The rate over the middle half of the stream is printed
   * - pair_replays
     - Thirty-two loads of eight cold lines of pair 0 are issued on port 0
       only. They miss and replay after the fills, and their later returns
       must come on both ports of pair 0 and on no port of pair 1
   * - pair_store_tlb_miss
     - Eight pair-issued stores, each to a page that the DTLB has not seen,
       under Sv48 with a walker delay of 10 to 20 cycles. Each store must
       walk and replay. Once it has completed, and while it is held from
       commit, a load on each port of its pair reads its bytes from a line
       that is not cached. Both loads must return the store's value in
       cycle 4 without a redispatch, which only an STB1 entry in their own
       bank allows, so the replay must have written both STB1s
   * - pair_late_upper_half
     - Twenty-four loads at odd LQ indices wait for the FILL of one line of
       pair 0. A store of 4 bytes at line offset 0x25 of a cached line is
       offered on ports 0 and 1 at swept distances from that FILL, and a
       round counts when a woken load takes bank 1's slot in the store's
       cycle 3, seen as a replay return on port 1 in its cycle 5. An 8-byte
       load of granule 0x28 on port 1 must then return data in cycle 4 and
       never be named in a redispatch request. When the SQ id of a store of
       a counted round comes round again, wrap bit included, a byte store of
       0x5a with ``nfs`` set takes it on port 2, and a younger byte load on
       port 1 must return 0x5a
   * - pair_tlb_miss_stream
     - 6,000 loads and stores under Sv48 over 96 pages, one to four
       accesses to a page at a time, nearly all in pair 0, half of the
       stores split, half of the µops issued on the ports of the other pair
       and a walker delay of 20 to 60 cycles. Values and the write log are
       checked against the model, and no assertion of the design may fire
   * - pair_late_copy
     - Two rounds of eight 4-byte stores at line offset 0x25 of cached lines
       of pair 0, pair-issued one every other cycle from the FILL of a cold
       line on, the rounds in cycles of opposite parity. Younger loads of the
       cold line, issued first, wait for the FILL at odd LQ indices, so that
       their wake-ups hold the upper bank's slots while the stores complete
       and commit. Once every store has been committed for 60 cycles, a load
       of granule 0x28 of each stored line on the upper port must hit in
       cycle 4 without a redispatch, because no store is left in STB2

The slot arbiter of one bank has a testbench of its own in
``dv/unit/arb``. It drives every source of ``csl_dbank_arb`` at random,
holds each request until it is granted, and checks the slot rules and the
replay bound of the Design page. An LQ or STB2 offer may lose at most four
slots to sources outside *n*, a run of LQ offers at most four with the STB2
replays counted in *n*, and a run of STB2 offers at most four for each
offer in it. The testbench fails when no aged STB2 replay takes its turn
inside a run of LQ offers. It runs four phases of 5,000 cycles: a reroute
stream, a mix of every source, fills followed by probes of their lines, and
write-buffer pressure.

The slot arbiters of a pair also have a testbench of their own in
``dv/unit/arb_pair``. It connects two ``csl_dbank_arb`` instances as the
banks of a pair connect them, offers fills and probes to both, and offers
STB2 replays either as a pair on both ports or to one bank each, beside
random issue, woken loads, write-buffer updates, reroutes and LQ replays of
each bank. Every fill, probe and pair replay must be granted in both banks
in the same slot, and a pair replay may lose at most five slots in which
neither bank serves a fill, woken load, probe or forced write-buffer update.
It runs four phases of 5,000 cycles: a reroute stream, idle write-buffer
updates, a mix of every source, and write-buffer pressure.

Directed tests
--------------

The directed tests in ``dv/tb/directed_tests.py`` build the cases of the
design review and the counterexamples of the protocol models at the ports.
Each gates the issue of chosen µops on events at the L2 or the walker, and
takes every expected value from the reference model. Where another agent
writes bytes that the hart also uses, the test orders that write at the L2
after the hart's older WRITEs and before its younger loads issue, and the
reference model applies the write at that point of the program.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - Test
     - Stimulus and check
     - Result
   * - wb_fill_same_set
     - 700 loads and stores to seven lines of one set of bank 2, with fill
       jitter. Counts fills that arrive within three cycles after a store
       to the set commits, and needs 10 of them
     - Passes (18 such fills)
   * - miss_remote_write
     - Design-review case 4. A committed store, a miss on its line, and a
       remote write to the store's bytes while the L2 holds every request
       between the drain's WRITE and the READ. Later loads must return the
       remote value
     - Passes
   * - reroute_one_bank
     - Design-review case 9. 400 loads of warm lines, each issued on a wrong
       port, three quarters of them into bank 2. The first data must come
       no later than 4 + (``reroute_depth`` − 1) + 2 cycles after issue (4 to
       E2, a full queue ahead, 2 to the port), 11 in variant A and 8 in
       variant B, the reroute counter must count every load, and at least
       one cycle must issue on three or more ports
     - Passes (5 to 7 cycles in variant A, 5 in variant B)
   * - sfence_stale_walk
     - Second-review case 5. The walker reads the old page table, an
       SFENCE.VMA of the page is accepted before its answer, and the table
       is changed. The load must walk again, and every access must use the
       new page
     - Passes
   * - m1_short_link_reset
     - A WRITE accepted and not acknowledged, a one-cycle reset, and an L2
       that notices the reset 30 cycles late and offers the old WRITE_ACK
       meanwhile. No response may be taken while ``link_active_o`` is low
     - Passes
   * - m2_fill_in_probe_window
     - A READ held on the port until a remote write's PROBE, then a FILL
       before the acknowledgement. Needs a second PROBE after the FILL, and
       later loads must return the remote value
     - Passes
   * - m3_alias_read
     - A store committed while the READ through alias A0 is outstanding and
       written by the drain before that FILL, a READ through A1 while bank 2
       is kept busy, and a load of the store's bytes through A0, which must
       return them
     - Passes
   * - m6_probe_over_write_buffer
     - A committed store held in the write buffer by a busy bank, its WRITE,
       a remote write of the same bytes, and a younger load of them, which
       must return the remote value
     - Passes
   * - m7_writes_behind_read
     - A READ held on the port while two stores to its line commit and
       their WRITE queues behind it. The last load must return the stores'
       bytes
     - Passes

The tests in ``dv/tb/timing_tests.py`` cover the write-out stage and the
dispatch timing of STB2. They read a few signals inside the design to show
that the case was reached, and take every expected value from the reference
model and every identifier from the core model.
Readiness tests
---------------

The tests in ``dv/tb/readiness_tests.py`` cover issue readiness, the bank
slots under flushes and bank fences, and the commit path toward the write
buffers and the drain. In every cycle they hold each input at zero for a
moment once the inputs have settled, and fail if ``issue_ready_o``,
``sfence_ready_o`` or ``reg_req_ready_o`` changes, because each must come
from registered state alone. They also fail when only one half of a
pair-issued store is accepted. Expected values come from the reference
model and the write log is matched against the committed stores.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - Test
     - Stimulus and check
     - Result
   * - reroute_full_rate
     - 480 loads of warm lines of bank 2 (pair 1 in variant B), four a cycle
       on ports 0 to 3, then 360 loads and stores of the same lines. The
       counters must show every load once, every reroute and no miss, no
       redispatch may be requested for the loads, and every store part must
       be counted once, a pair-issued store included
     - Passes on both variants
   * - reroute_bound
     - The loads of reroute_full_rate. A load on its bank's port must
       return data in cycle 4, and a rerouted load must return data by cycle
       6 + *d* - 1 and complete by cycle 8 + *d* - 1, which is the reroute
       bound with *q* at most *d* - 1 for a queue of depth *d* (6 in variant
       A, 3 in B) and no other source in the bank (*h* = 0)
     - Fails on both variants (known issue, a rerouted load returns data up
       to 15 cycles after issue on A and 9 on B)
   * - reroute_under_backpressure
     - 700 loads and stores of 40 lines of one bank, issued on every port,
       with misses, evictions, remote writes and redispatches. At least 10
       fills, 10 probes and 100 offers held by readiness are needed
     - Passes on both variants
   * - readiness_return_rate
     - A conflict-free load stream at four a cycle, with a remote write to a
       line outside the stream every 5 to 10 cycles. From each cycle in
       which readiness returns on all ports until it is next withheld, four
       loads must issue a cycle, and no port may withhold readiness more
       times than its bank is probed. In variant B both ports of a pair must
       show the same readiness in every cycle
     - Passes
   * - flush_offsets_with_fence
     - 900 loads and stores of 32 lines, four in ten issued on another
       bank's port, with a flush every 6 to 10 cycles that removes µops
       issued 0 to 7 cycles earlier, and eight bank fences, each followed by
       a flush 1 to 8 cycles after the BANKS write. No load return or
       completion may name a removed µop, no removed store may reach the L2,
       and each fence must end within 3,000 cycles
     - Passes
   * - commit_path_visibility
     - Eight segments of eight stores to one line and eight to other
       lines, each followed by loads of their bytes, half of them held until
       0 to 5 cycles after the store commits, with remote writes to the
       same lines. Four switches between RVWMO and TSO are written with
       stores in flight, and STATUS is read every other cycle. Every store must reach the
       L2 once and in program order per line, stores dispatched under TSO in
       program order, and no store across a switch point. The switch must
       end within 32 cycles of the last older WRITE_ACK, and a STATUS read
       that shows the stores drained must follow the WRITE_ACK of every
       committed store
     - Passes

Release tests
-------------

The tests in ``dv/tb/release_tests.py`` build the cases of the faults that
were mended for this release. They run on both variants and take every
expected value from the reference model, with each remote write applied at
the point of the program where the test performs it.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - Test
     - Stimulus and check
     - Result
   * - wb_credit_near_full
     - Twelve rounds of sixteen 8-byte stores to distinct lines of bank 1,
       committed back to back, each round followed by loads of the stores'
       bytes. At least 20 cycles must see a committed store at the STB2
       head wait for write-buffer credit, and every load must return the
       model's value
     - Passes
   * - dispatch_near_full
     - Blocks that each start with a load missing with a 300-cycle L2, then
       fill STB2 (store blocks) or the LQ (load blocks) with groups of four
       dispatched every cycle. No accepted group may bring the uncommitted
       stores above 112 or the uncommitted loads above 160, at least 8
       groups must come within 8 entries of each limit, and at least 4 of
       those back to back
     - Passes
   * - probe_meets_fill_write
     - A load through alias 1 misses, and a store to its line commits while
       the READ is outstanding. The L2 holds the FILL until then and sends a
       remote write's PROBE of alias 0 right behind it, so the PROBE reaches
       the bank in the fill's write cycle while the released write-buffer
       update runs. The store goes through alias 1 on one line and through
       alias 0 on the other. Every load through either alias must return the
       model's bytes
     - Passes on both variants
   * - alias_progress
     - 1,600 accesses to six lines through two aliases, every 25th load held
       at issue for 150 to 300 cycles. Each load completion must come within
       the replay bound after the latest FILL, PROBE, walk answer or store
       commit before it, with *n* counted from the fills, probes, store
       commits and load accesses that the ports show in between
     - Passes on both variants (closest completion 15 cycles against a bound
       of 17 on variant A, 13 against 16 on variant B)
   * - woken_load_before_probe
     - One load of each of two lines misses. The L2 sends a remote write's
       PROBE of the same alias right behind the FILL. The woken load must
       read the line before the probe, so it returns the value from before
       the remote write and the line is read once. The two woken loads have
       LQ ids of both parities
     - Passes on both variants

Replay tests
------------

The tests in ``dv/tb/replay_tests.py`` hold the LQ and STB2 replays and the
completion path to the Interface and Design pages. A port monitor samples
ahead of the core model and fails a return or completion that names a load
removed by an earlier flush, a return before cycle 4 of the load's issue or
after the load's completion, and a passed completion before cycle 6. In
variant B it also fails a replay return of a load that was not rerouted on
any port but the one that its pair and LQ index parity give. Completions
are held to the replay bound from the latest FILL, PROBE, walk answer or
store commit, with *n* counted from the fills, probes, commits and returns
on the ports of the load's bank, and five cycles added for each flush or
halted load. A second monitor keeps the returns, completions and requests of
every load by dispatch, and fails a cycle in which two non-cancelled returns
name one LQ id, and a request that names no µop in flight or carries other
identifiers than the µop it names.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - Test
     - Stimulus and check
     - Result
   * - flush_between_pick_and_offer
     - 800 loads of one bank, three cold lines a round, and wrong-path
       blocks that miss in the same bank. A flush lands at every offset from
       1 to 20 cycles after a FILL, from the woken load, a younger load of
       its line or the next µop
     - Passes on both variants
   * - halted_replays
     - Under Sv48, split loads whose first part is unmapped while the
       second misses, loads of lines whose FILL carries the error flag,
       stores with ``nfs`` set and loads of their bytes, and remote writes
       to the lines in use. Causes, ``tval`` and values must match the model
     - Passes on both variants
   * - fence_with_waiting_replays
     - Eight bank fences, each written while stores and loads wait for
       walks and READs are out. Each fence must end within 3,000 cycles,
       and the write log and values must match the model
     - Passes on both variants
   * - woken_ahead_of_older_replays
     - After 140 retired loads, so that the LQ ids wrap, sixteen loads hold
       every MSHR, twenty loads are refused and wait, and sixteen younger
       loads merge into the first sixteen. The FILLs come six cycles apart.
       Each woken load must complete within the bound from its FILL with
       *n* counting only fills and woken loads, and the older of two loads
       woken by one fill returns first
     - Passes on both variants
   * - store_replay_forwarding
     - Eight groups of ten stores to two pages the DTLB has not seen, three
       of them with ``nfs`` set, and a flush from the eighth store at a swept
       offset from the walk answer. Stores of another bank put the SQ id
       wrap inside two of the groups. Every store completion is held to the
       store replay bound, the stores that waited for one walk must complete
       oldest first in each bank, and loads on every port of the bank or pair,
       issued after the stores completed, must take the bytes of a store
       without ``nfs`` from STB1 in cycle 4
     - Passes on both variants
   * - completion_flush_wrap
     - 1,300 operations and wrong-path blocks that wrap the LQ ids at least
       four times, with loads that take an access fault, and a flush after
       about one load issue in five, 5 to 8 cycles after the issue, from the
       load, the µop before it or the one after it. At least ten flushes must remove a hit in the cycle of its
       check answer, and at least five must meet a completion they keep
     - Passes on both variants
   * - split_fault_tval
     - Split loads whose second part is unmapped or reads a line whose
       FILL carries the error flag must report that part's first byte
     - Passes on both variants
   * - miss_check_request
     - A load of a granule that a store it must not take covers: a younger
       store issued on the load's bank (both ports of its pair in variant B)
       one cycle before the load, or an older store that 16 later stores of
       the bank have replaced in STB1. Four rounds of each, with the load's
       line cached and not cached. The first request naming the load must
       carry ``skip_stb1`` = 1 and come in its cycle 7, or later only while
       a request for another load is presented
     - Passes on both variants
   * - split_check_walk_fault
     - Under Sv48, a split load whose first part lies on a page without a
       valid leaf, while its second part takes the bytes of a younger store
       from STB1 and fails its check. The store is issued on the same bank
       one cycle before the load, and the core holds ``redispatch_ready_i``
       low for 24 cycles after the load's issue. The walker answers 1 to 4
       cycles after it accepts the walk, and in two rounds a younger load of
       the page starts the walk earlier, so the answers fall in cycles 4 to
       9 after the issue, around the check answer in cycle 7. Six rounds end
       the walk with a page fault and six with an access fault. Until its
       flush the load must either be named in a request with ``skip_stb1`` =
       1 from cycle 8 or complete with the model's fault, never both, and
       it must end with the model's cause and ``tval``. For each fault, some
       walk must answer in cycle 7
     - Passes on both variants
   * - split_check_walk_fault_second
     - Rounds of the same kind with the parts swapped. The second part lies
       on the unmapped page and the first part takes the younger store's
       bytes, so the check answers in cycle 6 and the request comes from
       cycle 7. The second part reaches its bank a cycle after the first, so
       its own walk answers too late to meet the check. In five rounds of
       each six a younger load of the page therefore starts the walk, and
       the answers fall in cycles 4 to 8
     - Passes on both variants
   * - result_fanout
     - Under Sv48, 1,200 loads in groups of four, one a bank (two a pair
       in variant B), so that four slices report loads of four LQ entries in
       the same cycle, in runs of twelve cycles or more. Hits, new misses,
       misses that merge into an open MSHR, walks of fresh pages and page and
       access faults are mixed, with bursts of new misses while all 16 MSHRs
       are busy. Values and faults must match the model, every load must
       complete once within the replay bound, and a whole load that returned
       data in cycle 4 must complete in cycle 6
     - Passes on both variants
   * - result_after_flush_reuse
     - 24 rounds of four wrong-path loads issued together on the four ports
       (hits, new misses, a merging miss, a walk, a fault, a split load and
       a load that fails its check on a younger store from STB1), flushed 1
       to 8 cycles after their issue. Four loads dispatched in the next
       cycle take the same LQ ids and issue at once, across the index wrap
       in some rounds. Each new load must complete once with the model's
       value, without an exception or a redispatch request, and in cycle 6
       when it returned data in cycle 4
     - Passes on both variants
   * - result_of_halted_load
     - A load whose part takes a younger store's bytes from STB1 and fails
       its check, while the other part of a split load hits behind younger
       loads of its bank or misses, or the load itself misses, with L2
       latencies of 1 to 40 cycles. The core holds ``redispatch_ready_i``
       low for 30 cycles. The load must not complete, and must be named in
       exactly one request with ``skip_stb1`` = 1, held from cycle 7 until
       it is taken (from cycle 8 when the failing part follows the first in
       its bank, and from cycle 7 to 11 when it was rerouted). Dispatched
       again, it must return the model's value
     - Passes on both variants
   * - split_parts_same_cycle
     - Split loads issued together so that their parts reach two banks in the
       same cycle (the other ports idle) or in adjacent cycles (whole loads
       on the other ports), loads that cross a granule inside a line, and a
       chain of four line-crossing loads, once and six cycles in a row. Each
       round runs plainly, with older stores to bytes of both parts and with
       cold second lines. Values must match the model and each load must
       complete once
     - Passes on both variants
   * - lq_wrap_pressure
     - 1,500 operations with hits, long misses, split loads, faults, stores
       and wrong-path blocks. The core commits only while 150 or more LQ
       entries are live and flushes from one of the 32 youngest µops about
       once in 30 cycles, so the LQ stays nearly full over seven or more laps
       of its ids. The L2 holds the FILLs of lines that only wrong-path loads
       read for 400 cycles, so that the ids of at least four flushed loads
       come round with the other wrap while their READ is outstanding. Values
       and faults must match the model, and a whole load that returned data
       in cycle 4 without a failed check must complete in cycle 6
     - Passes on both variants

Atomics, fences and the store/load race
---------------------------------------

The tests in ``dv/tb/atomic_tests.py`` drive LR, SC, AMO, FENCE and
FENCE.TSO through the ports as the Interface page specifies them, and two
programs in ``dv/tests/cases`` run them from Spike commit logs. Every
expected value comes from the reference model, which executes them in
program order:

* An LR returns its word sign-extended from its size and sets the
  reservation on its 64-byte line. Another LR moves the reservation.
* An SC returns 0 and writes its bytes when the reservation names its line,
  and 1 otherwise, and clears the reservation either way. A store of this
  hart does not clear it. A test that makes another agent clear it between
  the LR and the SC marks the SC, and the model then expects 1.
* An AMO returns the old word sign-extended and writes the result of its
  operation. An AMO to a line that the L2 answers with ``error`` faults with
  cause 7 and changes nothing.
* A misaligned LR faults with cause 4 and a misaligned SC or AMO with cause
  6, with ``tval`` set to the address, before translation. An LR is checked
  with the permissions of a load, an SC or AMO with those of a store.

The core model dispatches these µops with their ``aq``, ``rl``,
``amo_op`` and fence sets, issues an LR as a load and an SC or AMO as a
store (half of them on whichever port is free), and gives ``go`` once the µop
is at the head of the ROB, after a random delay and while a test's filter
allows it. It keeps ``go`` up until the completion. A completion before
``go`` without an exception fails the test, and so does a redispatch that
names an AMO before its ``go``. At retire it compares the ``value`` of the
completion with the model, retires an LR or AMO with ``commit_i.loads`` and
an SC with ``commit_i.stores``, and gives the scoreboard the bytes of a
successful SC only. The L2 model performs an AMO when it accepts it, returns
the old word at its offset in AMO_RESP, forgets the L1 copy of the line, and
fails the test on a second AMO while one is outstanding, on an AMO while a
READ of its line waits for its FILL or a WRITE waits for its WRITE_ACK, and
on a READ or WRITE while an AMO waits for AMO_RESP. The bytes of an SC that
the model expects to succeed count as committed from its ``go``, because
its WRITE leaves before it completes.

The program tests and ``lr_sc_pairs`` hold every µop younger than an SC
until the SC completes, and the program tests drop wrong-path blocks between
an LR and its SC. A fill into the reserved set may make an SC fail, which
the Interface page allows, but the trace of a Spike program cannot follow
the retry that the program would then take.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - Test
     - Stimulus and check
     - Result
   * - amo_ops
     - 180 rounds of an AMO of every operation in both sizes with random
       ``aq`` and ``rl``, around loads and stores of the same word, with
       misaligned LR, SC and AMO, AMO errors on three lines and fences
     - Passes
   * - lr_sc_pairs
     - 160 LR/SC pairs, some broken by an LR of another line or an earlier
       SC, some with a store to the line in between, each followed by a load
     - Passes (``CSL_SEED`` unset and 1 to 3). The run without
       ``CSL_SEED`` flushes two LRs after their ``go`` to answer redispatch
       requests for failed checks
   * - sc_failure_no_write
     - 150 rounds of an SC without an LR, after an LR of another line, after
       a successful SC, after a later LR, and a successful SC. No WRITE may
       carry a byte of a failed SC, and the younger load returns the older
       value
     - Passes (90 failed SCs, 720 bytes never written)
   * - amo_after_miss
     - Design-review case 5. 60 rounds of an AMO, a younger miss on another
       word of its line whose READ is accepted before the AMO's ``go``, and
       loads of the AMO's word issued before or after the AMO completes.
       At least a third of the AMOs must meet an outstanding READ
     - Passes (60 of 60 AMOs met one)
   * - amo_younger_load_first
     - Second-review case 6. 80 rounds of a load that warms the line, an
       amoadd, and a younger load of the same word whose data comes before
       the AMO's ``go``. It must return the value after the AMO. At least
       half of the younger loads must have data before the ``go``
     - Passes (80 of 80 had data first, and all 80 were redispatched)
   * - probe_between_lr_and_sc
     - 90 LR/SC pairs. In a third of them another agent writes another word
       of the line after the LR completes, and the SC has its ``go`` only
       once the write is performed, so the SC must fail. In another third
       the line is warm and the write is performed after the LR has issued
       and before its ``go``, so the LR reads again and the SC must succeed.
       The LR redispatches are printed
     - Passes (30 of 30 LRs written to before their ``go`` were
       redispatched)
   * - lr_sc_across_mode_switch
     - 24 rounds of stores, an LR and an SC, with the ordering mode toggled
       while the LR waits for its ``go`` or between the LR and the SC. The
       SC must succeed. Each round runs as a phase of its own, so that no
       younger store is dispatched ahead of the switch
     - Passes (24 of 24 SCs succeed)
   * - sb_fences_delayed_acks_rvwmo, sb_fences_delayed_acks_tso
     - Design-review case 2. 90 SB instances with fence rw,rw against an L2
       that accepts 35% of requests, stalls for up to 150 cycles and holds
       every WRITE_ACK until it releases them in bursts. Every fence must
       complete after the WRITE_ACK of every older store
     - Pass. The both-zero outcome never appears. The three allowed
       outcomes were seen 13, 69 and 8 times under RVWMO and 7, 74 and 9
       times under TSO
   * - amo_litmus_rvwmo, amo_litmus_tso
     - 120 instances of MP with an amoswap.rl flag, MP read through an
       amoswap.aq, SB with a plain amoswap and with amoswap.aqrl, and an
       AMO against a remote write of its word. The hart runs the thread with
       the AMO. The other threads start up to 120 cycles after the
       instance's first op reaches the head of the ROB
     - Pass. The TSO run sees 2 to 4 outcomes of each shape
   * - amo_litmus_early_rvwmo
     - The stream of amo_litmus_rvwmo, with the other threads started up to
       300 cycles after the instance's first op is dispatched
     - Passes (``CSL_SEED`` 1 to 3)
   * - amo_after_squash_flush
     - 40 rounds of an AMO and a younger load of another line that has its
       data before the AMO's ``go``. Another agent then writes that line, so
       the probe squashes the load while the AMO is incomplete, and the AMO
       has its ``go`` after the write. The AMO and the load must return the
       model's values
     - Passes (40 of 40 loads squashed)
   * - amo_in_flight_flush
     - 48 rounds, each a phase of its own, of an amoadd or amoswap, a
       wrong-path load of another line behind it and a load of the AMO's
       line. The pages are warmed first, so no AMO misses the DTLB. The AMO
       issues only once the wrong-path load is dispatched, and the core
       flushes that load 1 or 2 cycles after the AMO's issue, so the flush
       carries the AMO's store boundary while the AMO is in E1 or E2. Every
       value must match the model and memory must match at the end. At
       least 24 AMOs must be in the slices at their flush, and each of them
       must be redispatched
     - Passes on variant A in the seed that ``make test`` gives it
       (48 of 48 AMOs in the slices at their flush, all 48 redispatched)
   * - m2_lr_sc_in_probe_window
     - Model counterexample M2 with an LR and SC. A load misses on X, and
       its READ is held on the request port until the other agent starts a
       write of X, so the FILL comes inside the probe window. The PROBE
       after the FILL is held until an LR of X, issued after the FILL and
       the first acknowledgement, has completed. The SC has its ``go`` after
       the second acknowledgement. The LR must complete between the FILL and
       the second acknowledgement, the remote write must follow both
       acknowledgements, the SC must fail without a WRITE, and the loads
       after it must return the remote value
     - Passes on variant A (PROBEs in cycles 19 and 43, FILL in 20,
       acknowledgements in 24 and 48, LR completed in 42, remote write in
       48, and the SC failed without a WRITE)
   * - m4_sc_holds_alias_probe
     - Model counterexample M4. An LR and SC of X through alias A0, then a
       younger load of X through A1 whose READ waits on the held request
       port while the SC has its ``go``. The READ is let in 16 cycles after
       the ``go``, the other agent then writes another word of X, and the
       L2 model lets the remote write's PROBE of A0 stand for the alias
       PROBE. The SC's WRITE is let in 40 cycles after the first PROBE. The
       L2 must accept the READ and then the WRITE, answer the READ with the
       PROBE of A0, the FILL and a PROBE of A1, and perform the remote write
       after the WRITE and both acknowledgements. Every PROBE taken before
       the WRITE must be acknowledged in the cycle the WRITE is accepted,
       and the SC must succeed
     - Passes on variant A (READ accepted in cycle 115, the SC's
       WRITE and the held acknowledgement in 157, remote write in 162)
   * - amo_go_pending_flush
     - 24 rounds of an amoadd or amoswap that is the first access to its
       page under Sv48, and a load of its word that waits until the AMO
       completes. The AMO is issued at the head, after its ``go`` or just
       before it, so it misses the DTLB while the unit holds the ``go``,
       and the flush that answers the redispatch removes its record. The
       AMO is dispatched again with the same record id and issued, and its
       second ``go`` comes 30 cycles after that issue. An AMO request or a
       completion before the second ``go`` fails the test, and at least 12
       AMOs must be flushed with their ``go`` held and no AMO request sent
     - Passes on both variants in both simulators (24 of 24 AMOs flushed
       with their ``go`` held, each redispatched once)
   * - amo_walk_fault
     - 24 rounds under Sv48 of an AMO (W or D) whose walk returns
       ``page_fault`` (an invalid leaf, or W without R) or ``access_fault``
       (a failed read of a level 0 or level 1 entry), issued at the head
       after its ``go`` or before it, with the ``go`` then held 80 cycles.
       Each must complete with cause 15 or 7 and ``tval`` its address within
       300 cycles of reaching the head, and before its ``go`` when issued
       first. No redispatch request may name it, and no AMO request or WRITE
       may leave
     - Passes on both variants
   * - lr_sc_walk_fault
     - The rounds of amo_walk_fault with an LR (cause 13 or 5) or an SC
       (cause 15 or 7) in place of the AMO
     - Passes on both variants (24 traps, 12 completions before the ``go``)
   * - store_load_race
     - 160 rounds of a store with ``nfs`` set on a port other than its
       bank's and a younger load of some of its bytes on the bank's port,
       issued in the same cycle or up to two cycles apart. Every load must
       return the store's value, and at least a fifth of the pairs must
       issue in the same cycle
     - Passes (``CSL_SEED`` 1: 44 pairs in the same cycle, ``CSL_SEED`` 2:
       53, every one of them redispatched by the store's search)
   * - ssbd_latency
     - Design-review case 10. 48 isolated loads of cached lines, and 48
       loads each behind a store whose address comes 10 cycles after the
       load issues, with SSBD off and then on. Fails when an isolated hit
       misses cycle 4, or when a load behind a store without an address
       returns in cycle 4 with SSBD on
     - Passes (see below)
   * - sc_write_backpressure
     - 22 rounds of an LR and a successful SC of line X whose WRITE the L2
       holds for 0 to 10 cycles, with loads of three other lines and four
       loads of X that issue in reverse program order so that their returns
       straddle the cycle W in which the WRITE is accepted. The loads of X
       that returned by W - 1 must be squashed, those that returned after W
       and the loads of other lines must not be
     - Passes on both variants (returns of X in W - 1 in 22 rounds and in
       W + 1 in 14). A load that returned in W was never named
   * - probe_and_sc_search_same_cycle
     - 24 rounds of a successful SC of X whose WRITE is accepted in the
       judge cycle of a PROBE of Y, or up to two cycles either side of it,
       with performed loads of X and of Y behind a held load. Both searches
       must squash the loads of their own line
     - Passes on both variants (11 of 24 rounds in the same cycle on A,
       10 on B). A load of X that returned in W was named in those rounds
       and in no other, so the SC searched one cycle later there
   * - probe_back_to_back
     - 20 rounds of PROBEs of three lines queued together, with performed
       loads of each line and of an unprobed line behind a load that is
       held at the issue port (every probe squashes the loads of its own
       line) or that misses with its FILL held (no probe squashes anything)
     - Passes on both variants. The LSU takes each PROBE in the cycle of
       the previous acknowledgement, so acknowledgements come 5 cycles
       apart (6 or 7 in 3 of 40 gaps), never 3
   * - withheld_ack_probe
     - 20 rounds of a PROBE of X taken while a successful SC of X waits 4 to
       30 cycles for its WRITE to be accepted, and a PROBE of Y behind it.
       No acknowledgement may come and the PROBE of Y may not be taken
       before the WRITE is accepted. The SC's search, the held probe and the
       probe of Y must squash the performed loads of their lines behind a
       held load, and no load in front of it
     - Passes on both variants. The held probe squashes the loads of X
       itself, so the SC's search still finds them in 3 of 20 rounds only.
       The held acknowledgement came in the cycle of the WRITE's acceptance
       in 19 rounds and one cycle later in the other
   * - probe_beside_pending_sc
     - 18 rounds of a PROBE judged up to six cycles before the WRITE of a
       successful SC is accepted or two cycles after, of another line or of
       the SC's own line, with performed loads of the probed line younger
       than the SC and no open load in front of them. With ``aq`` on the SC
       they must be squashed while it is incomplete, and without it only
       by the SC's own search
     - Fails on both variants (known failure). The SC without ``aq``
       holds the probe's search like an acquire
   * - no_search_no_squash
     - Five stretches of 200 loads and stores, each after one SC or PROBE of
       a line P made while nothing is in flight, with loads of P performed
       behind missing or held loads and the L2 taking about half of the
       requests. No redispatch request may appear
     - Passes on both variants
   * - spike_amo, spike_lrsc (``spike_tests``)
     - ``amo.S`` runs every AMO operation in both sizes with ordering bits
       and fences, ``lrsc.S`` runs LR/SC increment and compare-and-swap
       loops and a spin lock. Every LR and AMO value and every SC result
       must match Spike, and so must the final memory
     - Pass

The squash tests compute the loads that each search must squash from the
rules under Probes and squashes on the Interface page, using the cycles of
the returns, completions, commits and flushes seen at the ports, the
probe's acknowledgement and the WRITE's acceptance. A load whose status the
ports leave open, such as one that returned in the cycle W, may be named or
not. The oldest load that a search must squash must be named from two
cycles after the judge cycle, unless the flush of an older request removes
it first, and a request naming any other load fails the test.

``probe_beside_pending_sc`` is listed under ``KNOWN_FAILURES`` of
``dv/tb/atomic_tests.py``. No other test of the module is listed there.

The load-to-use latency with SSBD off and on, measured by ``ssbd_latency``
(``make test``) from issue acceptance to the first return that is not
cancelled, is the same with ``CSL_SEED`` 1 and 3:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Loads
     - SSBD off
     - SSBD on
   * - Isolated hits
     - 4 cycles (48 of 48)
     - 4 cycles (48 of 48)
   * - Hits behind a store whose address is not known
     - 4 cycles (48 of 48)
     - 23 cycles (48 of 48)

The core model's handling of these µops is checked without the design by
``dv/tb/test_atomics_selfcheck.py``. It runs random programs of loads,
stores, LR, SC, AMO and fences against the behavioural LSU with the atomics
added, and checks that the testbench catches an AMO that returns a wrong old
value and an SC that always succeeds. The litmus model's AMO shapes are
checked in ``dv/model/test_litmus.py`` against the RVWMO verdicts for
acquire and release AMOs, atomicity, and the TSO store-buffer machine, in
which an AMO waits for the buffer to drain.

The cover point ``top.atomic.outcome`` has a bin for an LR, a successful and
a failed SC, each AMO operation in each size, ``aq``, ``rl`` and both, each
misaligned kind, an AMO error, a redispatched LR or AMO, FENCE, FENCE.TSO,
a probe between LR and SC, and LR/SC across a mode switch. The points
``top.litmus.<shape>.<mode>`` of the AMO shapes have a bin for each outcome
the model allows, except the one left out under Cover points.

Atomics smoke tests
-------------------

The tests in ``dv/tb/amo_smoke_tests.py`` replace the stream core with a
small in-order core. It dispatches one µop a cycle, issues each when the
test allows, gives ``go`` to the atomic µop at the head, commits in order,
traps on exceptions and answers every redispatch request with a flush. An
SC or AMO is issued on a random free port. The expected values come from a
program-order model of LR, SC and AMO, and the bytes the program touched are
compared with L2 memory at the end.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - amo_each_op
     - Every AMO operation on words and doublewords, with and without
       ``aq`` and ``rl``, each followed by a load of its address, then a
       fence and loads of every address. Checks every old value and that 18
       AMOs reached the L2
   * - lr_sc_pairs
     - LR and SC pairs that succeed, an SC without a reservation, an SC
       after the reservation moved to another LR, an SC to another line, and
       a misaligned LR, SC and AMO, which must trap
   * - amo_younger_loads
     - Younger loads of an AMO's line issued before the AMO, once long
       enough before it that they have performed and once with their READ
       still outstanding. The loads must return the value after the AMO,
       and at least one must be squashed
   * - sc_after_remote_write
     - A remote write to the reserved line between LR and SC, which must
       make the SC fail and leave memory without its bytes
   * - lr_probe_before_go
     - An LR that reads while an older load is held back, then loses its
       line to a remote write before ``go``. It must be redispatched and the
       following SC must succeed
   * - sc_holds_probe_ack
     - The L2 holds requests after the SC's ``go``, and a remote write then
       probes the SC's line. The probe must be acknowledged only after the
       L2 takes the SC's WRITE

Corner cases
------------

The corner cases that the requirements name are listed below with the
cover point that records them.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Corner case
     - Status
   * - A load assembled from two stores and cache bytes
     - Reached by load_from_two_stores_and_cache, bin
       ``two_stores_and_memory`` of top.load.sources. With the stores in
       STB1 and data in cycle 4, load_from_two_stores_in_stb1, bin
       ``two_stores_and_cache_in_cycle4`` of top.forward.case
   * - STB1 overwriting the very store a load needs
     - stb1_overwritten_store, bins ``store_left_stb1`` and
       ``store_left_stb1_retried`` of top.forward.case
   * - A bank reroute during an STB1 purge
     - reroute_during_stb1_purge, bins ``reroute_at_wrong_path_flush`` and
       ``reroute_at_redispatch_flush`` of top.forward.case
   * - An invalidation hitting a performed, unretired load during a switch
       to TSO
     - tso_switch_invalidation, bin ``invalidation_during_switch_to_tso``
       of top.switch.event
   * - A bank fence with a fill in flight
     - fence_with_fill_in_flight, bin ``fill_in_flight`` of
       top.fence.event
   * - LR/SC across a mode switch
     - Reached by lr_sc_across_mode_switch (24 switches, every SC
       succeeds), bin ``lr_sc_across_mode_switch`` of top.atomic.outcome

Running
-------

Run the top-level tests under Verilator with::

   python3 -m pytest dv/tb -q

The Verilator model of each variant is built once, in
``build/tb/verilator_cov_a`` and ``build/tb/verilator_cov_b``, and each test
runs in its own simulation. A test that applies to both variants runs on the
one that ``dv/tb/suites.py`` picks for it, unless it measures a figure of
each variant, samples cover points or builds the case of a mended fault. Set
``CSL_ALL_VARIANTS=1`` to run every test on both variants, as ``make
regress`` does, and ``CSL_VARIANTS=b`` to run variant B alone.
In variant B the core model issues a load on either port of its pair and
pair-issues every store that is not predicted not to forward.
Each test's log is in ``build/tb/run``. Two environment variables help you
diagnose a failure: ``CSL_RAND_RESET=0`` starts the model from zero state
instead of random state, and ``CSL_COMMIT_DELAY=N`` makes the core wait *N*
cycles after a completion before it commits the µop. The command for the simulator is in
the tools folder (see its README). The Python models have their own tests,
which ``python3 -m pytest dv/model dv/tb/test_selfcheck.py -q`` runs in a few
seconds. The self-tests run the whole testbench against a behavioural LSU
written for that purpose, and also check that the testbench catches a
missing forward, a lost store and two writes sent out of order.

Unit testbenches of STB2 and the atomics unit
---------------------------------------------

STB2 and the atomics unit have SystemVerilog testbenches of their own in
``dv/unit/stb2`` and ``dv/unit/amo``. Each drives every input of its unit
from stimulus, and a reference model predicts every output cycle by cycle
from the Unit boundaries, Design and Interface pages alone. Neither model
reads the RTL or its internal signals. You run one seed with::

   VERILATOR_JOBS=2 dv/unit/run_unit.sh stb2 1

or in the four-state simulator with ``tools/sim_unit.sh stb2 1``. ``make
test`` runs seeds 1 and 2 of both. A run ends with ``TEST PASSED`` and the
model's counts, and a mismatch prints the check, the cycle and both values.

STB2
~~~~

The STB2 testbench runs four instances side by side, ``CslCfgA`` (112
entries, four banks), ``CslCfgA`` under the fenced two-bank map, ``CslCfgA``
with the map changed after some holds and ``CslCfgFormal`` (8 entries, two
banks), so the small one wraps its
identifiers and fills up every few cycles. The stimulus plays the
core (dispatch, commit, flush), the slices (stores and loads in E3 with
DTLB hits, misses and faults, STB1 bytes from the right store, a wrong one
or none), the walker, the drain and the write buffers, and it returns each
granted replay to E3 two cycles later. It plays the atomics unit too. An SC
is issued with ``nfs`` set and never supplies STB1 bytes, and its outcome
comes once it is at the commit point with every older store gone and before
its commit. Replay offers are held for up to 24 cycles at a time, as in a
bank fence. In the third instance the map changes, with even odds, in the
cycle after a hold ends when no replay is offered, as it does after the
clear cycle of a fence. The top level passes a dispatch group
on only when every unit is ready, so the testbench does the same. LQ ids are
drawn from a window less than the LQ depth wide, so every pair in flight
has a defined order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - The model expects
   * - ``dispatch_ready``, ``dispatch_id``
     - Ready from the fourth cycle after reset whenever four or more entries
       are free, never a group with more stores than free entries, and the
       next SQ id for each slot. An entry is free from the second cycle
       after its last part leaves, or from the cycle after a flush removes
       it.
   * - ``release``
     - A release in the cycle after C1 for every load that translated
       without a fault. For a load that hit and is not split, the value of
       the Data release rule with and without SSBD.
   * - ``check_result``, ``check_flush``
     - Pass, wait (with the youngest store to wait on) or fail three cycles
       after C1, by the byte rule of the Load check. A check sees the stores
       whose address was written before its C1 cycle and that its write
       buffer had not taken before its E2 cycle. The write buffer takes a
       part in the cycle after it leaves STB2. A store in E3 together with the load may or may
       not be seen, and both results are accepted. A flush in C1 to C3
       removes the result, and a result in the flush cycle itself is not
       judged.
   * - ``completion``
     - Exactly once, three cycles after the last part translated, on any
       slot, with the cause and ``tval`` of the first faulting part and a
       value of 0. A store whose walk ends in a fault completes within 64
       cycles, because the specification gives no bound there.
   * - ``replay``, ``replay_offer``
     - Only parts whose walk ended, with the fields of their E3 record, on
       the port of their bank. A port is offered a part no later than three
       cycles after its walk ended (the replay bound less four lost slots
       and the cycle to E2), except for one cycle after an offer is taken
       or flushed, or for two cycles after ``replay_hold_i``. A new offer
       names the oldest part of its bank among those whose walk ended three
       cycles before or earlier (``replay_order``).
   * - ``replay_hold``
     - No new replay offer in the cycle after ``replay_hold_i``. An offer
       already shown stays until it is taken.
   * - ``sc_write_out``
     - A committed SC leaves alone, on slot 0, never on the drain. A
       successful SC goes to its write buffer only, seen there in the next
       cycle, and a failed one leaves without any transfer, seen by
       ``visible_sq_id`` moving past it.
   * - ``write_out``, ``write_out_rate``
     - Committed parts leave in program order, the oldest on slot 0, only
       when the drain takes them and their bank's ``wb_credit`` is larger
       than the parts the stage writes into it in the same cycle, one a
       bank a cycle. A part committed in an earlier cycle must leave when
       both allow it. The write buffer of the bank takes exactly the parts
       that left in the previous cycle, with their records, and nothing
       else. The testbench gives each bank a random credit, one entry in
       half of the cycles with credit.
   * - ``visible_sq_id``, ``empty``
     - The id of the oldest store not yet in its write buffer, and an empty
       STB2 and stage, from the second cycle after the last part leaves.

The directed cases come first, in both configurations, and each one also
checks that the model sees the case as intended:

* a load built from two older stores and cache bytes, with STB1 giving both
  stores, one of them, a wrong one or neither, with ``skip_stb1``, and
  against the written-store window;
* a store with PA bit 55 set in the window, against loads with and without
  that bit;
* STB1 having lost the store a load needs, giving an older or a younger
  store instead, and the retry with ``skip_stb1`` before and after the store
  leaves;
* identifiers wrapping inside a group, and flushes back across the wrap to
  the last index and to index 0, with the next dispatch taking the flushed
  id;
* a full STB2 holding a group of four stores against three free entries and
  taking it once an entry frees;
* SSBD holding loads behind a store without an address and behind a covering
  store, including the STB1 byte that is released only with SSBD off;
* a successful and a failed SC, each committed together with the store
  behind it, which leaves a cycle later, and loads of the SC bytes that
  wait or fail while the SC is held.

Random traffic then runs balanced, filling, miss-heavy and restarted phases,
with a reset in mid-traffic and a final drain that must leave STB2 empty.
The run fails if any rule above was never reached, for example a window
wait, an SSBD wait on an unknown address, a result removed by a flush, two
parts leaving in one cycle, an SC of each outcome leaving ahead of a
committed store, or a held replay cycle.

Atomics unit
~~~~~~~~~~~~

The atomics testbench runs a program of loads, stores, LR, SC, AMO and
fences through a core model that dispatches with wrong-path blocks, gives
``go`` at the head, traps on exceptions and answers redispatches. Around it,
models of STB2, the drain, the MSHRs, the probe path and the L2 answer the
unit's requests with random delays. The L2 model performs each WRITE and
AMO from the request fields. The program starts with directed µops: LR and
SC of one word, a FENCE rw,rw, an AMO whose line has an MSHR open, an SC
without a reservation, an AMO with ``aq`` and ``rl`` behind a store, LR.aq
and SC.rl of one doubleword, FENCE.TSO, FENCE w,w, an LR and SC with a probe
of their line acknowledged in between, a misaligned AMO and LR, and three
AMOs that miss the DTLB: one whose walk ends with ``page_fault``, one whose
walk ends with ``access_fault`` in the cycle of its miss, and one whose walk
ends clean in that cycle. A quarter of the random AMOs that miss have a walk
that faults, and a faulting walk is not installed, so the AMO misses again
after a redispatch. Then come the directed cases for flushed fences and full
queues:

* five wrong-path fences that the core flushes, with their ROB ids given to
  µops outside the LSU, ahead of a FENCE w,w that must meet its bound after
  its ``go``;
* eight wrong-path fences that fill the records, ahead of a FENCE.TSO that
  reuses the ROB id of the first of them and must be accepted;
* eight wrong-path fences that fill the records and whose ROB ids the core
  gives to µops outside the LSU, ahead of a FENCE rw,rw that needs a record;
* an AMO and a FENCE rw,rw, each dispatched behind 112 stores that fill
  STB2 and stay there until 40 cycles after the ``go``, so the boundary has
  the index of the oldest store and the other wrap bit;
* a FENCE rw,rw at the tail of 160 loads that fill the LQ, and then one at
  the tail of 112 uncommitted stores that fill STB2, each removed with the
  whole queue by a flush from the queue's head, after which the program is
  dispatched again from the head with new ROB ids.

The core model takes every record id from the dispatch response and
flushes with the identifiers of the first removed µop. The reference model
numbers the records by the rule of the Interface page, holds each from
dispatch until a completion after ``go`` or a flush, checks every record id
of the response, and requires a group to be refused only when it lacks
records and to be taken whenever four are free.

Half of the fills land in a set that holds one of the program's lines. The
bank map switches between the full and the fenced map every 150 to 600
cycles, never while an AMO invalidates its line, and fills then reach only
the banks of the map in force. The model takes the bank, set and alias
count of the map in force. The run fails if the model saw no fence
dispatched after a flush of two or more fences reach its ``go``, no fence
flushed with boundaries equal to the flush identifiers, no fence flushed at
the tail of a full LQ and of a full STB2, no AMO or FENCE with a full STB2
in front at its ``go``, no AMO completing under the fenced map, no AMO
completing with each walk fault, or fewer than two map switches.

The same testbench runs on variant B as ``dv/unit/amo_b``. There the model
clears the reservation on a fill into its set in either bank of its pair,
with the set and alias of the variant B map, and expects two aliases to be
invalidated for an AMO.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - The model expects
   * - ``claim``
     - The LQ completion of every LR and the STB2 completion of every SC are
       taken, and plain load and store completions are not. An AMO's E3
       result is claimed by both identifiers and a store kind.
   * - ``issue_match``
     - ``issue_atomic_o`` on a port whose store carries both identifiers of
       an SC or AMO in flight, and on no other port. Identifiers of a record
       that has completed are not judged, because the core never issues them
       again.
   * - ``barrier``
     - One barrier for each fence, AMO and µop with ``rl``, after ``go`` and
       once every older store has left STB2, and none for other µops. The
       model counts the older stores as live STB2 entries from
       ``visible_sq_id`` to the boundary.
   * - ``amo``
     - After ``go`` and the acknowledgement of every older store, the first
       invalidation only with no MSHR open for the line, READs of the line
       blocked from then until the AMO_RESP, every alias invalidated once,
       and then the AMO request with its line, offset, operation, size,
       ``aq``, ``rl`` and operand.
   * - ``sc``, ``ack_hold``, ``sc_reservation``
     - The SC decides after ``go`` and the older acknowledgements, succeeds
       exactly when the reservation names its line, sends a WRITE of its
       bytes only on success, holds probe acknowledgements of the line while
       the WRITE waits and releases them in the cycle it is accepted, and
       searches the LQ in the cycle the WRITE is accepted or the next.
   * - ``lr``, ``lr_probe``
     - The LR's value is its first return that is not cancelled, and it
       completes after its LQ completion and not after a probe of its line
       acknowledged two or more cycles after the read. A probe in the
       cycle of the read or of the completion may go either way.
   * - ``redispatch``
     - Only for an LR probed after its read or an AMO that missed the DTLB
       and whose walk ended without a fault, after ``go``, with the µop's own
       identifiers.
   * - ``exception``, ``exception_effect``
     - Misaligned µops complete with cause 4 or 6 and ``tval`` at their
       address, translation faults with their cause, an AMO whose walk ends
       with ``page_fault`` or ``access_fault`` with cause 15 or 7, an
       AMO_RESP error with cause 7, without waiting for ``go``, and with no
       other effect. The first walk end with the walk id of an AMO's miss, in
       the cycle of the miss or later, decides.
   * - ``fence``, ``fence_time``
     - A FENCE with W before and R after completes only after the older
       acknowledgements, and every fence is offered for completion within
       the bound of the Interface page, plus the cycles its barrier was
       refused.
   * - ``order_hold``, ``write_ack``
     - Loads younger than the oldest incomplete fence, AMO or acquire are
       marked, and only the WRITE_ACK of an SC WRITE is claimed.
   * - ``dispatch``, ``dispatch_id``, ``flush_range``, ``completion``
     - Every slot of an accepted group has the record id of the numbering
       rule, no group is taken without a record for each atomic µop, a group
       is taken whenever four records are free, every flush point is a held
       record or the next id, and the µop that completes after ``go`` holds
       the oldest record.

Known failures
~~~~~~~~~~~~~~

No check of the atomics testbench is listed as a known failure, and a
mismatch of any check fails the run.

Unit testbench of the LQ
------------------------

The LQ testbench in ``dv/unit/lq`` plays the core, the slices, STB2, the
MSHRs, the walker and the probe search around one ``csl_lq`` of
``CslCfgA`` (160 entries), and its model predicts every output cycle by
cycle except the replay offers and the redispatch request, where the
Interface and Unit boundaries pages leave a choice to the LQ. The model's
probe rule and flush removal are written from the Interface page alone
(Probes and squashes, Redispatch and flush).

The pages fix neither which waiting part a bank's replay offer names nor
when an offer that stays ungranted gives way to another. An offer must name
a part, or the return of a split load, that waits for that bank, with the
fields of its entry, and ``replay_wake`` must be set exactly for a part
woken by a fill. An offer of a load that the flush of the same cycle
removes may stand. Every waiting part is also held to the replay bound of
the Design page at the LQ port: a part whose event came in cycle *e* must
be granted by cycle *e* + 6 + *n*, where *n* counts the cycles in which the
bank refused the offer, the grants to woken parts, to older loads and to
the load itself, and five cycles for each older load of the bank that
halted while it waited. Every refusal of the testbench's bank counts in
*n*, so the bank's share of the bound is not checked here.

A redispatch request must name a load that has a cause, with its ROB id and
store boundary, and ``skip_stb1`` set only for a failed check and clear
only for a violation or squash. A waiting request may stay or be replaced by
one for an older load. When the register was free at the end of a cycle
(no request, a request taken or a request whose load was flushed), the next
cycle must present the oldest cause, leaving out loads younger than a
request that the core has taken and not yet flushed, and no request when no
cause is left. The pages do not say whether a request for such a younger
load may be presented before that flush, so that case is not judged. It also
checks that the redispatch port stays high for a squashed load until the
core takes a request for it or an older load, except while the core owes a
flush. A load that completes with an exception is never retired, and the
core flushes it once it is the oldest, as it does for a trap.

The run goes through fixed phases: aligned hits, split loads, store
ordering, misses and walks, a full queue, flushes to the tail of a full LQ
and of a full STB2, random traffic with flushes, a reset under traffic,
probes of split loads with one part faulted or failed, probes under RVWMO,
probes with mode changes, failed checks while the redispatch port holds
a request for a younger load, failed checks among other causes, split loads
failing on both parts, and failed checks of accesses that missed the cache,
followed by directed cases of single loads. Each phase requires the events
it was written for, and every completion is checked against the model.

``+length=N`` runs each phase for N percent of its long form, and for
1,000 cycles at least. CI runs the default of 40, and ``make regress``
passes ``+length=100``, the long form, from ``dv/unit/lq/regress.args``.

``+trace_from=C`` prints the model's view of slice results, checks, replay
grants, probe judgements and redispatch requests from cycle C on.

Faulted parts
~~~~~~~~~~~~~

The model follows the squash rule under Probes and squashes on the
Interface page. Two cases with faulted parts were settled there after the
model first disagreed with the LQ. An older load that faulted on a FILL
with ``error`` set holds back candidates on every line under RVWMO, not
only on its own line, and a split load whose other part faulted is no
candidate. Both follow from the fact that a faulted load returns no value
and its exception flushes every younger load. The probe phases check both.

Failed checks behind a held request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load whose check fails while the redispatch register holds a request for
a younger load, which the core has not yet accepted, cannot take the
register in cycle 6. It must keep its cause and be requested later with
``skip_stb1`` set, or it never completes. The last phase fails one check in
four and lets the core accept a request in one cycle of ten, so such
failures come often, and it requires at least one of them. The model lets
the held request stay until the core accepts it or give way to the older
load, and once the register is free it expects the request for the older
load.

Failed checks of missed accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

STB2 answers the check of every translated access, and the model follows
each one. A failed answer of an access that missed the cache halts its load
whatever the part waits for, and a pass or a wait of such an access is
dropped. The random phase requires failures of missed parts woken by their
fill in cycle 5 or 6, granted a retry in cycle 6, and of loads with a fault.
The directed cases issue one load at a time with the cache outcome and the
check answer of each part set, and require the request exactly four cycles
after the E3 of the first failing part (cycle 7): a hit, an allocated miss,
a merged miss whose fill comes in cycle 5 or 6, or with an error in cycle
6, a retried miss granted in cycle 6, and a split load with one part hit
and the other missed, each way round. A miss that passes must complete
without a request.

Further directed cases time a fault of the load into the cycle in which a
check of one of its parts fails: a walk page fault, a walk access fault, a
FILL with ``error`` and a fault in E3 of the other part, each with either
part failing, the FILL error of a failing missed part's own line, the held
fault of part 1 taken as part 0 fails, and a walk or E3 fault of part 0
while a missed part 1 fails. The core holds the request for eight cycles.
Each case requires that the meeting happened, that the request comes in
cycle 7 and that the load never completes.

Unit testbench of a bank
------------------------

The testbench in ``dv/unit/dbank`` drives bank 2 of ``CslCfgA`` with every
source of slots, and plays the STB2 side by the store contract of the Unit
boundaries page. A store holds its SQ id from dispatch until it leaves for
the write buffer, in program order and only after it has executed, or until
a flush removes it, so no STB1 entry outlives the reuse of its SQ id. A
store that misses the DTLB replays from STB2, and a flush never removes a
committed store. Stores that execute in other banks take SQ ids as well.
Commits alternate between slow and fast runs of 2,000 cycles, so STB2 fills
to its 112 stores, STB1 replaces entries and random flushes reach the tail
of a full STB2. A directed case executes one store into STB1, dispatches
stores behind it until STB2 is full and flushes at the tail, which must keep
the head. A load must then forward the head's bytes, and after the head is
written out it must read them from the cache. The same case with a flush at
the head must remove the entry.

Unit testbench of a bank pair
-----------------------------

The testbench in ``dv/unit/dbank_pair`` holds banks 2 and 3 of ``CslCfgB``
under the full map, wired as ``csl_lsu`` wires a pair. Each bank takes
``pair_i`` from the other, and fills, probes, READ-sent pulses and committed
stores reach both banks in the same cycle. Only the lower bank's fill and
probe handshakes are answered, as at the top level. The testbench plays the
address unit, the LQ and STB2 replay pickers, the DTLB, the MSHRs and the L2.
Its model holds memory with a short history of each byte, the executed stores
by SQ id and the cycles in which each line was filled and probed in each
alias set. It is written from the Interface and Unit boundaries pages and
reads no internal signal of the banks.

A twin load is one load issued on both ports of the pair in the same cycle,
which the testbench does whenever both banks promised the slot
(``slot_allow_o``). Outside one directed phase, every store that may
forward is pair-issued, with ``pair_copy`` set on the upper half, so both
STB1s hold the same entries and a twin load must give the same result in
both banks. The checks are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - Twin loads
     - The same hit, the same way on a hit and the same STB1 bytes from the
       same SQ ids in E3, and the same bytes in E4
   * - Load bytes
     - Each byte of a hit either comes from the store that ``e3_o.fwd``
       names, which covers the byte and was still in STB1 when the load was
       in E2, or matches memory as it was before or in the load's E2 cycle
   * - Hits
     - A load hits only on a copy filled after the last probe of its line in
       its alias set and after the last reset, unless STB1 supplies every byte
   * - Fill and probe slots
     - ``fill_ready_o`` and ``probe_ready_o`` are equal in both banks in
       every cycle. No µop is granted in either bank in the slot of a probe or
       in the two slots before a ``fill_ready_o``
   * - Probe acknowledgement
     - One ``probe_done_o`` of the lower bank per probe, in probe order, at
       the same distance from the slot of every probe
   * - Store accepted alone
     - A store issued on one port only (``pair_copy`` clear) forwards to a
       load of its own bank, and a load of the other bank takes no byte of
       it from STB1 and misses on the absent line
   * - Committed stores
     - A store is sent to both banks only against the credit of both
       (``wb_credit_o``), and ``wb_ready_o`` is then high in both
   * - Slot order
     - With a fill, a woken load, a probe, a reroute and both replays
       waiting on both banks, the woken load is granted in cycle 0, the
       probe in cycle 3 with ``fill_ready_o``, the LQ replay in cycle 4, the
       STB2 replay in cycle 5 and the reroute in cycle 6, alike in both banks
   * - Pipeline
     - Every granted µop is in E2 in the next cycle, then in ``e3_o`` and
       ``e4_o``, and no other µop appears there
   * - Reset
     - Ready, valid and done outputs are low while ``rst_ni`` is low. After
       a reset in mid-traffic, an LQ replay is offered to each bank and a
       probe to both in the first cycle, and both loads must miss

The run goes through directed phases and then random traffic. The phases
are twin loads of cold and cached lines, a sweep of six lines of one set,
committed stores while the lower bank has no idle slot, probes of lines held
in both banks, pair-issued stores to absent lines read on each port, stores
issued on one port alone, and the slot order. The random traffic (20,000
cycles) has twin loads, pair-issued stores, single loads, reroutes, STB2
replays of ``nfs`` stores, DTLB misses, fills with ``error`` set, remote
writes, probes under either alias, flushes and one reset in its middle. A
flush removes its µops from both banks and their stores from both STB1s, and
a load in E2 in the flush cycle may still read such a store. The run fails
when a count that a check depends on stays at zero, for example fills and
probes offered while only one bank had its slot taken.
You run one seed with::

   VERILATOR_JOBS=2 dv/unit/run_unit.sh dbank_pair 1

or in the four-state simulator with ``tools/sim_unit.sh dbank_pair 1``.
``+cycles=N`` sets the length of the random traffic, and ``make regress``
passes ``+cycles=100000`` from ``dv/unit/dbank_pair/regress.args``.
``+trace`` prints every E3 access of both banks.

The testbench drives no STB1 purge, bank fence, split load or store replay
into STB1, and it does not look at the upper bank's ``fill_done_o``
and ``probe_done_o``, which ``csl_lsu`` leaves unconnected in a pair. The
slots of write-buffer updates do not show at the ports, so only their
effect on the bytes that loads return is checked.


Cases from the second review
----------------------------

Each case of the second review of the plan has a test here. A case whose
unit is not part of this release is planned, and the rule it needs is stated
on the Interface and Design pages.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Test
     - Status
   * - A store through one alias leaves a stale copy under another
     - Alias case of ``dv/unit/dbank``, and ``alias_probe`` at the top
     - Both pass
   * - Replicated banks of variant B choose different victims
     - ``pair_replacement`` in ``dv/tb/pair_tests.py``, with the pair
       assertions of ``csl_lsu``, and the twin loads of ``dv/unit/dbank_pair``
     - Passes in variant B
   * - A remote write sends no probe for a line that was only forwarded
     - The L2 model probes before every remote write; ``remote_writes_and_probes``
     - The L2 model follows the rule, and ``corr_hammer_rvwmo`` passes with squashes
   * - A switch from TSO to RVWMO drops TSO protection of older loads
     - ``rvwmo_switch_keeps_tso``: a probe after a switch to RVWMO, with an
       older load translated and waiting for its READ
     - Passes (16 of 16 rounds reach the case)
   * - A walk outstanding at SFENCE.VMA installs the old translation
     - Stale-walk case of ``dv/unit/dtlb`` and ``sfence_stale_walk``
     - Both pass
   * - A younger load performs before an AMO to its address
     - An AMO followed by a load of its address issued first
       (``amo_younger_loads`` and ``amo_each_op`` in the smoke tests, and
       ``amo_younger_load_first``)
     - The smoke tests and ``amo_younger_load_first`` pass, with the
       younger loads squashed by the AMO's invalidation

Mutant table
------------

``dv/mutants/table.csv`` holds one-line faults of the unit RTL. Each row
gives the old and new text of one line, the unit, the operator, whether the
line is control logic, and the test that must catch the fault.
``dv/mutants/mutants.py`` drew the first rows with ``shuf`` from a fixed
random source, half of them in control logic, and later draws only add
rows. A row is placed by its old text, nearest its recorded line and
otherwise once in the other files of its unit, so a row follows its line
when an edit moves it.

``make mutants`` applies every row to a copy of the tree and runs the test
that the row names, which is seed 1 of the unit testbench in the four-state
simulator or an equivalence proof. A row counts as killed when its test
fails after the simulation has started, as on a model mismatch, a failed
assertion or the testbench's cycle watchdog. A row that does not build or
that runs into the time limit is not killed. The run ends with the
number of rows that were killed, proved equivalent, waived and left
surviving. You can run a few rows outside pytest with::

   python3 dv/mutants/mutants.py run 79 80 --jobs 2

Rows 80 to 83 and 85 to 92 carry the faults of rows 25, 27, 33, 54, 51,
12, 19, 72, 24, 73, 52 and 53 again, whose lines were rewritten by later
design changes. Each fault sits on the line that does the job of its first line
today, with the same operator on the same logic where that logic is still
there. Rows 79 and 84 first carried the faults of rows 24 and 73 and left
the table when the completion path was rewritten, so rows 89 and 90 carry
them now. The rows were committed before they were run.

.. list-table::
   :header-rows: 1
   :widths: 8 8 44 20 20

   * - Row
     - First drawn as
     - Line today
     - Fault
     - Caught on seed 1 by
   * - 80
     - 25
     - ``all_stb1`` of ``csl_dbank``, which lets a load hit without its line
       when buffered bytes cover its mask
     - ``== '0`` to ``== '1``
     - Bank model (load data)
   * - 81
     - 27
     - ``older`` of ``csl_stb2_check`` for entries one wrap behind the
       load's boundary
     - Boundary index ``[SQ_IDX_W-1:0]`` to ``[SQ_IDX_W-1:1]``
     - STB2 model (release)
   * - 82
     - 33
     - ``window_granule_q`` of ``csl_stb2_out``, the granule of a written
       store in the check window
     - ``PA_W-1`` to ``PA_W-2``
     - STB2 model (check result)
   * - 83
     - 54
     - ``flushed_o`` of ``csl_lq_alloc``, the flush removal of an entry
     - ``&&`` to ``||``
     - Assertion ``a_flushed_matches`` of ``csl_lq``
   * - 85
     - 51
     - The pick of the lowest group in ``csl_lq_order``, which with the
       lowest hit of each group registered a cycle earlier names the load
       that a store's ordering search reports
     - Loop bound ``g < Groups`` to ``g < Groups - 1``, which leaves out the
       highest group as the first fault left out the highest entry
     - Ordering testbench (store named the wrong load)
   * - 86
     - 12
     - The queue-room grant of a waiting second part in ``csl_agu``, now
       taken when fewer parts rank ahead of it than its queue has room
     - ``<`` to ``<=``, one grant past the room as the first fault granted
       with no room
     - Assertion of ``csl_agu`` (reroute queue overflows)
   * - 87
     - 19
     - The mark of a part sent by the two-stage replay pick in
       ``csl_stb2``
     - Invert condition
     - STB2 directed case (the older store of a pending pick never completes)
   * - 88
     - 72
     - The part bit of the replay pick in ``csl_stb2_replay``, taken from
       the pick among groups
     - ``index[0]`` to ``index[1]``
     - STB2 model (a replayed part that is not due)
   * - 89
     - 24
     - ``fast_valid_o`` of ``csl_lq_check``, the completion of an armed
       load whose check response is valid and passes
     - ``&&`` to ``||``
     - Assertion of ``csl_lq_complete`` on the completion slots
   * - 90
     - 73
     - ``group_kept`` of ``csl_lq_complete``, the registered group pick
       of a pending completion that the flush of its cycle removes
     - ``&&`` to ``||``
     - Assertion of ``csl_lq_complete`` on the completion slots
   * - 91
     - 52
     - The wrap of the head mask in ``csl_lq_alloc``, which now gives the
       entries at and above the head in place of the compare of each entry
       index with the head in ``csl_lq_pick``
     - Wrap bit ``Entries-1-k`` to ``Entries-2-k``, a boundary one entry
       off as the first fault left the head entry out
     - Assertion ``a_from_head`` of ``csl_lq_alloc``
   * - 92
     - 53
     - The requests at and above the head in ``csl_lq_pick``, now masked
       with the head mask from ``csl_lq_alloc``
     - Drop the mask
     - Assertion ``a_rank_matches_ids`` of ``csl_lq_replay``

Three of these lines moved with their job. The write-out stage took the
check window from ``csl_stb2`` into ``csl_stb2_out``, the probe search now
takes the flush removal of each entry from ``csl_lq_alloc`` instead of
comparing entry ids itself, and the age pickers take the head mask from
``csl_lq_alloc`` instead of comparing each entry index with the head. Row 25 first tested whether the write buffer
covered a load. That rule was removed, because a remote write may
invalidate the line after the buffered store, and the same test now asks
whether STB1 covers the load, so row 80 is placed there.
