Protocol models
===============

Two Murphi models check the protocols of the LSU before and beside its RTL.
The L2 protocol model is a model of the messages between this LSU and the L2,
with one other agent writing through the L2. The store pipeline model
follows one slice cycle by cycle, from issue through STB1, STB2, the LQ, the
bank write buffer, the drain and the MSHR to the L2. Both are explicit-state
models checked exhaustively by rumur at the smallest sizes at which requests
collide. They found the rule changes listed under Rule changes, which the
Interface and Design pages must state, and each counterexample is written
out as a directed top-level test at the end of this page.

Running the models
------------------

You run every configuration with ``make model`` from the top of the
repository, or with ``make -C model``. The models are not part of CI. They
need the Debian package ``rumur`` and a C compiler. For each configuration,
``model/run.sh`` generates the verifier, compiles it with ``-O2 -mcx16`` and
runs it on every core. It prints the state count and the run time, and
exits non-zero when the verifier reports an error or finds no "No error
found" line. The generated C, the verifier and its log go to
``model/build``. A failing run leaves its error trace in
``model/build/<configuration>.log``.

You can run one configuration with its make target, for example
``make -C model store_pipeline_order``. A configuration is the model file
with some of its constants overridden, as the Makefile lists them.

.. list-table:: Configurations
   :header-rows: 1
   :widths: 22 18 40 20

   * - Configuration
     - Model
     - Sizes that differ from the model file
     - Deadlock check
   * - ``l2_protocol``
     - ``l2_protocol.m``
     - none
     - stuck states and liveness
   * - ``l2_protocol_reset``
     - ``l2_protocol.m``
     - one link reset, one store
     - stuck states and liveness
   * - ``store_pipeline``
     - ``store_pipeline.m``
     - none
     - liveness
   * - ``store_pipeline_order``
     - ``store_pipeline.m``
     - two lines of one byte, one remote write, one mode switch, no AMO
     - liveness

Every configuration must finish within five minutes on an 8-core machine.
The results of the last full run are in the table under Results.

L2 protocol model
-----------------

The model contains the LSU side of the L2 port, the L2 and one other agent.
The LSU side holds the L1 tags of every line under every alias, one MSHR,
the bank write buffer, the drain, the AMO unit, the LR reservation and the
SC, the probe acknowledgements and the link. The L2 side holds memory, the
alias it has recorded for each L1 copy, the probes it waits for, the remote
write in progress and link-ready. A request port of two entries and a
response port of four entries connect them, each in order. The probe
acknowledgement is a pulse that the L2 sees in the cycle it is sent.

Data are tags naming the last writer of a byte, so a stale byte can be told
from a current one. A store writes one byte, and its WRITE carries the mask
of that byte. The L2 performs each request when it accepts it.

.. list-table:: L2 protocol model sizes
   :header-rows: 1
   :widths: 40 15 45

   * - Item
     - Size
     - Note
   * - Lines, aliases, bytes a line
     - 2, 2, 1
     - Two lines for write order across lines
   * - Load misses
     - 2
     - Hits change no protocol state and are not modelled
   * - Committed stores
     - 2 (1 with reset)
     - Drained in program order, one WRITE each
   * - AMO, LR, SC
     - 1 each
     - LR hits the L1, SC may fail
   * - Remote writes
     - 1
     - One byte of any line
   * - Link resets
     - 0 (1 in ``l2_protocol_reset``)
     - At any point
   * - Write buffer, drain, outstanding WRITEs
     - 2, 2, 3
     -
   * - Request port, response port, probes tracked by the L2
     - 2, 4, 4
     - Overflow of any of them is an error

The model checks these properties:

* Every response and acknowledgement is one that the receiver expects in
  its state. A FILL without its MSHR, a WRITE_ACK or AMO_RESP with nothing
  outstanding, an acknowledgement the L2 does not wait for and an SC WRITE
  in the wrong state are errors.
* At most one alias of a line is in the L1, and the L2 has recorded the
  alias of every L1 copy or has a probe outstanding for the line.
* No L1 copy is stale while the L2 has no probe of its line outstanding. A
  byte is stale when it differs from memory and no write-buffer entry or
  unperformed WRITE of this LSU explains the difference.
* SC is atomic. When the L2 accepts a successful SC's WRITE, no remote write
  to the line has been performed since the data that the LR read.
* This LSU's WRITEs, SC and AMO are performed in program order (TSO write
  order).
* Freedom from deadlock. No state is stuck, and from every state the model
  can reach one with nothing outstanding (liveness).

