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
       four and two a cycle. Answers a redispatch request by flushing to the
       load's identifiers and dispatching again from it. Dispatches blocks of
       wrong-path µops and flushes them itself. Takes a trap on a µop that
       completes with an exception.
   * - L2
     - Performs each request when it accepts it and answers after a settable
       latency (20 cycles by default), with write acknowledgements in order.
       Probes before every remote write, probes the old alias before a fill
       under a new one, and follows a fill carrying data from before a remote
       write with a probe. Runs the link handshake and can inject fill errors,
       write-acknowledgement errors and long request stalls.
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
     - Not reachable, because this release has no ordering-mode register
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
     - Stale-walk case of ``dv/unit/dtlb``
     - Passes; the top-level case is planned
   * - A younger load performs before an AMO to its address
     - An AMO followed by a load of its address issued first
     - Planned, atomics not in this release

