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
       sees ``redispatch_valid_o`` high in the same cycle. Answers a redispatch request by flushing to the
       load's identifiers and dispatching again from it. Dispatches blocks of
       wrong-path µops and flushes them itself. Takes a trap on a µop that
       completes with an exception.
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
       or repeats or reorders stores of a byte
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
     - Three lines whose fills always carry the error flag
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
     - 4
   * - STB2 check after the bank access
     - Completion cycle minus issue cycle minus 2
     - At most 4 for every load

Cover points
------------

The cover points are written with cocotb-coverage and sampled from the
models' events. Each test writes its coverage database to
``build/tb/coverage``.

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
       the largest issue-to-completion time is printed. The watchdog is
       3,000 cycles
   * - mode_switch_during_litmus
     - all shapes
     - 200 mixed instances while the mode register is written at random
       points, toggling TSO or SSBD. An instance is held to TSO when every
       one of its hart accesses was last dispatched while TSO was selected,
       and to RVWMO otherwise
   * - tso_switch_invalidation
     - reader
     - MP reader ``r0=y; r1=x`` with x cached and the load of y held back.
       Once the load of x has data, TSO is selected while older stores are
       still in the drain, and the remote writer writes x and then y. The
       load of y is then released. Outcome ``r0=1 r1=0`` is forbidden
   * - switch_time
     - random stream
     - Twelve switches of mode and SSBD during a load and store stream,
       whose load values and final memory are checked

The switch time is measured at the ports for every switch. It runs from the
later of the mode write's acceptance and the WRITE_ACK that acknowledges the
last store dispatched before that acceptance, to the first STATUS read that
shows the new mode and SSBD setting. STATUS is read every other cycle, so
the figure is at most one cycle late. The target is 32 cycles, and a longer
switch fails the test.

.. list-table:: Litmus tests that fail on this release
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - every ``_tso`` test
     - The design starts in RVWMO and this release has no ordering-mode
       register to select TSO
   * - fence tests in RVWMO
     - FENCE is not in this release, and the first fence never completes
   * - corr_hammer_rvwmo
     - A probe does not squash a performed load while an older load of the
       line has not performed, so two loads of one word can read a newer
       and then an older value
   * - mode_switch_during_litmus, tso_switch_invalidation, switch_time
     - No ordering-mode and SSBD register in this release

The cover points ``top.litmus.<shape>.<mode>`` have one bin for each outcome
that the model allows for that shape and mode, and ``top.litmus.hart_thread``
one bin for each thread the hart can run. ``top.switch.event`` records
switches to TSO and to RVWMO, SSBD on and off, a switch with stores still
pending, and a probe that invalidates a performed, unretired load during a
switch to TSO.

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
       no later than 8 cycles after issue (4 to E2, two reroutes ahead, 2 to
       the port), and the reroute counter must count every load
     - Passes (5 to 7 cycles)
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
     - A store committed while the READ through alias A0 is outstanding, a
       READ through A1 while bank 2 is kept busy, and a load through A0
     - Passes
   * - m6_probe_over_write_buffer
     - A committed store held in the write buffer by a busy bank, its WRITE,
       a remote write of the same bytes, and a younger load of them, which
       must return the remote value
     - Fails (known issue)
   * - m7_writes_behind_read
     - A READ held on the port while two stores to its line commit and
       their WRITE queues behind it. The last load must return the stores'
       bytes
     - Passes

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
       ``two_stores_and_memory`` of top.load.sources
   * - STB1 overwriting the very store a load needs
     - Not reachable, because this release has no STB1
   * - A bank reroute during an STB1 purge
     - Not reachable, because this release has no STB1
   * - An invalidation hitting a performed, unretired load during a switch
       to TSO
     - Aimed at by tso_switch_invalidation, bin
       ``invalidation_during_switch_to_tso`` of top.switch.event. Not
       reached, because this release has no ordering-mode register
   * - A bank fence with a fill in flight
     - Not reachable, because this release has no bank configuration
       register
   * - LR/SC across a mode switch
     - Not reachable, because this release has neither LR/SC nor a mode
       switch

Running
-------

Run the top-level tests under Verilator with::

   python3 -m pytest dv/tb -q

The Verilator model is built once, in ``build/tb/verilator_a``, and each test
runs in its own simulation. Set ``CSL_VARIANT=b`` to build and test variant B.
Each test's log is in ``build/tb/run``. Two environment variables help you
diagnose a failure: ``CSL_RAND_RESET=0`` starts the model from zero state
instead of random state, and ``CSL_COMMIT_DELAY=N`` makes the core wait *N*
cycles after a completion before it commits the µop. The command for the simulator is in
the tools folder (see its README). The Python models have their own tests,
which ``python3 -m pytest dv/model dv/tb/test_selfcheck.py -q`` runs in a few
seconds. The self-tests run the whole testbench against a behavioural LSU
written for that purpose, and also check that the testbench catches a
missing forward, a lost store and two writes sent out of order.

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
     - Unit case passes, ``alias_probe`` fails (known issue)
   * - Replicated banks of variant B choose different victims
     - Pair replacement case of ``dv/unit/dbank`` with variant B
     - Planned, replication not in this release
   * - A remote write sends no probe for a line that was only forwarded
     - The L2 model probes before every remote write; ``remote_writes_and_probes``
     - The L2 model follows the rule; the LQ squash it feeds is not in this release
   * - A switch from TSO to RVWMO drops TSO protection of older loads
     - A probe during a mode switch with an older load waiting for a walk
     - Planned, mode switching not in this release
   * - A walk outstanding at SFENCE.VMA installs the old translation
     - Stale-walk case of ``dv/unit/dtlb`` and ``sfence_stale_walk``
     - Both pass
   * - A younger load performs before an AMO to its address
     - An AMO followed by a load of its address issued first
     - Planned, atomics not in this release