The model leaves out the loads that hit, the data returned to the core,
the squash of loads by probes (the store pipeline model covers it), more
than one MSHR, FENCE, the .aq and .rl bits, fill and write errors, and
evictions. The L2 record of a copy is kept until an AMO or a link reset,
which only costs extra probes.

Store pipeline model
--------------------

The model follows one slice with one bank. A rule called "cycle" advances
every stage by one clock. Its parameters are the core's choices in that
cycle: which dispatched µop it issues, whether a store is issued as a
non-forwarding store, and whether it commits at the head of the ROB. The L2
and the other agent act between cycles: the READ of the MSHR, the FILL, the
drain's WRITE, the WRITE_ACK, the remote write and the AMO response. The
program of three µops is chosen before the first cycle, and every program of
loads, stores and one AMO over the lines and bytes of the configuration is
checked.

A cycle does the following, in this order:

#. The core dispatches the next µop in program order. Each LQ and STB2
   entry records the ordering mode in force.
#. A store that wrote STB2 in the previous cycle searches the LQ for
   younger performed loads that overlap it, and completes.
#. E3: a load writes the LQ, and its STB2 check runs against STB2 and the
   written-store window. A miss goes to the MSHR. A store writes STB2 and
   allocates STB1 unless it is a non-forwarding store.
#. E2: the bank slot goes to the second slot of a fill or write-buffer
   update, the µop accepted in the previous cycle, the first slot of a fill,
   a load woken by the fill, a probe, an AMO's invalidation, a forced
   write-buffer update, a replay and an idle-slot write-buffer update, in
   that order. A load reads STB1, the write buffer and the array here.
#. The core commits one µop at the head of the ROB. A store leaves STB2 for
   the drain and the write buffer, and enters the written-store window if a
   load read the bank in this cycle.
#. A mode switch places its drain barrier once every older store has
   committed.
#. The pipeline advances and the issued µop is accepted. Issue is withheld
   when another source has claimed the next slot.
#. The oldest redispatch request of the cycle flushes its load and every
   younger µop, which the core then dispatches again.

.. list-table:: Store pipeline model sizes
   :header-rows: 1
   :widths: 40 15 45

   * - Item
     - Size
     - Note
   * - Banks and slices
     - 1
     -
   * - STB1, STB2, written-store window
     - 2, 3, 2
     -
   * - Write buffer, drain
     - 2 lines, 2 lines
     -
   * - LQ, MSHR
     - 3 loads, 1
     -
   * - µops in the program
     - 3
     - Loads of one or both bytes, stores of one byte, one AMO
   * - Lines and bytes
     - 1 line of 2 bytes (``store_pipeline``), 2 lines of 1 byte
       (``store_pipeline_order``)
     -
   * - Remote writes, mode switches
     - 0 and 0, or 1 and 1
     -

The model checks these properties:

* Every retiring load returns, in each byte, the youngest older store or
  AMO to that byte, or a remote write that the L2 performed after it. It
  never returns an older value of a byte than an older load did.
* No forwarded value retires unchecked. A load retires only with the data
  that its last STB2 check passed.
* Every committed store reaches the L2 exactly once, after every older store
  to its line, and after every older store at all when it was dispatched in
  TSO mode.
* Every µop retires and every store reaches the L2 from every state
  (liveness), so every replayed load completes. The drain, the write buffer
  and the written-store window never overflow, a line never has two
  write-buffer entries, and a µop accepted for a slot never meets a reserved
  one.

The model leaves out bank prediction and reroute, a second slice (so the
case of a store and a load of two slices in E3 in one cycle is not run),
variant B, bank fencing, SSBD, the predictors (a store is issued as a
non-forwarding store at random), the DTLB and SFENCE.VMA, split accesses,
LR and SC, FENCE, evictions, errors and reset. The STB2 check is decided in
E3 instead of over C1 to C4, and a redispatch flushes in the cycle it is
raised. The L2 in this model holds back a FILL of a line while a remote
write to it is pending, and the L2 protocol model covers the other order.
Programs longer than three µops were not run, because the state count grows
past the time limit.

Decisions taken in the models
-----------------------------

* The L2 probes this LSU before every remote write, even when it has
  recorded no copy, and then sends alias 0. The probe still searches the
  LQ.
* A write-buffer update that misses its own set invalidates a copy of the
  line under another alias, so at most one alias is in the L1.
* SFENCE.VMA is not in either model.
* Each LQ and STB2 entry records the ordering mode at dispatch, and the
  stricter of it and the current mode applies until it retires. The drain
  works in TSO mode while TSO is in force or while stores older than a
  switch away from TSO are not yet acknowledged.
