Formal proofs
=============

The proofs run SymbiYosys on one unit at a time. Each unit sits in a harness
under ``formal/`` that drives its inputs freely, except where the contract of
the neighbouring units on the Unit boundaries page restricts them, and that
states one invariant of the requirements as properties. The harness also
models what the unit cannot see (the L2 for the drain, the core for the load
queue) from the Interface specification, never from the RTL of the unit.

You run every proof with::

   make formal

The target runs every task of every ``.sby`` file under ``formal/`` in turn,
at one solver process a task, writes each log to
``build/formal/<file>-<task>.log`` and fails when any task fails, ends in an
error or reaches its time limit (420 s for the drain, 900 s for the LQ). One
task runs by itself with::

   cd formal && sby -f lq.sby -d ../build/formal/lq-complete complete

Each property is written twice in its harness. With ``FORMAL`` defined (the
proofs) it is a clocked ``assert property`` of one expression, the form that
Yosys proves. Without it the same rule is a concurrent assertion with
``disable iff`` and an implication, for a simulator.

Configuration
-------------

The units are elaborated with ``CslCfgFormal``: two banks, a 4-entry STB1,
an 8-entry STB2, an 8-entry LQ and two MSHRs. The drain harness replaces the
two drain entries of ``CslCfgFormal`` by four. With two entries the drain
takes stores only when it is empty, so no store could ever merge into an
entry written earlier. Every other field stays as in ``CslCfgFormal``
(``drain_timeout`` = 16).

Results
-------

Every figure below was measured by running each task with the command that
``make formal`` uses, on a machine shared with other jobs (load average near
45), so the times are wall-clock times under load. A bounded check
(BMC) proves that no trace of at most the stated number of cycles from reset
violates the property. It is not a proof for longer traces.

.. list-table::
   :header-rows: 1
   :widths: 24 10 24 14 14 14

   * - Properties (task)
     - Unit
     - Invariant
     - Kind and depth
     - Result
     - Time
   * - ``p_once``, ``p_byte_order``, ``p_pair_order``, ``p_landed``
       (``drain rvwmo_line``)
     - csl_drain
     - Every committed store reaches the L2 exactly once, in program order
       per line
     - BMC, 8 cycles
     - pass
     - 117 s
   * - the same (``drain rvwmo_fence``)
     - csl_drain
     - Stores on either side of a barrier reach the L2 in program order
     - BMC, 8 cycles
     - pass
     - 114 s
   * - the same (``drain tso``)
     - csl_drain
     - In TSO, stores reach the L2 in global program order
     - BMC, 8 cycles
     - pass
     - 132 s
   * - ``c_pair_written``, ``c_younger_landed`` (``drain cover``)
     - csl_drain
     - Reachability of the drain properties
     - cover, 8 cycles
     - both reached (steps 5 and 7)
     - 64 s
   * - ``p_complete_checked``, ``p_complete_once``, ``p_allocate_free``
       (``lq complete``)
     - csl_lq
     - No forwarded value retires unchecked
     - BMC, 10 cycles
     - pass
     - 306 s
   * - ``p_flush_keeps_older`` (``lq flush``)
     - csl_lq
     - A flush keeps every load older than its LQ id
     - BMC, 12 cycles
     - pass
     - 333 s
   * - ``p_event_ready``, ``p_ready_held``, ``p_replay_bound``
       (``lq replay``)
     - csl_lq
     - A replayed load reaches E2 within the stated bound
     - BMC, 12 cycles
     - pass
     - 90 s
   * - ``c_split_complete``, ``c_late_grant`` (``lq cover``)
     - csl_lq
     - Reachability of the LQ properties
     - cover, 15 cycles
     - both reached (steps 12 and 7)
     - 383 s

The depth counts cycles from the reset cycle on, so a depth of 8 covers the
reset cycle and seven cycles of traffic. The STB2 check answers a load in
cycle 6, three cycles after its E3 record, so a checked load completes later
than in a harness that answers in cycle 4. The ``lq complete`` task is
therefore bounded at 10 cycles, because its eleventh cycle did not finish
within 900 s, and ``lq cover`` needs 13 cycles to reach a split completion.

