Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it and worked concrete cases through it. Rows 1 to 11 are the
faults they showed. Rows 12 to 17 come from a second review of the fixed
plan, which worked cases across virtual aliases, replicated banks, probes,
mode switches, SFENCE.VMA and atomics. Rows 18 to 22 come from a review of
the pipelining that the 400 MHz clock needs. Row 23 is a later change to the
architecture, with the failing case that led to it. Rows 24 to 29 come from
a review of the second round of pipelining for 400 MHz (the LQ and STB2
replay picks, the address slices' readiness, the LQ completion and the bank
slot path), made on the written changes before their RTL. Row 30 was found
by a directed test written from the Interface and Design pages. Rows 31 to
37 come from a review of the third round (the flush paths of the LQ, its
failed-check redispatch, and the drain's progress with split stores), made
in the same way. Rows 38 and 45 are faults reproduced at the ports of
``csl_lsu`` after the units were laid out, and row 46 was found by a
directed test written from the Interface page. Every fix is part of the
Design and Interface pages.

Tests named below are directed top-level tests in ``dv/tb`` and unit tests
in ``dv/unit/<unit>``. A test marked "planned" does not exist yet, and a
row whose feature is not in this release says so.

.. list-table::
   :header-rows: 1
   :widths: 4 28 7 27 24 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 1
     - A write-buffer update reads way 2 of a set in an idle slot. A fill
       to the same set takes the next two slots and installs another line
       in way 2. The update then writes its old line's bytes into way 2, and
       loads of the new line read wrong data.
     - High
     - Fills and write-buffer updates each take two back-to-back slots
       reserved a cycle ahead, so nothing touches the set between the read
       and the write.
     - ``wb_fill_same_set`` in ``dv/tb/directed_tests.py`` (700 accesses to
       seven lines of one set, with fills arriving within three cycles of a
       store commit to the set), the ``dv/unit/dbank`` directed case, and an
       assertion in ``csl_dbank`` that no slot goes to a set between a
       reserved read and its write
     - run: the unit case (16 update and fill pairs to one set), the
       reservation assertion and ``wb_fill_same_set`` (18 such fills, loads
       and final memory match the model) pass
   * - 2
     - Store buffering with fences on two harts. A FENCE rw,rw only places a
       drain barrier and completes while the older store is still unsent,
       so both younger loads read 0, which RVWMO forbids.
     - High
     - A FENCE with W before and R after completes only when every older
       store is acknowledged. In both modes a probe squashes a performed
       load while an older FENCE, AMO or acquire is incomplete.
     - SB litmus test with fences in both modes, with drain backpressure and
       delayed write acknowledgements (``test_litmus``)
     - run: ``sb_fences_rvwmo`` and ``sb_fences_tso`` in ``dv/tb`` pass (160 instances each, random L2 latency and backpressure), and the drain tasks of ``make formal`` hold the pair order across a barrier for 8 cycles. ``sb_fences_delayed_acks_rvwmo`` and ``sb_fences_delayed_acks_tso`` in ``dv/tb/atomic_tests.py`` add held WRITE_ACKs and drain backpressure, and every fence completes after every older acknowledgement
   * - 3
     - ``sw flag=0; sw data=1; fence w,w; sw flag=1`` with the L2 stalled.
       The last store merges into the older unsent entry of flag, which is
       written before data, and another hart sees the new flag with the old
       data. Without a barrier, a store can also merge into an entry older
       than a store to the same byte, and memory ends with the older value.
     - High
     - In RVWMO a store merges only into the youngest unsent entry of its
       line, and only when no barrier has been placed after it.
     - MP litmus test with fences under L2 backpressure (``test_litmus``),
       and a drain unit test of three stores to one line around a barrier
       (``dv/unit/drain``)
     - run: the three-stores-around-a-barrier case of ``dv/unit/drain`` and ``mp_fences_rvwmo`` in ``dv/tb`` pass
   * - 4
     - A store sits in the write buffer for a line that is not cached. A
       load misses the line and its READ waits for the drain. The drain
       writes x=1, another hart writes x=2, and the READ returns x=2. The
       write buffer then applies x=1 over the fill and the L1 keeps 1 with no
       probe to clear it.
     - High
     - When an MSHR's READ is accepted, the write-buffer entries of the line
       are dropped, because the L2 already holds their stores. Entries
       created in or after that cycle wait for the fill.
     - ``miss_remote_write`` in ``dv/tb/directed_tests.py``: committed
       store, miss on the line, remote write between the drain's WRITE and
       the READ (the L2 model holds requests until it is performed), then
       loads of the line
     - run: the READ-sent drop and held entries of ``dv/unit/dbank`` and
       ``miss_remote_write`` pass. The later loads return the remote value
   * - 5
     - A load misses and its READ is accepted just before an AMO to the same
       line. The fill carries the data from before the AMO and is installed
       after the AMO invalidated the L1. No probe follows the LSU's own
       write, so a later load hits stale data.
     - High
     - An AMO is sent only when no MSHR is open for its line, and no READ for
       the line is sent until its AMO_RESP arrives.
     - ``amo_younger_loads`` in ``dv/tb/amo_smoke_tests.py``: a younger load
       misses on the AMO's line and its READ is accepted before the AMO, then
       a load of the AMO's word
     - run: ``amo_younger_loads`` passes. The AMO is sent after the FILL of
       the outstanding READ, and the next READ of the line follows its
       AMO_RESP. ``amo_after_miss`` in ``dv/tb/atomic_tests.py`` passes on
       the stream core, with 60 of 60 AMOs given their go while a READ of
       their line was outstanding
   * - 6
     - The LSU is reset alone while MSHR 0 has a READ outstanding and a probe
       is unacknowledged. After reset MSHR 0 is reused for another line and
       takes the stale fill, and the L2 waits forever for the lost probe
       acknowledgement.
     - High
     - The link handshake: link-active is low in reset, the L2 drops the
       LSU's outstanding requests and owed responses, treats its probes as
       acknowledged and its L1 as empty, and raises link-ready. The LSU sends
       no request before link-ready.
     - ``reset_in_mid_traffic``: reset in mid-traffic with misses and probes
       outstanding, and a dispatch and a register read offered in the first
       cycle after reset. ``m1_short_link_reset`` adds a one-cycle reset
       against a slow L2. The L2 protocol model (``make model``) checks the
       handshake.
     - run: both tests pass, and ``make model`` checks the link handshake
   * - 7
     - A load misses, and the L2 accepts its READ just before a remote write
       and sends FILL then PROBE. The probe outranks the woken load and
       invalidates the line, so the load misses again. A hart writing the
       line every 40 cycles repeats this forever.
     - Medium
     - Loads woken by a fill take the next slots of their bank ahead of any
       probe to the same line.
     - ``test_fill_probe_race`` with a remote writer on the line of a waiting
       load, and the replay bound assertion in ``csl_lq``
     - run: the fill-probe case of ``dv/unit/dbank`` (a probe presented in the
       write slot of the fill) passes. The top-level test is not written
   * - 8
     - Every RAM was put behind one single-port wrapper. Four predictions
       and six predictor updates a cycle, and STB2's four data writes and
       two commit reads, cannot go through one port.
     - High
     - Only the bank arrays use the single-port wrapper. Every multi-ported
       structure is a flop array with its port count stated.
     - Synthesis of the full design (``make synth``) and the
       four-loads-a-cycle measurement (``test_load_bandwidth``)
     - run: ``make synth`` (no RAM inferred for flop arrays) and ``sustained_loads`` (4.0 loads a cycle)
   * - 9
     - A load rerouted to another slice finds that slice has already
       accepted µops for its next two E2 slots, so a two-cycle reroute wait
       cannot hold. Three reroutes to one slice in a cycle need three slots.
     - Medium
     - Accepted µops are never preempted, each slice has a reroute queue
       (6 parts in variant A, 3 in variant B), and the bound counts the
       reroutes ahead and the slots taken by higher sources.
     - Reroute bound assertion, and ``reroute_one_bank`` in
       ``dv/tb/directed_tests.py``: every load issued on a wrong port, three
       ports into bank 2, first data checked against 11 cycles after issue
       in variant A and 8 in variant B
     - run: the four-slices-to-one-bank case of ``dv/unit/agu``, the reroute
       bound assertion in ``csl_dbank_arb`` (on in every test) and
       ``reroute_one_bank`` (400 loads, first data 5 to 7 cycles after
       issue) pass
   * - 10
     - Under SSBD every load waited for its full check, so data came in
       cycle 7 or later and each load took a second bank slot, halving load
       bandwidth.
     - Medium
     - The first check stage decides the common case in time for the
       cycle-4 slot, and only the other loads wait and replay.
     - Latency measurement with SSBD on and off
     - run: the STB2 unit testbench gives 4 cycles from issue for a load released under SSBD, and about 22% of the loads of its random phases leave in cycle 4 with SSBD on against 82% with it off. Not measured at the top level
   * - 11
     - STB1 allocation always overwrote the next slot even when others were
       free, so a store survived only 16 later allocations, and bursts
       missed the 98% coverage target.
     - Medium
     - A store takes a free entry if there is one and otherwise replaces the
       least recently allocated entry, kept by a recency matrix. The
       coverage stream's rates are stated with the measurement.
     - STB1 allocation-order unit test (``dv/unit/stb1``) and the STB1
       coverage measurement
     - run: ``dv/unit/stb1`` (allocation order and replacement when full) and ``stb1_coverage`` in ``dv/tb`` (100.0% of 1,277 loads that need forwarding) pass
   * - 12
     - A store through one virtual alias updates the write buffer while the
       line is cached in the set of another alias. The update misses its own
       set, and the other copy keeps the old bytes.
     - High
     - A write-buffer update that misses its own set searches the other
       alias sets of its bank and invalidates a copy there. Loads search the
       write buffer by PA, so they see its bytes through any alias while the
       entry exists.
     - ``test_alias_store``: a line cached under one alias, a store through
       another, loads through both
     - run: the alias cases of ``dv/unit/dbank`` (store through another alias, and a READ that drops a store while another alias holds the line) and ``alias_probe`` in ``dv/tb`` on seeds 1 to 3 pass
   * - 13
     - In variant B the two banks of a pair choose different victims, so a
       line can be evicted from one bank and kept in the other, and the
       copies drift apart.
     - High
     - One replacement state per pair. Installs, evictions and invalidations
       are made in both banks of the pair in the same slots.
     - ``pair_replacement`` in ``dv/tb/pair_tests.py`` (variant B), and the
       pair assertions of ``csl_lsu`` (same slots, same ways and tags, same
       valid bits and pseudo-LRU state)
     - run: ``pair_replacement`` passes. Five lines of one set are filled
       through both banks, both banks give the same hit or miss in every
       later load, and the evicted lines miss in both. No unit test of the
       pair exists
   * - 14
     - A load takes all its bytes from a store buffer while its line is not
       in the L1, so the L2 records no copy. A remote write to the line then
       sends no probe, and the performed load is never squashed.
     - High
     - The L2 probes this LSU before every remote write to a line, even with
       no recorded copy, and the probe searches the LQ.
     - ``test_probe_uncached_line`` and the L2 protocol model (``make
       model``)
     - run: the LQ is searched for every probe, cached or not, and ``corr_hammer_rvwmo`` in ``dv/tb`` passes with squashes. A directed test of a load that took all its bytes from STB1 without an L1 copy is not written
   * - 15
     - A switch from TSO to RVWMO lets an older load in flight lose the
       protection of TSO, and a later probe does not squash a younger
       performed load.
     - High
     - Each LQ entry records the mode at dispatch, and the stricter of it and
       the current mode applies until the load retires.
     - ``rvwmo_switch_keeps_tso`` and ``tso_switch_invalidation`` in
       ``dv/tb/litmus_tests.py``: probes of performed loads while a switch
       is pending, with older loads held
     - run: both pass. In every round the probe squashed the younger
       performed load while the switch was pending
   * - 16
     - A walk is outstanding when an SFENCE.VMA is accepted. Its response,
       read from the old page table, is installed after the SFENCE.VMA and
       later accesses use the old translation.
     - High
     - The SFENCE.VMA marks the covered walks stale. No later miss merges
       into them, their responses are not installed, and the waiting µops
       walk again.
     - ``sfence_stale_walk`` in ``dv/tb/directed_tests.py``: SFENCE.VMA
       while a walk is outstanding, the walker answering with the old entry,
       and accesses after it
     - run: the stale-walk case of ``dv/unit/dtlb`` and ``sfence_stale_walk``
       pass. The load walks again and every access uses the new page
   * - 17
     - A younger load performs before an AMO to the same address and keeps
       the old value after the AMO.
     - High
     - The AMO's own L1 invalidation searches the LQ as a probe does and
       squashes younger performed loads of the line. A successful SC does
       the same.
     - ``amo_younger_loads`` and ``amo_each_op`` in
       ``dv/tb/amo_smoke_tests.py`` and ``amo_younger_load_first`` in
       ``dv/tb/atomic_tests.py``: loads of an AMO's word issued before the
       AMO
     - run: all three pass, and the younger loads that performed before the
       AMO are squashed by its invalidation and return the value after it
   * - 18
     - With a write-out register stage, store A leaves STB2 against the last
       free write-buffer entry of bank 1, and store B (line Y, not in STB1)
       leaves in the next cycle because the entry still reads free. The
       write buffer refuses B, the window has expired, and a younger load
       reads the old bytes of line Y from the array and passes its check.
     - Data corruption
     - A store leaves STB2 into the stage only against write-buffer credit,
       a free-entry count that the write buffer registers and that STB2
       reduces by the store the stage writes into the bank in the same
       cycle. The check compares the stage and the stores the write buffers
       took in the previous cycle, ``visible_sq_id`` waits for the stage,
       and the stage empties in the first freeze cycle of a bank fence.
     - ``wb_credit_near_full`` in ``dv/tb/timing_tests.py``: rounds of
       sixteen stores to distinct lines of bank 1 committed back to back,
       each followed by a load of its bytes, and the STB2 assertion that no
       staged store is refused
     - run: ``wb_credit_near_full`` passes on both variants, with 144
       (variant A) and 110 (variant B) cycles of a committed store waiting
       for credit. On a copy of the design whose credit ignored the staged
       store, it failed with a refused staged store and a load returning
       old bytes
   * - 19
     - The LQ registers the flush. The core dispatches the flushed load again
       in the next cycle, the LQ gives it the old tail as its id, and the
       delayed flush then removes that allocation, so the load issues with
       an id that names no entry and the ROB hangs.
     - Hang
     - The LQ applies the flush in its own cycle. Each entry holds its
       distance from the head in a register set a cycle ahead, and the
       flush's distance from the head is computed once and compared with it.
     - ``redispatch_after_flush`` in ``dv/tb/pipeline_tests.py``: a load
       redispatched by an ordering violation, with 120 younger loads in the
       LQ, and the core dispatching again in the cycle after the flush. The
       core model checks every id against its own count
     - run: passes on both variants. It fails on a copy of the RTL with the
       flush registered in the LQ
   * - 20
     - Copies of the bank map registered from the master are a cycle late
       when issue reopens after a fence. The address unit plans reroute-queue
       room under the old map, three µops go to one queue of depth 3, a
       fourth is pushed in the next cycle and dropped, and the core hangs.
     - Hang
     - Every copy is loaded at the same edge as the master, from the
       registered BANKS request in the clear cycle. ``csl_ctl`` asserts that
       every copy equals the master outside a fence.
     - ``reroute_after_fence`` in ``dv/tb/pipeline_tests.py``: loads that the
       new map sends to one bank wait on all four ports during a fence and
       issue together in the first cycle after it, from four banks to two
       and back, on both variants
     - run: passes on both variants. It fails on a copy of the RTL in which
       the address unit takes its copy a cycle after the master
   * - 21
     - A registered dispatch response shows in cycle *t* the ids of cycle
       *t* - 1's group, so a store of the next group is tagged with the
       previous group's SQ id, writes into its entry, and its own entry never
       executes.
     - Data corruption and hang
     - The response stays combinational in the cycle of the transfer. STB2
       keeps the tail and the three ids after it in registers, so each slot
       needs a 2-bit count of the stores ahead of it and a 4:1 multiplexer,
       and the SDC budgets the port-to-port path.
     - ``dispatch_near_full`` in ``dv/tb/timing_tests.py``: back-to-back
       groups of four into a nearly full STB2 and LQ, with every id checked
       by the core model
     - run: ``dispatch_near_full`` passes on both variants (901 and 1,089
       groups, every id as the core model expects). A registered response
       was not tried on a copy
   * - 22
     - STB2 readiness loaded from the current head and tail alone sees 8
       free, accepts 4, then again sees 8 free and accepts 4 more, and a
       third group overwrites live entries.
     - Data corruption
     - Only the write-out term leaves the ready path. Readiness is loaded
       from the current head and the tail after the accepted group or the
       flush, so entries freed at the head count a cycle later, as the
       Interface page states.
     - ``dispatch_near_full`` (every accepted group checked against the
       entries its uncommitted stores and loads hold), the STB2 occupancy
       assertions, and the readiness rule of the STB2 unit testbench
     - run: ``dispatch_near_full`` passes on both variants, with STB2 at
       112 and the LQ at 160 entries at their peaks. On a copy whose ready
       ignored the accepted group, it failed with a group accepted over 114
       uncommitted stores
   * - 23
     - In variant B every LQ replay, split-load return and STB2 store replay
       goes to the lower bank of its pair. Loads that miss together on one
       port replay through one bank, at half the replay rate of two variant
       A banks.
     - Medium
     - Under the replicated map, LQ replays and split-load returns go to the
       lower bank for an even LQ index and to the upper bank for an odd one,
       and STB2 store replays choose the bank by SQ index. A fill waits for
       a probe of its line under another alias, which an earlier attempt at
       this spreading lacked.
     - ``pair_replays`` in ``dv/tb/pair_tests.py``, with
       ``fences_with_aliases`` and ``alias_probe`` on variant B
     - run: all three pass on variant B
   * - 24
     - With readiness taken from registers, the E1 capture enable of a
       slice is its readiness and free E1, while the port also needs the
       bank's slot promise and no fence hold. During a fence hold a µop that
       the core still holds as not transferred would be captured in every
       cycle, E1 would never empty, and the µop would execute twice.
     - Data corruption, hang
     - E1 takes its valid bit from the port transfer alone, and only the
       data registers load on readiness and free E1, so a held µop never
       executes. The Slice pipeline section says so.
     - ``reroute_after_fence`` and ``fence_time`` on both variants, the
       readiness tests of ``dv/tb/readiness_tests.py``, and the agu unit
       testbench
     - run: all pass on both variants
   * - 25
     - Readiness that sets aside one entry per open slice that can reroute
       into a queue needs 3 + 3 entries at an empty queue of variant A, so a
       3-deep queue halves issue on a conflict-free stream.
     - Lost figure
     - ``reroute_depth`` is 6 in variant A and stays 3 in variant B, where a
       slice reaches one queue. The Interface configuration table and the
       reroute bound state the depth.
     - ``sustained_loads`` (4.000 loads a cycle), ``reroute_one_bank`` and
       ``reroute_full_rate``
     - run: all pass on both variants
   * - 26
     - A split load's return was not checked against the replay bank of
       its entry when offered. After a fence back to the full map in
       variant B, the old and the new bank of a pair could both offer and
       grant the same return, which gives two returns of one load.
     - Data corruption
     - A return asks only when its entry's registered replay bank equals
       the bank, in the pick and in the offer cycle.
     - ``fence_with_waiting_replays`` in ``dv/tb/replay_tests.py``, and the
       replay assertions of ``csl_lq_replay``
     - run: passes on both variants; a copy without the check fails an
       LQ replay assertion
   * - 27
     - The LQ replay offer and the bank slot both looked at the flush of
       the offer's cycle, which put ``flush_i`` on the bank's grant path
       twice.
     - Cost only
     - The LQ no longer withdraws an offer that the flush of its cycle
       removes. The bank's kill bit turns such a grant into an idle E2
       slot, and the removal of the entry wins over its grant.
     - ``flush_between_pick_and_offer`` in ``dv/tb/replay_tests.py``
     - run: passes on both variants, and fails on a copy that lets a
       flushed offer move its entry on
   * - 28
     - A registered write-buffer job was checked against a READ drop or a
       merging store only in the cycle it was picked, not in the cycle of
       its grant.
     - Data corruption if a granted update retired its entry
     - The granted job's entry is marked stale by the existing rule when a
       READ drop meets it in the grant cycle, so its write and lookup do
       nothing, and a store that merges during the read slot is written in
       the write slot.
     - ``dv/unit/dbank`` and the ``bank_load`` proofs
     - not run: no test drives a READ drop into the pick or the grant
       cycle of a job (listed)
   * - 29
     - A drain that found a pending second part by comparing with the STB2
       head of the previous cycle would let a split store's entry be
       written between its parts when an older store left in the same
       cycle as the first part.
     - Data corruption
     - That change was not made. No path of the commit path misses in the
       whole-block runs, so the drain still compares with the head of its
       own cycle.
     - not applicable
     - not built
   * - 30
     - Between two reroutes granted by a bank, the readiness of the bank's
       own slice opened again, and each µop it took was promised the next
       slot, so a reroute behind others waited one slot per reroute ahead
       of it, past the reroute bound.
     - Lost figure
     - Tried: a slice stays closed while its own reroute queue holds an
       entry or takes a push. Taken out again (see the status).
     - ``reroute_bound`` in ``dv/tb/readiness_tests.py``, which checks
       every rerouted load of a four-a-cycle stream into one bank against
       4 + *q* cycles to E2 with *q* up to the queue depth less one
     - open: the test fails on both variants (first data up to 15 cycles
       after issue on A against 11, and 9 on B against 8) and is a known
       failure. The fix above met the bound in that test, but a slice kept
       closed by a queue that other slices keep filling starved its own
       port (``reroute_under_backpressure`` on A and ``fence_time`` on B
       stopped), so it was taken out again. A fair rule, or a bound that
       counts the slots of the bank's own port, is still to be chosen
   * - 31
     - A split load crosses a page. Part 0 misses the DTLB and waits for a
       walk, and part 1 takes a page fault. The entry completed with part
       1's cause and tval, although part 0's walk may fault too and the
       Interface page reports the first part when both fault.
     - Data corruption (wrong cause and tval)
     - A part-1 fault is held until part 0 has read the bank or faulted,
       and a later part-0 fault replaces it. The tval of a part-1 fault is
       the first byte of the next granule.
     - ``split_fault_tval`` in ``dv/tb/replay_tests.py`` and the split-load
       fault phase of the LQ unit testbench
     - run: both pass (the top-level test failed before, with the load's
       own address as tval)
   * - 32
     - A flush and the take of an older redispatch request meet in one
       cycle. The flush cleared the record of the last request, so a load
       younger than the taken one could be requested while the core still
       owed the flush of the taken one.
     - Data corruption
     - A take wins over the flush's clear of the record, and a taken
       request that the flush removes is voided in the next cycle.
     - The failed-check phase of the LQ unit testbench (flushes that remove
       every cause), and ``redispatch_after_flush``
     - run: both pass
   * - 33
     - The redispatch take and the check for an older cause were formed
       from registers, so the probe squash of the same cycle was missing. A
       squash alone gave no take, and a squash of an older load lost to a
       failed check of a younger one.
     - Data corruption
     - Both take the entries' eligible causes including the squash of the
       cycle.
     - The LQ unit testbench (failures beside a squash) and the litmus
       tests
     - run: pass
   * - 34
     - The failing slices that could win and the ones the take counted were
       different sets (a split load failing on one part and passing on the
       other, a failure younger than the last request), so a take could
       name no winner and present an empty request.
     - Data corruption
     - One candidate set is used for the tie-break and the take, and
       assertions require that every take names its load.
     - The LQ unit testbench phase of split loads failing on both parts
     - run: passes; a copy that breaks the tie-break fails it
   * - 35
     - A store taken in the last granule of its line did not reload the
       drain's record of the last first part, so a reused SQ id could make
       the head wait for a part that never comes, with the drain full.
     - Hang
     - Every take reloads the record, and a take in the last granule
       clears it.
     - The drain unit testbench (``test_crossing_run``) and the formal task
       ``drain progress``
     - run: both pass
   * - 36
     - A rule that no store merges into the head once its WRITE is due, if
       it also stopped the second part that the head waits for, would write
       a split store inside one line in two WRITEs.
     - Data corruption
     - The awaited second part still joins a due head. Any other store
       opens an entry, and an assertion checks it.
     - The drain unit testbench and the ``store_path`` tasks
     - run: pass
   * - 37
     - The drain text still described the rules before the fix.
     - Cost only
     - The Drain section of the Design page and the Store drain section of
       the Formal proofs page were rewritten.
     - not applicable
     - done
   * - 38
     - Variant B. A split store is pair-issued in the cycle before woken loads
       take the upper bank's slots. The lower half completes and the store
       is committed and written out, and the upper half's second part reaches
       its bank about 20 cycles later and allocates an STB1 entry that nothing
       removes. A later load of that bank takes the stale byte, and once the
       SQ id comes back it passes the STB2 check of a younger load. With
       DTLB misses the same late part allocates after its replay and leaves
       three entries of one store.
     - Data corruption
     - The upper bank writes a pair copy into STB1 only while STB2 holds its
       store uncommitted under the same SQ id and wrap bit. A copy still in
       its slice or a reroute queue 32 cycles after its issue is discarded,
       so it never meets a reused SQ id. An allocation replaces the entry of
       the same store part.
     - ``pair_late_upper_half``, ``pair_tlb_miss_stream`` and
       ``pair_late_copy`` in ``dv/tb/pair_tests.py``, the ``dv/unit/agu``
       pair copy cases (variant B), the ``dv/unit/dbank_pair`` late copy case
       and the STB1 unit testbench case ``test same part``, and assertions in
       ``csl_lsu`` on every STB1 allocation, which stop ``split_forwarding``
       on variant B before the fix
     - run: ``pair_late_copy``, the agu and STB1 cases fail before the fix;
       all of them, the STB1 proof and the variant B pair and forwarding
       tests pass after it
   * - 39
     - The rule of row 38 argues that a copy never meets a reused SQ id
       because the id comes back only after 113 stores have left STB2. A
       flush that removes the store gives its id and wrap bit to the next
       store at once, which a surviving copy would then find uncommitted.
     - Data corruption, if a copy survived the flush
     - The flush kills the copy in its slice, its reroute queue and E2, as
       it does every removed µop, and the Design page now names that case.
     - The assertions of ``csl_lsu`` on every STB1 allocation, in every
       top-level run with flushes (no test aims at a flush behind a waiting
       copy)
     - run: no assertion fired
   * - 40
     - A late copy replaces the entry that the store's replay wrote in the
       upper bank before the copy translates. If an SFENCE.VMA or a DTLB
       replacement between the replay and the copy makes the copy miss, the
       upper bank keeps no entry of that part.
     - Cost only (a load of the upper bank is redispatched with
       ``skip_stb1``)
     - None. The Interface page states the case.
     - not applicable
     - not tested
   * - 41
     - The Interface page still promised an STB1 forward from every store
       of the bank still in STB2, also where the upper part of a pair was
       discarded.
     - Cost only (documentation)
     - The Forwarding from STB1 text and its table name the exception.
     - not applicable
     - done
   * - 42
     - An aligned AMO whose walk returns ``page_fault`` or ``access_fault``
       was flagged for redispatch whatever the walk's result. The faulting
       walk installs nothing, so every new instance missed and walked again.
       A walk that ended in the cycle of the AMO's miss was not seen at all.
     - Hang
     - The atomics queue takes the walk's fault flags and completes the AMO
       with cause 15 or 7 and ``tval`` its address. A walk that ends in the
       cycle of the miss is taken like any other.
     - ``amo_walk_fault`` and ``lr_sc_walk_fault`` in
       ``dv/tb/atomic_tests.py``, and the walk fault cases of the atomics
       unit testbench
     - run: ``amo_walk_fault`` and the unit cases fail before the fix and
       pass after it
   * - 43
     - With translation off (``sv48`` = 0 or M mode), an access with a bit of
       VA[55:47] set and VA[63:56] zero took a page fault, because the
       address unit's range check ignored the mode.
     - Data corruption (a legal access faults)
     - The address unit sets ``agu_fault`` only while translation is on, from
       the DTLB's register of the mode, and the DTLB answers an address
       outside the Sv48 range by that flag, so both units see one mode.
     - ``bare_high_addresses``, ``m_mode_high_addresses``,
       ``top_byte_access_faults`` and ``sv48_noncanonical_faults`` in
       ``dv/tb/top_tests.py``, and the mode cases of the address unit and
       DTLB testbenches
     - run: the first two fail before the fix, and all pass after it
   * - 44
     - A load that missed the L1 and failed its STB2 check was followed by
       the LQ only when it hit, so the answer in cycle 6 was dropped and the
       request came after the fill.
     - Cost only
     - The LQ follows every access that translated without a fault and
       halts a load whose missed access fails, so the request comes in
       cycle 7.
     - ``miss_check_request`` in ``dv/tb/replay_tests.py``, the missed-access
       cases of the LQ unit testbench and the ``lq cover_miss`` proof task
     - run: the top-level and unit cases fail before the fix and pass after
       it
   * - 45
     - A split load whose one part failed its STB2 check in the cycle in
       which a fault of its other part was taken (a walk fault, a FILL with
       ``error``, a fault in E3 or a held fault of part 1) was both named
       for redispatch and completed with the fault. A whole load whose
       missed access failed in the cycle of its FILL with ``error`` did the
       same.
     - High (two outcomes for one load)
     - The failed answer wins for every fault source. The entry takes no
       fault in the cycle in which a failed answer reaches it, so the load
       is halted, requested and never completed before the flush.
     - ``split_check_walk_fault`` and ``split_check_walk_fault_second`` in
       ``dv/tb/replay_tests.py``, ``split_check_fill_error``,
       ``miss_check_fill_error`` and ``split_check_e3_fault`` in
       ``dv/tb/top_tests.py``, all on both variants, the LQ unit testbench's
       cases of a failed answer that meets each fault source, and an entry
       assertion that a load halted by a failed answer never has a pending
       completion or an exception
     - run: ``split_check_walk_fault`` and ``split_check_fill_error`` fail
       before the fix on both variants and pass after it, as do the LQ unit
       cases. The other top-level tests pass before and after it
   * - 46
     - A successful SC without ``aq`` holds probe searches like an acquire
       until it completes. A PROBE judged while the SC waits for its WRITE,
       or in the cycle of its completion, squashes the younger performed
       loads of its line, where the Interface page counts only a FENCE, an
       AMO and an LR, SC or AMO with ``aq`` set as such a hold.
     - Lost figure (a squashed load is dispatched again)
     - Not made. Either the Interface page names the SC as a hold, or the
       hold of a successful SC is limited to its own search.
     - ``probe_beside_pending_sc`` in ``dv/tb/atomic_tests.py``
     - open: the test fails on both variants and is a known failure