* An AMO's invalidation of its own line searches the LQ like a probe and
  squashes every younger performed load of the line. A successful SC does
  the same on the Interface page, but SC is only in the L2 protocol model.
* A WRITE carries its byte mask, the L2 acknowledges WRITEs in acceptance
  order, and during a link reset the L2 drops the LSU's requests and owed
  responses, takes its probes as acknowledged and its L1 as empty.
* The LSU acknowledges a probe in the cycle its bank slot ends, except
  while an SC WRITE to the probed line waits for acceptance. That ack and
  every later one are then held, and all of them are sent in the cycle the
  L2 accepts the SC WRITE.
* The model drops the write-buffer entries of a line when the MSHR sends its
  READ on the request port, and entries created from then on wait for the
  FILL (see M7).

Rule changes
------------

The rules as first written failed in seven cases. Each fix below is the rule
that the models pass with.

.. list-table::
   :header-rows: 1
   :widths: 5 35 60

   * - No.
     - Case
     - Rule
   * - M1
     - Short link reset
     - The L2 lowers link-ready when it samples link-active low and holds it
       low until link-active is high again. The LSU holds link-active low
       until it samples link-ready low, and sends no request until
       link-ready is high.
   * - M2
     - FILL inside a probe window
     - A READ accepted while a remote write to its line waits for a probe
       acknowledgement is answered with its FILL and then a PROBE of the
       line, and the remote write is performed only after that PROBE is
       acknowledged too.
   * - M3
     - Copy under another alias left behind by a READ
     - When the MSHR's READ drops the write-buffer entries of its line, any
       copy of the line under another alias is invalidated in the same
       cycle.
   * - M4
     - Probe acknowledgements held by an SC
     - The L2 accepts requests without waiting for any probe
       acknowledgement or free probe tracking. The LSU sends held
       acknowledgements in the cycle its SC WRITE is accepted. With one
       MSHR, the L2 never has more than four probes outstanding.
   * - M5
     - Store completing before its LQ search
     - A store completes no earlier than the cycle of its LQ search, and
       the core never commits a load while a redispatch request for it or
       an older load is pending.
   * - M6
     - Write-buffer bytes of an invalidated line
     - A load whose line misses in its set misses, even when the write
       buffer holds all its bytes.
   * - M7
     - Write-buffer entries dropped at READ acceptance
     - The write-buffer entries of a line are dropped in the cycle the READ
       leaves the MSHR for the request port, and entries created in or
       after that cycle wait for the FILL. Dropping them when the L2 accepts
       the READ loses a store that committed while the READ waited on the
       port, because its WRITE is accepted after the READ.

Copies of the models with one rule taken out show which rules the checks
depend on. Without the AMO's LQ search, a younger load that performed before
the AMO retires with the old value. Without the invalidation of the other
alias by a write-buffer update, an L1 copy keeps a byte older than memory
with no probe outstanding. Without the tag-hit rule of M6, a load after an
AMO returns the value from before it. Applying only the current mode in the
LQ, instead of the stricter of it and the mode at dispatch, passes the
model, because the model checks load order per byte and not the TSO order of
loads to different lines. That decision rests on the design review and on
the litmus tests, not on these models.

Results
-------

The last full run of ``make model`` gave the results below on an 8-core
machine with a load average near 50 from other jobs, so the times are well
above those of an idle machine. All configurations passed, with no
invariant, assertion, deadlock or liveness failure, in 6 min 10 s together
with the compilation.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Configuration
     - States
     - Rules fired
     - Time
   * - ``l2_protocol``
     - 2,957,059
     - 9,462,767
     - 102 s
   * - ``l2_protocol_reset``
     - 989,871
     - 3,219,502
     - 32 s
   * - ``store_pipeline``
     - 208,562
     - 669,915
     - 12 s
   * - ``store_pipeline_order``
     - 2,423,472
     - 8,638,842
     - 154 s

Counterexamples as tests
------------------------

Each counterexample below is a directed top-level test in
``dv/tb/directed_tests.py``, or in ``dv/tb/atomic_tests.py`` where it needs
LR and SC. The stimulus gives the order of events, and the
L2 model of the testbench holds back or releases its requests and responses
to produce it. X is a line and A0 and A1 are two of its aliases. You run one
with the simulator script in the tools folder, for example
``directed_tests:m2_fill_in_probe_window``. The last column gives the result
of the run with the default seed and with ``CSL_SEED`` 2 or 3.