Store drain
-----------

The harness (``formal/csl_drain_formal.sv``, ``formal/drain.sby``) watches
two bytes of memory and two committed stores. The bytes are fixed, free
inputs. The first watched store is the first store that covers the first
byte in a cycle where the free input ``pick_first_i`` of its slot is
asserted, and the second is chosen the same way, strictly later in program
order. Every store carries in each data byte its age against the two watched
stores (older, watched or younger), in bits 1:0 and 3:2. The drain never
reads store data, so the tags lose no generality. The L2 model keeps the tag
last written to each watched byte, in the order in which the drain's WRITEs
are accepted, because the L2 performs this LSU's writes in that order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_once``
     - The first watched store is carried by at most one WRITE.
   * - ``p_byte_order``
     - A WRITE never puts an older store into a byte than the store it
       already holds.
   * - ``p_pair_order``
     - Once the L2 holds the second watched store (or a younger store) in
       its byte, it holds the first watched store (or a younger store) in
       its byte. In task ``rvwmo_line`` the two stores are in one line, in
       task ``rvwmo_fence`` they may be in any lines and the property
       applies when a store with ``barrier`` set lies between them, and in
       task ``tso`` they may be in any lines.
   * - ``p_landed``
     - Whenever ``acked_o`` is high, each watched byte in the L2 holds the
       youngest committed store that covers it.

Together these are the invariant of the requirements projected onto any two
bytes. A store that is lost and overwritten by a younger store in a later
WRITE cannot be told apart at the L2 from one merged into the same entry, so
it is caught only through one of its other bytes.

The environment follows the contract of STB2 and the L2:

* stores are presented in program order, slot 1 only with slot 0;
* ``write_ack_i`` acknowledges only WRITEs accepted earlier, at most 255 of
  them outstanding;
* ``query_valid_i``, ``query_line_i`` and ``write_ready_i`` are free;
* ``tso_i`` is fixed per task.

The drain tasks are bounded at 8 cycles from reset, because the solver needs
several minutes for each further cycle. Within 8 cycles the drain fills its
four entries, merges, writes under pressure, on a barrier and on a line
query, and takes acknowledgements. The timeout write (16 idle cycles) is not
reached.

To keep the solver within its time, the watched bytes lie in the first
granule of their line and every store and query uses one of two lines. Stores
still write any granule. The drain handles every byte position and every
line alike, so this hides no path of its logic, but a fault that depends on
the value of a line address bit above bit 6 would be missed.

The harness was tried on two deliberate test bugs, each applied to a copy of
``csl_drain.sv`` and never to the product:

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Deliberate test bug
     - Task
     - Result
   * - In TSO mode a store merges into any open entry of its line, not only
       the youngest entry
     - ``tso``
     - ``p_pair_order`` fails at step 6
   * - An entry closed by a newer entry or a barrier still takes stores
       (``!closed_q[i]`` removed from ``open_match``)
     - ``rvwmo_line``
     - not caught within 8 cycles

The second bug survives because, at four entries, the drain takes stores
only while at most two entries are valid, and a barrier keeps the head entry
in its write, which leaves no closed entry that a store could reach. This
was argued by hand and not proven.

Load queue
----------