.. list-table::
   :header-rows: 1
   :widths: 5 35 35 25

   * - No.
     - Stimulus
     - Expected
     - Test and result
   * - M1
     - Commit two stores to X and let the L2 accept the first WRITE without
       acknowledging it. Assert reset for one cycle, with the L2 slow to
       sample link-active.
     - ``link_active_o`` stays low until ``link_ready_i`` falls. No WRITE_ACK
       from before the reset reaches the LSU, and the first request after
       reset is sent after ``link_ready_i`` rises. The L2 model's
       unexpected-response check stays quiet.
     - ``m1_short_link_reset`` passes. The held WRITE_ACK is offered for 17
       cycles while ``link_active_o`` is low and is never accepted (default
       seed)
   * - M2
     - A load misses on X and its READ waits on the request port. The other
       agent writes X, and the L2 sends the PROBE, then accepts the READ and
       returns the FILL before the acknowledgement. Then an LR and SC to X.
     - A second PROBE of X follows the FILL, and the remote write is
       performed after both acknowledgements. Every load of X after the
       second acknowledgement returns the remote value. An LR that hits the
       filled copy before the second PROBE loses its reservation to it, and
       its SC fails.
     - ``m2_fill_in_probe_window`` passes. The FILL goes out between the
       first PROBE and its acknowledgement.
       ``atomic_tests:m2_lr_sc_in_probe_window`` adds the LR and SC and
       passes (default seed, ``CSL_SEED`` 2 and 3). The L2 holds the second
       PROBE until the LR has completed. The LR returns the value from
       before the remote write, and the SC, given ``go`` after the second
       acknowledgement, fails and sends no WRITE
   * - M3
     - A load misses on X through A0 and fills. A store to X through A0
       commits while the READ is outstanding and waits for the fill. Then a
       load to X through A1 misses and sends its READ before the store's
       write-buffer update, and the drain writes the store. A load to X
       through A0 follows at once.
     - The copy under A0 is invalidated when the A1 READ is sent. The last
       load misses or waits and returns the store's data.
     - ``m3_alias_read`` fails (known issue). The drain writes the store
       before the first FILL is released, and hit loads keep bank 2 busy so
       that the update waits. The last load hits the A0 copy and returns the
       value from before the store
   * - M4
     - LR to X through A0 hits. A load to X through A1 misses, and its READ
       is queued ahead of an SC to X. The other agent writes X. The L2
       answers the READ with an alias PROBE, the FILL and a second PROBE.
     - The L2 accepts the READ and then the SC WRITE, the held
       acknowledgements are sent in the cycle the SC WRITE is accepted, and
       the remote write is performed after them. Nothing hangs and the SC
       succeeds before the remote write.
     - ``atomic_tests:m4_sc_holds_alias_probe`` passes on variant A in
       the seed that ``make test`` gives it. The L2 model's
       ``remote_probe_takes_alias`` mode lets the remote write's PROBE of
       A0 stand for the alias PROBE. The L2 accepts the READ in cycle 115
       and the SC WRITE in cycle 157, the READ is answered with the alias
       PROBE (116), the FILL (121) and a second PROBE (157), the held
       acknowledgement is sent in cycle 157 with the WRITE, the SC
       succeeds and the remote write is performed in cycle 162
   * - M5
     - A load of X issues and completes. Then an older store to X issues.
       Commit is ready for both in the cycle after the store's E3.
     - The store's LQ search redispatches the load, the load never retires
       with the old value, and it returns the store's data after
       redispatch.
     - Not coded as its own test. ``order_violation_redispatch`` issues
       older stores after younger loads of the same bytes have returned
       data, and the core model never commits a load while
       ``redispatch_valid_o`` is high
   * - M6
     - A store to X commits and the drain writes it while the bank keeps its
       write-buffer update back. An AMO to X then invalidates X, and a
       younger load of X issues before the write-buffer update.
     - The load misses, its READ waits for the AMO_RESP, and it returns the
       AMO's value. The same holds with a remote write's PROBE in place of
       the AMO, where the load returns the remote value.
     - ``m6_probe_over_write_buffer``, with the PROBE, fails (known issue).
       The load hits after the PROBE and returns the store's own bytes
   * - M7
     - A load misses on X and the L2 holds its READ on the request port.
       Two stores to X commit, and the drain sends their WRITE behind the
       READ. The L2 then accepts the READ and the WRITE and returns the
       FILL. A load of X follows.
     - The stores' write-buffer entries wait for the FILL and apply after
       it, and the last load returns the younger store's data.
     - ``m7_writes_behind_read`` passes. The L2 accepts the READ and the
       WRITE in consecutive cycles