The harness (``formal/csl_lq_formal.sv``, ``formal/lq.sby``) models the core
side of the LQ: it records every allocation, completion, commit and flush,
keeps program order by distance from its own head pointer, and models the
slices as free E3 records under the rules below. ``csl_lq_redispatch`` is
replaced by free outputs, because Yosys cannot read its assertions (see Not
proven), and so is ``csl_lq_snoop``, whose probe search none of these
properties concerns. The redispatch request, the cause clearing and the
probe squashes are therefore unconstrained, which only adds behaviour. The probe inputs are held idle and
SSBD is off, and STB2 gives a release decision for every translated load in
cycle 4, as the Unit boundaries page states.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_complete_checked``
     - A completion without an exception names a live load whose every part
       had, in its latest access, a DTLB hit without a fault, a cache hit
       and a passing STB2 check. This is the LQ's share of "no forwarded
       value retires unchecked", because a load retires only after it
       completes.
   * - ``p_complete_once``
     - A load completes once.
   * - ``p_allocate_free``
     - Dispatch never gets an LQ id that is still in use.
   * - ``p_flush_keeps_older``
     - A flush never removes a load that is older than ``flush_i.lq_id``.
   * - ``p_event_ready``
     - A waiting part whose event occurs in cycle *e* (fill, free MSHR, walk
       end, or ``visible_sq_id`` passing its store) is ready in cycle
       *e* + 1.
   * - ``p_ready_held``
     - A ready part stays ready until its replay is granted, unless its load
       is removed, halted or gets a slice result.
   * - ``p_replay_bound``
     - A part that became ready in cycle *e* + 1 is granted a replay slot no
       later than cycle *e* + 2 + *n*, so it is in E2 by *e* + 3 + *n*, the
       bound of the Design page. *n* counts the cycles in which its bank
       withheld ``replay_ready_i`` (a higher-ranked source took the slot),
       gave the slot to an older replay, to the other part of the same
       load or to a woken load, or in which the flush of the cycle withheld
       a woken load.

The harness checks the replay bound for one watched part, chosen by the
fixed free inputs ``watch_entry_i`` and ``watch_part_i``, so it holds for
every part. The environment follows the contract of the core and the
slices:

* the ROB id of a load equals its LQ id, so that a completion names its
  entry;
* dispatch sends loads, LR and operations without an LQ entry, never an AMO
  (the atomics unit completes AMOs), and never in a flush cycle;
* commit retires only completed loads from the head, never in a cycle with
  ``redispatch_valid_o`` high or with a flush;
* a flush names a live load or the tail, also when the queue is full;
* a part reaches E3 once from issue and then once after each replay grant,
  a return only after its grant, a second part only for a split load, and
  one access of a load at most per cycle;
* a check answer comes in cycle 6 and names a load whose E3 record two
  cycles earlier read the cache;
* wake-ups, walk ends, ``mshr_freed_i``, ``visible_sq_id_i``, miss answers
  and ``replay_ready_i`` are free.

The flush task once failed at step 5: after eight loads in two groups, a
flush to LQ id 0x100, the tail of the full queue, removed entry 0. The head
and the tail of a full queue share an index with opposite wrap bits, and
``lq_older`` called the head younger than the tail. The LQ now compares its
entries with flush points through ``lq_entry_older``, and the task passes.

Not proven
----------

* No proof is unbounded. abc pdr ran for 10 minutes on the drain harness
  without an answer and was not tried on the LQ. k-induction was not run,
  because it would need invariants of the internal state of each unit,
  which were not written.
* The drain is checked at four entries for 8 cycles and the LQ at eight
  entries for 12 cycles. Faults that need a longer trace, a fuller drain or
  the drain timeout are outside these checks.
* The STB2 side of the third invariant (a check passes only when no older
  invisible store overlaps the load) and the STB2 commit path into the drain
  are not proven. STB2 has no harness yet.
* No proof covers STB1, so none uses the 4-entry STB1.
* The bank's part of the replay bound (that a higher-ranked source really
  takes every slot that ``replay_ready_i`` withholds) lives in
  ``csl_dbank_arb`` and is not proven, nor is the completion within five
  cycles of E2.
* The drain's behaviour across a change of ``tso_i`` is not proven, because
  each task fixes the mode.
* ``csl_lq_snoop`` is not part of any proof. The LQ unit testbench checks
  the probe search against its reference model.
* ``csl_lq_redispatch`` is not part of any proof. Its assertions use
  ``$stable`` and ``$onehot0`` outside the ``SYNTHESIS`` guard that the other
  units use, and Yosys refuses them.
* The concurrent forms of the properties compile, but no simulation
  testbench drives the harnesses yet, so they have not been run in the
  simulator.
