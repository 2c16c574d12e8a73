Formal proofs
=============

Three of the invariants of the requirements are proved with SymbiYosys on
the units that carry them. Each unit, or a chain of units, sits in a harness
under ``formal/`` that drives its inputs freely, except where the contract of
the neighbouring units on the Unit boundaries page restricts them, and that
states the invariant as properties. A harness models what its units cannot
see (the core, the L2, the mode register) from the Interface specification,
never from the RTL under proof.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Proofs
   * - 1. Every committed store reaches the L2 exactly once, in program order
       per line, and in global program order under TSO
     - ``store_path`` (STB2 commit to the L2 request port) and ``drain``
   * - 3. No forwarded value retires unchecked
     - ``stb1`` (a forwarded byte names the store it came from), ``check``
       (the STB2 check passes a byte only from the youngest older store or
       from memory), ``bank_load`` (the bank returns each byte from the
       source that its E3 record names, and no stale cache byte) and ``lq
       complete`` (a load completes only after its check passed)
   * - 4. A replayed load completes within a stated bound
     - ``lq_bound`` (unbounded) and ``bank_slot``
       (the bank grants a waiting replay within the slots that the LQ
       proof leaves to it)

Running the proofs
------------------

You run every proof with::

   make -j4 formal

Each task of each ``.sby`` file is a make target of its own
(``formal-<file>-<task>``, for example ``formal-store_path-line``), so
``-j`` runs tasks side by side. ``formal/run_task.py`` runs one task, writes
its log to ``build/formal/<file>-<task>.log`` and passes only when sby
reports PASS. A failed property, an undecided proof (UNKNOWN), an error, the
task's own timeout, a wall-clock limit of that timeout plus 300 s and a
missing log or status file all fail the target. One task runs by itself
with::

   python3 formal/run_task.py store_path line

``formal/test_formal.py`` runs each task as one pytest case, so a test
runner can pack the proofs beside the simulations::

   python3 -m pytest -p no:cacheprovider formal/test_formal.py -n 4

Tasks that are known not to pass are listed in ``KNOWN_FAILURES`` in
``formal/run_task.py`` with their reason. ``make formal`` leaves them out,
and their pytest cases are expected failures that turn into a failure when
they start to pass.

Each property is written twice in its harness. With ``FORMAL`` defined (the
proofs) it is a clocked ``assert property`` of one expression, the form that
Yosys proves. Without it the same rule is a concurrent assertion with
``disable iff`` and an implication, for a simulator. Note that Yosys samples
a clocked assertion or assumption at the clock edge, so a failure reported
at step *k* shows the values of step *k* - 1 in the trace.

Configuration
-------------

The units are elaborated with ``CslCfgFormal``: two banks, a 4-entry STB1,
an 8-entry STB2, an 8-entry LQ, two MSHRs and five drain entries, with
``drain_timeout`` = 16. Five entries are the smallest drain that
``csl_drain`` accepts, because a smaller one can refuse the second part of a
store split inside one line forever (see Drain on the Design page). Every
harness, the drain's included, uses ``CslCfgFormal`` as it is.

Results
-------

The CPU column gives two figures for each task: its CPU seconds in the
clean CI run of commit c1b270d (``dv/durations.csv``), and its CPU seconds
in a run of sby on the same file and task, as ``formal/run_task.py`` starts
it, on six of the eight cores of a machine shared with other jobs, at a
load average between 20 and 33. The store path and drain tasks were run
again with five drain entries at a load average between 10 and 20 (see
Drain size below). "not run" means that the task did not
change and was not run again. Wall-clock times were two to four times the
CPU times. A bounded check (BMC) proves that no
trace of at most the stated number of cycles from reset violates the
property. It is not a proof for longer traces. A proof by k-induction holds
for traces of every length. A cover task passes only when it reaches every
cover point within its depth.

.. list-table::
   :header-rows: 1
   :widths: 17 30 20 19 14

   * - Task
     - Properties
     - Kind, depth and engine
     - Result
     - CPU s, CI run of c1b270d and here
   * - ``store_path line``
     - ``p_path_once``, ``p_path_byte_order``, ``p_path_committed``,
       ``p_path_pair_order`` (bytes in one line), ``p_path_landed``,
       ``p_path_tags_fit``
     - BMC, 13 cycles, smtbmc bitwuzla
     - pass
     - 105 / 51
   * - ``store_path order``
     - the same, bytes in either line, starting in TSO
     - BMC, 13 cycles, smtbmc bitwuzla
     - pass
     - 132 / 52
   * - ``store_path stream``
     - the same, bytes in either line, starting in RVWMO, in the stream
       environment
     - BMC, 16 cycles, smtbmc bitwuzla
     - pass
     - 237 / 117
   * - ``store_path cover``
     - ``c_path_split_joined``, ``c_path_behind_written``,
       ``c_path_pair_written``, ``c_path_landed_after_switch``,
       ``c_path_after_split_written``, in the stream environment
     - cover, 16 cycles, smtbmc bitwuzla
     - all five reached (steps 11, 14, 15, 15 and 15)
     - 137 / 70
   * - ``drain rvwmo_line``
     - ``p_once``, ``p_byte_order``, ``p_pair_order``, ``p_landed``
     - BMC, 8 cycles, smtbmc bitwuzla
     - pass
     - 108 / 24
   * - ``drain rvwmo_fence``
     - the same, ordered by a barrier or TSO
     - BMC, 8 cycles, smtbmc bitwuzla
     - pass
     - 111 / 24
   * - ``drain tso``
     - the same, starting in TSO
     - BMC, 8 cycles, smtbmc bitwuzla
     - pass
     - 105 / 24
   * - ``drain cover``
     - ``c_pair_written``, ``c_younger_landed``
     - cover, 8 cycles, smtbmc yices
     - both reached (steps 5 and 7)
     - 54 / 25
   * - ``drain progress_line``
     - ``p_split_progress``, split stores inside one line, eight lines
     - BMC, 12 cycles, smtbmc bitwuzla
     - pass
     - not in that run / 6
   * - ``drain progress``
     - ``p_split_progress``, split stores also across a line boundary,
       four lines
     - BMC, 16 cycles, smtbmc bitwuzla
     - pass
     - not in that run / 11
   * - ``check bytes``
     - ``p_check_pass``, ``p_check_fail``, ``p_check_wait``
     - k-induction, k = 6, smtbmc bitwuzla
     - proved
     - 19 / not run
   * - ``stb1 forward``
     - ``p_stb1_pairs``, ``p_stb1_covers``
     - BMC, 7 cycles, abc bmc3
     - pass
     - 42 / not run
   * - ``lq complete``
     - ``p_complete_checked``, ``p_complete_once``, ``p_allocate_free``
     - BMC, 9 cycles, smtbmc bitwuzla
     - pass (the 10-cycle run ended at its time limit after 232 CPU s)
     - 96 / 56 (85 with abc bmc3)
   * - ``lq flush``
     - ``p_flush_keeps_older``
     - BMC, 12 cycles, smtbmc bitwuzla
     - pass
     - 86 / not run
   * - ``lq cover_split``
     - ``c_split_complete``, with the cover's own assumptions below
     - cover, 15 cycles, smtbmc bitwuzla
     - reached at step 14
     - not run / 28
   * - ``lq cover_grant``
     - ``c_late_grant``
     - cover, 8 cycles, smtbmc boolector
     - reached at step 7
     - 33 / not run
   * - ``lq cover_miss``
     - ``c_miss_fail``
     - cover, 8 cycles, smtbmc boolector
     - reached at step 7
     - not run / 20 (at a load average of 6)
   * - ``lq_bound bound``
     - the replay properties and the ``h_`` helpers
     - k-induction, k = 6, smtbmc yices
     - proved
     - 62 / not run
   * - ``bank_slot bound``
     - ``p_lq_replay_lost``, ``p_lq_run_lost``, ``p_sq_replay_lost``,
       ``p_sq_run_lost``, ``p_wake_lost`` and the ``h_`` helpers
     - k-induction, k = 8, smtbmc yices
     - proved
     - 2 / not run
   * - ``bank_slot cover``
     - ``c_lq_lost``, ``c_sq_lost``, ``c_wake_lost``, ``c_run_lost``,
       ``c_back_aged``, ``c_run_turn``, ``c_sq_run_lost``
     - cover, 12 cycles, smtbmc yices
     - all reached (steps 4 to 9)
     - 3 s
   * - ``bank_load data``
     - ``p_bank_stb1_byte``, ``p_bank_cache_byte``
     - BMC, 11 cycles, smtbmc yices
     - pass
     - 7 / not run
   * - ``bank_load fresh``
     - ``p_bank_fresh``
     - BMC, 10 cycles, smtbmc yices
     - pass
     - 226 / not run
   * - ``bank_load cover``
     - ``c_bank_fill_read``, ``c_bank_store_read``, ``c_bank_written_read``
     - cover, 12 cycles, smtbmc yices
     - all reached (steps 8, 9 and 10)
     - 20 / not run

In the CI run of c1b270d the 21 tasks took 1,749 CPU s together, against
a budget of about 1,500 CPU s for the formal step and a target of 1,400.
Four changes have been made since. The three BMC tasks of the drain moved
from abc bmc3 to smtbmc bitwuzla, ``lq complete`` moved from abc bmc3 to
smtbmc bitwuzla (56 CPU s against 85, in two runs side by side), ``lq
cover_split`` moved from smtbmc boolector to smtbmc bitwuzla (72 CPU s
against 102, in two runs one after the other), and the bounded ``lq
replay`` task was dropped (see below). Taking the figures measured here for
the changed tasks and the CI figures for the rest, the 20 tasks add up to
about 1,470 CPU s. In the clean CI runs of commits 8c4a363 and 530c6ab,
each on six cores beside a two-core run, they took 1,522 and 1,376 CPU s.

Drain size
~~~~~~~~~~

The drain of ``CslCfgFormal`` grew from two entries to five, and the drain
harness, which had used four, now uses the same five. The table gives each
task at the old and the new size, the two runs of a row side by side, at a
load average between 10 and 20, with the harness and engine changes listed
below it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Task
     - Old size, CPU s
     - Five entries, CPU s
   * - ``store_path line``
     - 63
     - 51
   * - ``store_path order``
     - 61
     - 52
   * - ``store_path stream``
     - 127
     - 117
   * - ``store_path cover`` (three covers, then five)
     - 52
     - 70
   * - ``drain rvwmo_line``
     - 17
     - 24
   * - ``drain rvwmo_fence``
     - 18
     - 24
   * - ``drain tso``
     - 19
     - 24
   * - ``drain cover``
     - 17
     - 25
   * - ``drain progress_line`` (new)
     - none
     - 6
   * - Sum
     - 374
     - 393

The sum rises by about 5 %. Scaled in that proportion, the CI figures of
these tasks (989 CPU s in the run of c1b270d) grow by about 50 CPU s, which
puts the estimate for the formal step at about 1,520 CPU s, at the budget
of about 1,500. This estimate has not been measured in CI. With five entries
and the harnesses unchanged, ``line`` took 93 CPU s against 68, ``order``
84 against 65, ``stream`` 242 against 121 and ``cover`` 116 against 54, in
runs one after the other rather than side by side. These changes brought
the store path back:

* the tags use six bits of each data byte (``stream`` 231 CPU s against
  242, in runs one after the other);
* the stream environment dispatches at most two stores a cycle (172
  against 231, in runs twelve minutes apart);
* the stream environment watches byte 0 and byte 0 or 1 of the granule
  (153 against 177, side by side);
* ``line`` and ``order`` moved from abc bmc3 to smtbmc bitwuzla (47 against
  61 and 51 against 80, side by side).

The engines below were also tried, on the tasks of the Results table, and
were slower or not better:

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Task
     - Engine
     - Outcome
   * - ``drain rvwmo_line``
     - smtbmc yices
     - stopped in step 7 of 8 after 120 s, when bitwuzla had finished
   * - ``drain rvwmo_line``
     - btor btormc
     - stopped at bound 7 after 81 CPU s, with one of four properties done
   * - ``drain cover``
     - smtbmc bitwuzla
     - passed in 59 CPU s, against 54 s with yices in the CI run
   * - ``store_path line``
     - smtbmc yices
     - stopped in step 12 of 13 after 13 minutes, when abc bmc3 had
       finished in 4 minutes
   * - ``store_path stream``
     - smtbmc yices
     - stopped after 9 minutes in the first steps
   * - ``bank_load fresh``
     - smtbmc bitwuzla
     - stopped in step 8 of 10 after 170 CPU s in the solver alone
   * - ``bank_load fresh``
     - abc bmc3
     - stopped after 197 CPU s in the conversion to an AIG, before the
       solver started
   * - ``bank_load fresh``
     - smtbmc yices, with ``flatten`` before ``prep``
     - stopped after the first Yosys stage took 61 CPU s, against 56 s
       without ``flatten``
   * - ``lq flush``
     - smtbmc yices
     - stopped in step 10 of 12 after 148 s, when bitwuzla had passed all
       12 steps in 77 s (81 CPU s)
   * - ``store_path stream``, five drain entries
     - abc bmc3
     - stopped in step 13 of 16 after 134 s in that step alone, when
       bitwuzla had passed all 16 steps in 242 CPU s
   * - ``store_path stream``, five drain entries
     - smtbmc boolector
     - stopped in step 13 of 16 after more than five minutes in that step
   * - ``store_path stream``, five drain entries
     - smtbmc bitwuzla without ``--presat``
     - passed in 229 CPU s, against 231 with it
   * - ``store_path stream``, five drain entries
     - smtbmc bitwuzla on a bit-level model (``techmap``, ``opt -fast`` and
       ``opt_clean`` after ``prep``, which drop the unused data bits)
     - stopped in step 9 of 16 after 282 s
   * - ``store_path stream``, five drain entries
     - smtbmc bitwuzla, with at most one MODE write in a trace
     - stopped in step 15 of 16 after about five minutes, later than the
       run with at most two stores per dispatch group had passed
   * - ``drain progress_line``
     - abc pdr, to prove it for every length
     - stopped without a result after 400 s
   * - ``drain tso``, five entries
     - abc bmc3 and smtbmc yices
     - passed in 48 and 348 CPU s, against 24 with bitwuzla
   * - ``drain cover``, five entries
     - smtbmc bitwuzla
     - passed in 25 CPU s, against 27 with yices, side by side

About 100 CPU s of ``bank_load fresh`` are spent in Yosys reading and
preparing the bank (mostly ``check`` and ``opt_clean``), before the solver
starts. ``abc pdr`` was tried earlier on ``store_path line`` and ``lq
flush`` and was stopped without a result after about two and five minutes.

With every input free and two drain entries, ``store_path line`` took 15 s
up to step 11 and 124 s up to step 12 in abc bmc3, so each further cycle
costs several times
the one before. A 14-cycle check of the store path with every input free
would take several times the whole formal budget, and the tasks stay at
13 cycles.

The depth counts cycles from the reset cycle on, and Yosys reports a
property one cycle after the cycle it samples. In the store path harness a
store passes dispatch, E3, completion three cycles later, commit, write-out,
the drain and the L2 port's request register before the L2 accepts it, so
the first WRITE reaches the L2 in cycle 11 in every cover trace. The ``line``
and ``order`` tasks, with every input free, stop at 13 cycles and check the
first WRITEs after reset. The ``stream`` task reaches further because its
environment leaves out backpressure, flushes and READs (see Store path).
In the cover trace of ``c_path_behind_written``, two stores are dispatched
in cycle 2 and one in cycle 3, the two oldest leave STB2 together in cycle
9, the third, which is watched, leaves in cycle 10, a fence barrier has the
drain write its entries, and the L2 accepts the WRITE of the watched store
in cycle 13. In the cover trace of ``c_path_after_split_written``, a store
split inside line 0 is dispatched in cycle 2 and committed in cycle 8. Its
first part enters the drain in cycle 9 and its second part joins it in cycle
10, the watched store dispatched in cycle 4 enters in cycle 11 beside a
fence barrier, and the L2 accepts the WRITE of the split store in cycle 13
and that of the watched store in cycle 14. At 16 cycles the ``stream`` task
therefore checks a store committed behind two older ones, and one committed
behind a store split inside one line, through to its WRITE, and the landing
(``p_path_landed``) of a store that left STB2 in slot 1 beside an older one
(see Deliberate test bugs). The ``line`` and ``order`` tasks end before any
WRITE of a store behind a split store. The landing of a store behind two
older ones was first reached at step 17, with two drain entries, by a cover
of 22 cycles that was run once and is not part of the task set, so no task
checks it.

The bounded ``lq replay`` task (11 cycles, smtbmc bitwuzla, 74 CPU s in the
CI run of c1b270d) was dropped, because ``lq_bound`` reads the same harness
in the same environment (``CHECK_BOUND`` adds helper assertions only) and
proves the same three properties for traces of every length.

Every sby timeout is a wall-clock limit, set for this loaded machine. With a
core to itself, each task needs about its CPU time.

Store path
----------

The harness (``formal/csl_store_path_formal.sv``, ``formal/store_path.sby``)
contains STB2, the drain and the L2 port, connected as in ``csl_lsu``, and
the mode switch sequence of ``csl_ctl`` as a model
(``formal/csl_switch_env.sv``, written from Mode switches on the Design
page). It drives the core side of STB2 (dispatch, E3 records of store parts,
commit and flush), the write buffers' ready, fence barriers and MODE writes,
and models the L2.

Every store carries a program order tag (1, 2, ... in dispatch order, 0 is
the initial memory) in the low six bits of each data byte, and the upper two
bits are 0. STB2, the drain and the L2 port never read store data, so the
tags lose no generality, except that a fault confined to the two upper bits
of a byte would be missed. ``p_path_tags_fit`` checks that no task
dispatches enough stores to wrap the tag. Two bytes of memory are
watched, each in the first granule of line 0 or 1. The first watched store
is a committed store that covers the first byte, picked at its commit by the
free input ``pick_first_i``, and the second is picked the same way among the
stores committed after it. The L2 model keeps the tag last written to each
watched byte, in the order in which the L2 accepts WRITEs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_path_once``
     - The first watched store is carried to the L2 by at most one WRITE.
   * - ``p_path_byte_order``
     - A WRITE never puts an older store into a byte than the store it
       already holds.
   * - ``p_path_committed``
     - A WRITE never puts a store into a byte that is younger than the
       youngest committed store covering it.
   * - ``p_path_pair_order``
     - Once the L2 holds the second watched store (or a younger store) in
       its byte, it holds the first watched store (or a younger store) in
       its byte. In task ``line`` the two bytes are in one line. In tasks
       ``order`` and ``stream`` they may be in either line and the rule
       applies when a fence
       barrier or a switch barrier was placed after the first store had left
       STB2 and before the second did, or when TSO applied as the second
       store left STB2.
   * - ``p_path_landed``
     - Whenever the drain reports every WRITE acknowledged
       (``acked_o``) and STB2 holds no committed store, each watched byte in
       the L2 holds the youngest committed store that covers it.

The environment follows the contracts of the Unit boundaries page:

* dispatch sends stores (``MEM_STORE``), split or not, only while STB2 is
  ready and never in a flush cycle, and the ROB id of a store is its SQ id;
* each part of a live store reaches E3 once, from the second cycle after its
  dispatch, with a DTLB hit and any mask, address and granule in lines 0 and
  1;
* commit retires only completed stores, oldest first, at most two a cycle;
* a flush names an uncommitted store or the tail;
* ``barrier_i`` is free except between the two parts of a split store;
* a MODE write may come in any cycle with either mode, and the switch
  sequence then arms, tracks and places its barrier as ``csl_ctl`` does;
* the write buffers' credit (``wb_credit_i``, any free count from 0 to
  the write-buffer size in every cycle), the drain's line query, READ
  requests (held until taken), ``l2_req_ready_i`` and WRITE_ACKs of
  accepted WRITEs are free, and the link stays up once it is up.

The write buffers are represented by their credit. A buffer takes every
store that its credit admitted, so ``wb_ready_i`` of ``u_stb2`` is tied
high. Any sequence of free counts admits every behaviour of the real
buffers. No SC, AMO, probe, fill or DTLB miss is driven, and the STB2 load
check is left out (a black box, because its outputs go to the LQ only).

Tasks ``line`` and ``order`` drive every input as listed. Task ``stream``
and the covers run in a narrower environment (parameter ``Stream``), so that
the solver reaches stores further down a stream of stores:

* the L2 takes every request in the cycle it is offered
  (``l2_req_ready_i`` high);
* every write buffer reports its full credit;
* no flush, READ or line query comes;
* a dispatch group holds at most two stores;
* the first watched byte is byte 0 of its granule and the second is byte 0
  or 1.

Each of these is one behaviour that the contracts allow, so the narrower
environment admits a subset of the traces of the full one. It leaves out
backpressure from the L2 and the write buffers, flushes, dispatch groups
of three or four stores and the other byte lanes, which ``line`` and
``order`` keep. STB2, the drain and the L2 port handle every byte lane
alike. E3,
commit, fence barriers, MODE writes, the link and the WRITE_ACKs stay as
free as in ``order``. ``stream`` starts in RVWMO, so a pair is ordered by a
barrier or by a switch to TSO.

The covers show that the properties of ``stream`` are exercised:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover
     - Reached state
   * - ``c_path_pair_written``
     - The L2 holds both watched stores, in bytes of different lines, and
       the pair was ordered by a barrier or TSO.
   * - ``c_path_landed_after_switch``
     - Every WRITE is acknowledged after the first watched store was
       written, in the mode that the reset did not select.
   * - ``c_path_behind_written``
     - The L2 accepts the WRITE of the first watched store, which was
       committed behind at least two older stores.
   * - ``c_path_split_joined``
     - The second part of a store split inside one line joins its first
       part in the drain.
   * - ``c_path_after_split_written``
     - The L2 accepts the WRITE of the first watched store, which was
       committed behind a store split inside one line.

The harness attaches at the STB2 commit and write-out interface (the
``drain_*``, ``wb_*`` and ``visible_sq_id_o`` ports) and at the L2 request
port. A change between the STB2 head and the write buffers changes the
``wb_credit_i`` and ``wb_ready_i`` connections of ``u_stb2`` in the
harness, and the store path and drain tasks must then be run again.

Store drain
-----------

The harness (``formal/csl_drain_formal.sv``, ``formal/drain.sby``) watches
two bytes of memory and two stores presented to the drain alone, with the
five entries of ``CslCfgFormal``. The bytes are fixed, free inputs. The first watched store is the
first store that covers the first byte in a cycle where the free input
``pick_first_i`` of its slot is asserted, and the second is chosen the same
way, strictly later in program order. Every store carries in each data byte
its age against the two watched stores (older, watched or younger), in bits
1:0 and 3:2. The L2 model keeps the tag last written to each watched byte,
in the order in which the drain's WRITEs are accepted, because the L2
performs this LSU's writes in that order.

The harness follows the STB2 head as STB2 gives it: every store gets the SQ
id that follows the one before it, a split store sends its second part (at
the next granule, with the same SQ id) in the same cycle as its first part
or later, and ``stb2_head_i`` stays on a split store until both parts
have left. Fence barriers (``barrier_i``) are free except between the two
parts of a split store, and MODE writes drive the switch sequence model,
which arms the drain, tracks a switch point that is up to eight stores ahead
of the head, places the switch barrier and drives ``tso_i``.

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
       its byte. In task ``rvwmo_line`` the two stores are in one line. In
       tasks ``rvwmo_fence`` and ``tso`` they may be in either line, and the
       rule applies when a fence or switch barrier was placed between them
       or when TSO applied as the second store arrived. Task ``tso`` starts
       in TSO and ``rvwmo_fence`` in RVWMO. Both switch freely.
   * - ``p_landed``
     - Whenever ``acked_o`` is high, each watched byte in the L2 holds the
       youngest committed store that covers it.

Together these are the invariant of the requirements projected onto any two
bytes. A store that is lost and overwritten by a younger store in a later
WRITE cannot be told apart at the L2 from one merged into the same entry, so
it is caught only through one of its other bytes.

The ``rvwmo_fence`` task passes. An earlier version of the drain failed
``p_pair_order`` at step 7, in this case. The drain runs in RVWMO, and in
cycle 3 the first watched store (line 1) and the first part of a split store
(line 0) arrive, and that part merges into an older open entry of line 0. A
MODE write puts TSO in force from cycle 4, when the second part arrives in
slot 0 and joins that entry, and the second watched store, also in line 0,
arrives in slot 1. Slot 1 followed slot 0 into the joined entry, so that
entry was written before the first watched store. The drain now opens a new
entry for slot 1 under TSO unless the joined entry is the youngest, and
``a_merge_tso_slot1`` checks the merge target of slot 1 under TSO. The drain
unit testbench runs the same sequence as ``test_join_switch``.

To keep the solver within its time, the watched bytes lie in the first
granule of their line and every store and query uses one of two lines
(parameter ``LineBits`` gives the number of line bits that may vary). Stores
still write any granule. The drain handles every byte position and every
line alike, so this hides no path of its logic, but a fault that depends on
the value of a line address bit above bit 6 would be missed.

The ``progress`` tasks check that a split store can always enter the drain:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_split_progress``
     - While the second part of a split store waits in STB2 (the head names
       the store), the drain takes stores or offers a WRITE. A state that
       breaks it cannot be left, because the head entry waits for that part
       and the count can only fall by a WRITE of the head.

Task ``progress_line`` keeps both parts of every split store in one line
(parameter ``SplitInLine``) and lets stores use eight lines. It passes at 12
cycles with five entries. With three or four entries (run once on a copy of
the drain with the elaboration check removed) it fails at step 5: a store
of line 2 and the first part of a store of line 0 enter together, the first
part merges into the open head entry of line 0, and with the count above
``drain_entries`` - 2 the drain refuses the second part. ``abc pdr`` was
tried on ``progress_line`` to close it for every length and was stopped
without a result after 400 s.

Task ``progress`` lets split stores cross a line boundary, with four lines,
and passes at 16 cycles. An earlier version of the drain failed it at step
6, because its head entry also waited for the second part of a store that
crosses into the next line. In cycle 2 a store of line 2 opened entry 0
and the first part of store A opened entry 1. In cycle 3 the second part of
A opened entry 2, and beside it the first part of store B, which crosses
from line 2 into line 3, merged into entry 0, so the head waited for B. In
cycle 4 the second part of B opened entry 3 and the first part of store C,
also in line 2, merged into entry 0 again. The head then waited for C with
four entries held, and the drain never took the second part of C. The same
task with eight entries and eight lines failed at step 8. The drain now
holds the head only for a first part that is not in the last granule of
its line, and closes the head to new stores once its WRITE is due, also
while 255 WRITEs are unacknowledged (see Drain on the Design page). The
drain unit testbench runs a run of such stores as ``test_crossing_run`` and
the case of 255 unacknowledged WRITEs as ``test_outstanding_full``. Both
failed on the earlier drain. With eight entries and eight lines (run once
on a copy of the configuration, not a task) the task passes at 10 cycles,
where the earlier drain still failed at step 8.

STB2 load check
---------------

The harness (``formal/csl_check_formal.sv``, ``formal/check.sby``) drives
``csl_stb2_check`` with free STB2 state (head, number of entries, and for
every store part whether its address is known, its granule and its mask),
free stores in the written-store window and one free load a cycle on slice 0.
A reference computed from the Design page (Load check) gives, for every byte
of the load, the youngest older store that covers it, ranked by distance
from the head and then from the window. The reference is carried three
cycles to the answer in cycle 6.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_check_pass``
     - A passing answer belongs to a checked load, and each byte of the load
       took its value from STB1 with exactly the SQ id of the youngest older
       store covering it, or from the cache when no such store exists. A
       load that must wait (``skip_stb1``, or SSBD, with a covering store)
       does not pass.
   * - ``p_check_fail``
     - A failing answer that is not a wait has a wrong byte.
   * - ``p_check_wait``
     - Without SSBD, only a ``skip_stb1`` load waits, and it waits on the
       youngest older store covering any of its bytes.

The environment keeps the queue within its depth and the load's boundary
within the queue, gives a ``skip_stb1`` load no STB1 byte, and places window
stores just behind the head (or a first part of the head store) in order.
Granules are two bits wide. The other three slices are left idle, because
the four slices are copies of one generate block that share no state.

STB1 forwarding
---------------

The harness (``formal/csl_stb1_formal.sv``, ``formal/stb1.sby``) drives one
``csl_stb1`` of four entries with free allocations, translations, searches,
write-outs, flushes and purges, with SQ ids of four bits and VA and PA
granules of two bits. Every allocated store carries its SQ id in each data
byte. The harness keeps, for every store part (SQ id and VA granule), the
mask, the PA, whether its translation succeeded and whether the bank marked
it as an upper part (``alloc_upper_i``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_stb1_pairs``
     - A byte forwarded from STB1 carries the data of the store whose SQ id
       is reported for it in ``fwd_o.sq_id``.
   * - ``p_stb1_covers``
     - A byte is forwarded only from a store part that covers it, was
       translated, and has the PA of the load.

The environment allows one E2 operation a cycle and may allocate a store part
again at any time, also while STB1 holds it. ``alloc_upper_i`` is free except at the start of a line
(VA granule 0), where a second part belongs to another bank. A part marked
as upper is dropped by the second write-out of its SQ id after its
allocation, and every other part by the first, whether or not a lower part
of the same store is held. The ``h_`` assertions of the harness are helper
invariants for an unbounded proof, which has not closed (see Not proven).

With these two properties, ``p_check_pass`` and ``p_complete_checked``, a
load completes with an STB1 byte only when that byte is the data of the
youngest older store, and with a cache byte only when no older store that
is not yet in its bank's write buffer covers it. The link from
``fwd_o`` through the bank into the E3 record and the E4 data, and the
write buffer's promise that every store older than ``visible_sq_id`` is
visible to E2, are not proven (see Not proven).

The task once failed at step 4 on ``h_entry_known`` after the bank took over
the marking of upper parts. The harness left ``alloc_upper_i`` undriven and
still called a part upper only when a lower part of its SQ id was held. In
the trace, SQ id 12 allocates at granule 3 as an upper part with no lower
part in STB1, and the first write-out of SQ id 12 leaves the entry valid, as
the Design page requires, while the harness had dropped it. The harness now
drives ``alloc_upper_i`` and follows the marking, and the task passes. The
two properties are unchanged.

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
       LQ's share of the bound of the Design page. *n* counts the cycles in
       which its bank withheld ``replay_ready_i`` (a higher-ranked source
       took the slot), gave the slot to an older replay, to the other part
       of the same load or to a woken load, or in which the offer register
       of the bank held such a part and withdrew it (its load halted) or
       lost it to a flush.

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
  cycles earlier was translated without a fault, whether it read the cache
  or missed;
* wake-ups, walk ends, ``mshr_freed_i``, ``visible_sq_id_i``, miss answers
  and ``replay_ready_i`` are free.

Each LQ cover point has a task of its own. ``c_split_complete`` (a split
load completes without an exception) needs a return µop, so it lies 14
cycles deep. Its task adds assumptions that keep to one legal behaviour
and leave the solver fewer choices in each cycle: dispatch uses slot 0
only, and no flush, retirement, miss answer, wake-up, walk end or freed
MSHR comes. ``c_late_grant`` (a watched part granted after a slot was taken
ahead of it) and ``c_miss_fail`` (a failed check of an access that missed
the cache names its load to the redispatch merge) run in the full
environment.

The harness reads the offer register of each bank's replay picker
(``offer_valid_q`` and ``offer_wake_q`` in ``csl_lq_replay``) and the
identifier that the picker reads from the offered entry (``offer_source``),
so it must follow that register if the picker changes. The ``lq_bound``
task also reads the rest of that register and the pointers, the held tail
window, the dispatch ready register, the entry ages and the head mask of
``csl_lq_alloc``.

The ``lq_bound`` task proves the replay properties by k-induction at
k = 6. Its ``h_`` assertions are helper invariants, which are proved with
them:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Helper
     - Rule
   * - ``h_pointers``, ``h_range``, ``h_window``
     - The head and tail of the core model are those of ``csl_lq_alloc``,
       both index an entry, and the held tail window counts up from the
       tail.
   * - ``h_occupancy``, ``h_ranked``, ``h_live``, ``h_age``, ``h_from_head``
     - The entries from the head up to the tail, and only those, are live,
       each with the id of its position, in the core model and in the LQ,
       every entry age is the distance from the head, and the head mask
       marks the entries at and above the head index.
   * - ``h_ready``
     - Dispatch is ready only while a full dispatch group fits.
   * - ``h_counts``
     - The watched part has no more excused slots than cycles waited.
   * - ``h_offer_one``, ``h_offer_uop``, ``h_offer_id``, ``h_offer_woken``
     - An offer register holds at most one part, its µop names that part,
       its id is that of the entry, and while the part stays ready the
       offer keeps the part's wake-up rank.

The two replay counters saturate at 255, so the unbounded proof checks
the bound exactly only for waits of up to 254 cycles. A longer wait
requires more than 250 slots withheld by the bank or taken ahead of the
part.

The flush task once failed at step 5: after eight loads in two groups, a
flush to LQ id 0x100, the tail of the full queue, removed entry 0. The head
and the tail of a full queue share an index with opposite wrap bits, and
``lq_older`` called the head younger than the tail. The LQ now compares its
entries with flush points through ``lq_entry_older``, and the task passes.


Bank slot arbiter
-----------------

The harness (``formal/csl_bank_slot_formal.sv``, ``formal/bank_slot.sby``)
drives ``csl_dbank_arb`` as ``csl_dbank`` does. It derives the write slot of
a fill or of a two-slot write-buffer update from the grant of the cycle
before, the fill's write cycle from the grant two cycles before, and the
woken and plain LQ offers from one LQ offer with its wake flag, and it masks
a fill request during the fill's own two slots. Every other request is free
in every cycle: issued µops, fills, probes and the probe hold of a filled
line, write-buffer updates with any two-slot and forced flags, reroutes,
STB2 replays with any pair flag, and the partner flags of a variant B
pair. The only rule of the
environment is that an issued µop arrives only in a slot promised by
``slot_allow_o`` the cycle before, which is the slice's contract. Fills and
probes are therefore not rate-limited, which admits every rate that the L2
contract and the MSHR count allow.

The bound of the Design page counts in *n* the slots given to fills, woken
loads, probes and forced write-buffer updates, and the write halves of the
fills and forced updates. The harness counts, for each replay port, the
slots that the port loses to anything else, from the cycle its offer starts
to the grant of a replay. It also counts the losses of a whole run of
offers on each port, from the first offer to the first cycle without one,
because a replay that waits behind older replays of its bank sees the whole
run. For a load, *n* also counts the older LQ replays and every STB2 replay,
so a run of LQ offers does not count the slots that STB2 replays take. A
slot that a pair replay loses because either bank of the pair refuses it is
left to the pair check of ``csl_lsu``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_lq_replay_lost``
     - The LQ port loses at most four slots between the start of an offer
       and the grant of a plain replay. The count runs on while a woken
       load stands in for the offer, and it counts the slots that the woken
       load loses too.
   * - ``p_lq_run_lost``
     - The LQ port loses at most four slots in a run of offers, however
       many replays the run grants. Slots given to STB2 replays are not
       counted.
   * - ``p_sq_replay_lost``
     - The STB2 replay port loses at most four slots between the start of an
       offer and its grant.
   * - ``p_sq_run_lost``
     - The STB2 replay port loses at most four slots for each offer in a run
       of offers, that is four for each replay the run has granted and four
       for the offer that waits. The property fails in the cycle of the
       slot lost beyond that allowance.
   * - ``p_wake_lost``
     - A woken load loses at most four slots to anything but fills and
       their write halves.

This is the limit of four that the LQ proof leaves to the bank: the LQ's
``p_replay_bound`` counts every cycle in which ``replay_ready_i`` is low or
an older part is offered as excused, and ``p_lq_run_lost`` bounds the
excused cycles that are not in *n* over the whole wait.
The four lost slots, the pick stage and the slot from grant to E2 make up
the 7 of the bound *e* + 7 + *n*. ``p_sq_run_lost`` gives the four cycles
that each other store replay adds to the store bound *e* + 8 + *n* + 4\ *j*,
whose second pick stage gives the eighth cycle.
The ``h_`` helper invariants relate the
counts to the arbiter's aging counters, its issue promise and its turn
flag, and they show more than the properties: an LQ or STB2 offer loses at
most three slots, and a run of LQ offers and a woken load at most two
(``h_run_lost``). ``h_sq_spare`` ties the allowance of a run of STB2 offers
to the count of the offer that waits.
``h_run_budget`` is the one that bounds a run: the slots lost so far, the
slots promised or about to be promised to issued µops, and an STB2 turn
left from an earlier run add up to at most three.

The ``cover`` task reaches three lost slots on the LQ and STB2 ports, two
in a run of LQ offers after a grant (``c_run_lost``) and two for a woken
load. ``c_back_aged`` grants two aged LQ replays back to back while a
reroute waits, and ``c_run_turn`` gives the aged STB2 replay its turn right
after an LQ grant in a run, which is the slot that *n* counts for a load
behind older replays. ``c_sq_run_lost`` loses three slots on an STB2 offer
that follows a grant in the same run of offers.

Bank load data
--------------

The harness (``formal/csl_bank_load_formal.sv``, ``formal/bank_load.sby``)
drives one ``csl_dbank`` of ``CslCfgFormal`` (bank 0, map of two banks, no
partner). Issued µops come only into
promised slots, loads and stores of this bank with any mask, size, SQ id,
``skip_stb1`` and ``nfs``. Fills, probes, READ notices, committed stores,
translations, flushes and STB1 purges are free, under these rules:

* a fill, a probe and a committed store are held unchanged until the bank
  takes them, and a fill names the set of its line under some alias;
* every address lies in the two alias sets 0 and 32 of the bank and under
  two tags, and the PA of a µop has the page offset of its VA;
* every store byte written into STB1 carries its SQ id with bit 7 set, and
  every fill byte, committed store byte and array byte has bit 7 clear, so
  a byte names its source;
* one watched byte (line, granule and byte, held fixed) belongs to a line
  that is filled once under one alias, never named by a READ notice, and
  written by committed stores only after that fill.

In task ``data`` the arrays (``csl_dbank_array``) and the write buffer
(``csl_dbank_wb``) are cut out and their outputs are free in every cycle,
apart from the tag bit of the bytes that they give a load. Tasks
``fresh`` and ``cover`` keep the arrays, with a macro model of two words
(``formal/fakeram7_64x256.sv``, the words of sets 0 and 32) that asserts
that no other word is reached. Even so, the ``fresh`` task takes several
CPU minutes, the longest of the formal set.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``p_bank_stb1_byte``
     - Every byte of a load's E4 data that the E3 record names as an STB1
       byte (``fwd.stb1``) carries the data of the store whose SQ id the
       record gives for it (``fwd.sq_id``).
   * - ``p_bank_cache_byte``
     - Every byte of a load that hit, that its mask covers and that the
       record does not name as an STB1 byte is a memory byte, never an STB1
       byte.
   * - ``p_bank_fresh``
     - A load that hit and took the watched byte from the cache returns the
       value of the latest fill or committed store of that byte taken
       before its E2 cycle, or of a store taken in its E2 cycle. A hit on
       the watched line before its fill fails the property.

Together with ``p_stb1_pairs``, ``p_check_pass`` and ``p_complete_checked``
the first two take the forwarded bytes from STB1 through the E3 record,
which is what the STB2 check and the LQ see, to the data the core gets. The
fresh property covers a line written by the write buffer after a load read
the array, because the load merges the write buffer's bytes in E3 and the
write half of an update is reserved. It does not cover a store that waits
for the fill of its line, or a second alias of the watched line, and none
of the three says anything about the aligned value in ``e4_o.data``.

The ``cover`` task shows the depths at which the fresh property can fail: a
load of the watched byte reaches E4 at step 8 after its fill, at step 9
after a committed store of the byte, and at step 10 after the array write
of that store. The ``fresh`` task at 10 cycles therefore checks the first
two cases and not the third. At 11 cycles it did not finish step 10 within
its 30-minute limit.

Simulation checks
-----------------

Every formal property is also written as a concurrent assertion, but the
concurrent form in a harness runs only with that harness, which no
simulation drives. Checkers bound into the RTL therefore carry the
properties into every top-level simulation (the files are listed in
``rtl/csl_sim.f``). The largest, ``csl_bank_load_watch``, keeps about 8 KB
of state for each bank, and none of them adds a measurable share to the run
time of a test (see below).

``formal/csl_store_watch.sv`` is bound into ``csl_lsu`` twice, once on each
slot of the drain's store port. Each instance watches the lowest byte of the
first store that enters the drain on its slot, follows the youngest store
entering the drain that covers the byte and the last drain WRITE that
carries it, and then, once the drain reports every WRITE acknowledged and
STB2 holds no committed store, checks the byte and watches a new one.

``formal/csl_load_watch.sv`` is bound into ``csl_lq``. It follows every load
access that read the cache to its check answer three cycles later, keeps
per LQ entry and part whether the latest access passed its check, and checks
every completion that the LQ sends, from the check stage or from the
completion queue.

``formal/csl_lq_watch.sv`` is bound into ``csl_lq``. It keeps a model of the
queue from dispatch, commit and flush, as the LQ harness does, and checks
each completion, allocation and flush against it.

``formal/csl_bank_slot_watch.sv`` is bound into every ``csl_dbank_arb`` and
counts the slots each replay port and each run of LQ or STB2 offers loses,
as the bank slot harness does.

``formal/csl_bank_load_watch.sv`` is bound into every ``csl_dbank``. It
keeps the VA granule and data of every store part that STB1 takes, by SQ id
and part, and checks every byte of a load's E4 data that the E3 record names
as an STB1 byte against the store part it names.

``formal/csl_order_watch.sv`` is bound into ``csl_lsu`` twice, once on the
drain's WRITE port and once on the L2 request port. A store that enters an
empty drain in slot 0 opens a watch of its lowest byte (the first byte).
The instance on the L2 port also waits until the port holds no request and
no AMO request is pending. The first later part of another store that misses
the first byte names the second byte, so there is one pair per watch, and the pair is ordered when both
bytes are in one line or the second store entered the drain under TSO. Every
store that can write either byte entered the drain after the watch opened,
so the checker needs no data tags. It records the values of the stores to
the first byte in drain order, up to eight not yet written, and checks that
each WRITE of the byte carries one of them, never one older than the last
value written. A ninth unwritten store ends the byte check for the rest of
the watch. A WRITE of the second byte of an ordered pair must come with
or after a WRITE of the first byte. The watch closes when the drain (and, on
the L2 port, the port) is empty again and no store enters. It also checks
that every store part leaving STB2 is committed. Note that a value shared by
two stores of the byte is matched to the older one, so a reorder between
them is missed, and that the instance on the L2 port stops checking for the
rest of a watch once an AMO request is pending, because the AMO unit's WRITE
does not pass the drain. Fence ordering of a pair of different lines under
RVWMO is not checked.

``formal/csl_check_watch.sv`` is bound into ``csl_stb2_check``. For the load
in E3 of each slice it finds, from the unit's inputs, the youngest older
store of each byte in STB2 and then in the window, as the check harness
does, and carries the result to the answer three cycles later. It checks
the pass, fail and wait rules of every answer, and that a passed answer
names the load that entered three cycles before.

``formal/csl_stb1_watch.sv`` is bound into every ``csl_stb1``. It records
the VA granule, mask, translation and PA of every store part that STB1
takes, by SQ id and upper mark, and checks every byte that STB1 forwards
against the part it names.

``formal/csl_ready_watch.sv`` is bound into every ``csl_lq_entry``. For each
part it finds the event that ends its wait, as the LQ harness does, and
checks that the part is ready in the next cycle and stays ready until a
replay grant, unless its load leaves, halts or gets a slice result. The
grant is the entry's own grant input.

``formal/csl_replay_watch.sv`` is bound into every ``csl_lq_replay`` and
counts, for every part that is ready for its bank, the cycles it waits and
the slots excused as the LQ harness counts them, with the same slack of two
cycles. A part whose bank changes while it waits starts a new count in the
other bank's picker.

``csl_bank_load_watch`` also watches one filled line of its bank at a time.
A watch opens at a fill taken while the write buffer is empty and closes at
a second fill, a probe or a READ notice of the line and at a bank fence. It
keeps the line's bytes from the fill and from every committed store that the
write buffer takes, and checks every byte of a load that hit in the fill's
set, that its mask covers and that the record does not name as an STB1 byte,
against the value before the load's E2 cycle or the store taken in it. A
load whose E2 cycle lies less than two cycles after the watch opened is not
checked.

The table gives every formal property and its twin in simulation.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Task
     - Property
     - Simulation twin
   * - ``store_path``
     - ``p_path_once``
     - ``csl_store_watch``, ``a_watch_no_duplicate``
   * - ``store_path``
     - ``p_path_landed``
     - ``csl_store_watch``, ``a_watch_landed``
   * - ``store_path``
     - ``p_path_byte_order``
     - ``csl_order_watch`` on the L2 port, ``a_order_byte``
   * - ``store_path``
     - ``p_path_committed``
     - ``csl_order_watch``, ``a_order_committed`` at the drain's input, and
       ``a_order_byte``, which fails for a value that no drained store holds
   * - ``store_path``
     - ``p_path_pair_order``
     - ``csl_order_watch`` on the L2 port, ``a_order_pair``, for ordered
       pairs by line or TSO only
   * - ``drain``
     - ``p_once``
     - ``csl_store_watch``, ``a_watch_no_duplicate``
   * - ``drain``
     - ``p_landed``
     - ``csl_store_watch``, ``a_watch_landed``
   * - ``drain``
     - ``p_byte_order``
     - ``csl_order_watch`` on the drain's WRITE port, ``a_order_byte``
   * - ``drain``
     - ``p_pair_order``
     - ``csl_order_watch`` on the drain's WRITE port, ``a_order_pair``, for
       ordered pairs by line or TSO only
   * - ``check``
     - ``p_check_pass``, ``p_check_fail``, ``p_check_wait``
     - ``csl_check_watch``, ``a_check_pass``, ``a_check_fail`` and
       ``a_check_wait``
   * - ``stb1``
     - ``p_stb1_pairs``
     - ``csl_bank_load_watch``, ``a_bank_stb1_byte``, which checks the
       pairing at the E4 data of the load
   * - ``stb1``
     - ``p_stb1_covers``
     - ``csl_stb1_watch``, ``a_stb1_covers``
   * - ``lq``
     - ``p_complete_checked``
     - ``csl_load_watch``, ``a_watch_fast_checked`` and
       ``a_watch_sent_checked``
   * - ``lq``
     - ``p_complete_once``
     - ``csl_lq_watch``, ``a_lq_complete_once``
   * - ``lq``
     - ``p_allocate_free``
     - ``csl_lq_watch``, ``a_lq_allocate_free``
   * - ``lq``
     - ``p_flush_keeps_older``
     - ``csl_lq_watch``, ``a_lq_flush_keeps_older``, one cycle later
   * - ``lq``, ``lq_bound``
     - ``p_event_ready``, ``p_ready_held``
     - ``csl_ready_watch``, ``a_ready_event`` and ``a_ready_held``, for
       every part
   * - ``lq``, ``lq_bound``
     - ``p_replay_bound``
     - ``csl_replay_watch``, ``a_replay_bound``, for every part. ``csl_lq``
       also asserts its own looser bound on the busy cycles of every entry
       (``a_replay_bound``).
   * - ``bank_slot``
     - ``p_lq_replay_lost``, ``p_lq_run_lost``, ``p_sq_replay_lost``,
       ``p_sq_run_lost``, ``p_wake_lost``
     - ``csl_bank_slot_watch``, ``a_slot_lq_lost``, ``a_slot_lq_run_lost``,
       ``a_slot_sq_lost``, ``a_slot_sq_run_lost`` and ``a_slot_wake_lost``
   * - ``bank_load``
     - ``p_bank_stb1_byte``
     - ``csl_bank_load_watch``, ``a_bank_stb1_byte``
   * - ``bank_load``
     - ``p_bank_cache_byte``, ``p_bank_fresh``
     - ``csl_bank_load_watch``, ``a_bank_fresh``, on the watched line only

Simulation has no tagged data, so ``a_bank_fresh`` stands in for both bank
properties. A cache byte that is not memory is caught only on a watched
line, and only when its value differs from the memory byte.

You run a top-level test in the four-state simulator with every checker
bound through the script that its pytest case calls, for example::

   CSL_VARIANT=a bash tools/sim_tb.sh top_tests:single_loads_and_stores

The tests below were run that way. The first four rows were run before the
LQ, bank slot and bank load checkers existed.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Run
     - Result
   * - ``top_tests.single_loads_and_stores``, variant A, store and load
       completion checkers
     - pass
   * - ``top_tests.single_loads_and_stores``, variant B, the same
     - pass
   * - ``top_tests.load_from_two_stores_and_cache``, variants A and B, the
       same
     - pass
   * - ``top_tests.single_loads_and_stores``, variant A, Verilator build,
       the same
     - pass
   * - ``top_tests.single_loads_and_stores``, variants A and B, every checker
     - pass
   * - ``top_tests.load_from_two_stores_and_cache``, variant A, every checker
     - pass, 62 s of simulation against 68 s without the three new checkers
       on the same loaded machine, so their cost is within the noise
   * - ``top_tests.single_loads_and_stores``, ``top_tests.drain_under_backpressure``
       and ``litmus_tests.two_plus_two_w_tso``, variants A and B, with
       ``csl_order_watch``
     - pass
   * - ``top_tests.single_loads_and_stores``,
       ``top_tests.load_from_two_stores_and_cache`` and
       ``forward_tests.older_store_after_forwarded_load``, variants A and
       B, with ``csl_check_watch`` (on variant A, two of them with the
       count display described below)
     - pass
   * - ``top_tests.single_loads_and_stores``, variant A, Verilator build,
       with ``csl_order_watch``
     - pass, 1249 CPU s with the build
   * - The same with ``csl_order_watch`` and ``csl_check_watch``
     - pass, 1337 CPU s with the build
   * - ``release_tests.alias_progress``, ``top_tests.tlb_misses_page_sizes``
       and ``top_tests.random_stream_seed1``, variants A and B, and
       ``pair_tests.pair_replays`` and ``pair_tests.pair_store_tlb_miss``,
       variant B, Verilator build, every checker, with the bank slot watch
       that counts store replays in *n* and checks runs of STB2 offers
     - pass
   * - ``top_tests.tlb_misses_page_sizes``, variants A and B, and
       ``pair_tests.pair_replays`` and ``pair_tests.pair_store_tlb_miss``,
       variant B, the same checkers
     - pass
   * - ``top_tests.single_loads_and_stores``,
       ``top_tests.load_from_two_stores_and_cache``,
       ``forward_tests.stb1_coverage``,
       ``fence_tests.fences_with_remote_writes`` and
       ``release_tests.woken_load_before_probe``, variants A and B, and
       ``pair_tests.pair_replays``, variant B, with every checker including
       ``csl_stb1_watch``, ``csl_ready_watch``, ``csl_replay_watch`` and the
       fresh-byte watch of ``csl_bank_load_watch``
     - pass

The fresh-byte watch opened 16 times and checked between 6 and 9 loads per
bank in ``forward_tests.stb1_coverage`` (variant A, counted with a
temporary display in a copy of the checker, with the fault of the
write-buffer merge planted). The order watch opens rarely in a stream,
because the drain seldom empties while stores arrive. A count of its events, taken with a temporary display
that is not part of the checker, gave one watch in
``single_loads_and_stores``, two in ``drain_under_backpressure`` and in
``random_stream_seed1``, and eleven (nine of them ordered pairs of
different lines) on the L2 port in ``two_plus_two_w_tso``. The check watch
saw between 150 and 190 answers per slice in
``load_from_two_stores_and_cache``, about a third of them with an older
store covering the load.

Deliberate test bugs
--------------------

Each bug below was applied to a copy of the file, never to the product, to
show that the check in question can fail. The faults for the simulation
twins were planted together in one copy of the tree, each behind a plusarg
of its own, so that one build of the copy served every run. The store path
and drain runs were made with two drain entries (four in the drain harness)
and have not been repeated with five.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Deliberate test bug
     - Check
     - Result
   * - In TSO mode a store merges into any open entry of its line, not only the youngest entry (``csl_drain.sv``)
     - ``drain tso``
     - ``p_pair_order`` fails at step 6 (run before the drain harness followed the STB2 head, not repeated)
   * - An entry closed by a newer entry or a barrier still takes stores (``!closed_q[i]`` removed from ``open_match``, ``csl_drain.sv``)
     - ``drain rvwmo_line``
     - not caught within 8 cycles (run before the drain harness followed the STB2 head, not repeated)
   * - The byte-pass rule of C4 ignores the SQ id of an STB1 byte (``csl_stb2_check.sv``)
     - ``check bytes``
     - ``p_check_pass`` fails at step 5
   * - The newest-entry search of STB1 reports the SQ id of entry 0 for every byte (``csl_stb1.sv``)
     - ``stb1 forward``
     - ``h_found_pairs`` and ``h_found_known`` fail at step 5, and with the ``h_`` assertions disabled ``p_stb1_pairs`` and ``p_stb1_covers`` fail at step 5
   * - A part that is not marked upper stays after its write-out (``!upper_q[i] ||`` removed from ``leave_kill``, ``csl_stb1.sv``)
     - ``stb1 forward``
     - ``h_entry_known`` fails at step 4, and with the ``h_`` assertions disabled ``p_stb1_covers`` fails at step 6
   * - The drain writes the data of slot 0 only (``write_slot[s]`` becomes ``write_slot[s] && (s == 0)`` in the data write, ``csl_drain.sv``)
     - ``a_watch_landed`` in ``top_tests.single_loads_and_stores``, variant A
     - fails at 1867 ns, 100 ns before the testbench's own drain check
   * - The same
     - ``store_path line`` at 14 cycles
     - not caught within 14 cycles (254 CPU s)
   * - The same
     - ``store_path stream``
     - ``p_path_landed`` fails at step 15, for a store that left STB2 in
       slot 1 beside an older store of the other line
   * - The L2 port keeps its request valid after the L2 took it, so the
       last request is sent again (``request_valid_q <= request_valid_q ||
       ...``, ``csl_l2_port.sv``)
     - ``store_path line``
     - not caught within 13 cycles
   * - The same
     - ``store_path stream``
     - ``p_path_once`` fails at step 13
   * - When both slots open an entry in one cycle, slot 0 takes the second
       entry and slot 1 the first, so the younger store is written first
       (four lines added after the allocation, ``csl_drain.sv``)
     - ``store_path order``
     - not caught within 13 cycles
   * - The same
     - ``store_path stream``
     - ``p_path_pair_order`` fails at step 13, for a pair that left STB2
       together just after a switch to TSO
   * - The same
     - ``a_order_pair`` in ``litmus_tests.two_plus_two_w_tso``, variant A
     - fails at 907 ns on the drain's WRITE port, in the same cycle as the
       drain's own ``a_in_order_send``, and at 927 ns on the L2 port, twice
       on each port in all. The testbench passes the test.
   * - An STB2 entry may leave before its commit (``&& committed_i[entry]``
       removed from ``out_ready``, ``csl_stb2_out.sv``)
     - ``a_order_committed`` in ``top_tests.single_loads_and_stores``,
       variant A
     - fails at 127 ns in both instances, in the same cycle as an assertion
       of ``csl_stb2``. The testbench stops at cycle 15 on an unknown
       ``dispatch_ready_o``.
   * - Every byte of the entry data is taken from the store in slot 0
       (``store_i[0].data[b]`` in the data write, ``csl_drain.sv``)
     - ``a_order_byte`` in ``top_tests.single_loads_and_stores``, variant A
     - not shown: the testbench's own check of each L2 WRITE ends the run at
       788 ns, in the cycle of the WRITE, before the assertion samples
   * - The byte-pass rule of C4 ignores the SQ id of an STB1 byte
       (``csl_stb2_check.sv``)
     - ``a_check_pass`` in ``forward_tests.older_store_after_forwarded_load``,
       variant A
     - fails at 3,757 ns and for five loads in all, while the testbench
       passes the test
   * - Every load of eight bytes fails its check (``&& (c4_load_q.mask !=
       '1)`` added to ``pass_bytes``, ``csl_stb2_check.sv``)
     - ``a_check_fail`` in ``top_tests.load_from_two_stores_and_cache``,
       variant A
     - fails at 207 ns and on 658 answers in all, while the testbench passes
       the test, since a failed check only adds a redispatch
   * - A waiting load names the store of byte 0 (``c4_store_q[0]`` for
       ``wait_sq_id``, ``csl_stb2_check.sv``)
     - ``a_check_wait`` in ``forward_tests.older_store_after_forwarded_load``
       and ``forward_tests.stb1_overwritten_store``, variant A
     - not caught, both runs pass. Whether any wait in these tests has a
       different store on byte 0 was not analysed.
   * - A waiting load names the entry after its covering store
       (``sq_inc`` on ``wait_sq_id``, ``csl_stb2_check.sv``)
     - ``a_check_wait`` in ``forward_tests.older_store_after_forwarded_load``,
       variant A
     - fails at 11,527 ns, on the one wait of slice 1 in that run
   * - The entry data is written for slot 1 before slot 0, so the older
       store's bytes win where both stores of one line write (the slot loop
       of the data write reversed, ``csl_drain.sv``)
     - ``store_path stream``
     - not caught within 16 cycles. Two stores of one line share a bank, so
       they never leave STB2 in one cycle, and the order of the slots in the
       data write has no effect behind STB2 (argued from the RTL, not
       proven)
   * - The replay picker never asks for part 0 of entry 0 (``&& (i != 0)`` added to ``part0_request``, ``csl_lq_replay.sv``)
     - ``lq replay`` (since dropped)
     - ``p_replay_bound`` fails at step 8
   * - The same, on the plusarg ``fault_replay_skip`` of a copy of the tree
     - ``a_replay_bound`` of ``csl_replay_watch`` in ``top_tests.single_loads_and_stores``, variant A, four-state simulator
     - fails for entry 0 when it has waited 32 cycles with 30 excused, and ``csl_lq``'s own looser ``a_replay_bound`` fails later
   * - STB1 takes every byte of a matching entry as covered (``|| fault_on`` on ``mask_q`` in ``covering``, ``csl_stb1.sv``)
     - ``a_stb1_covers`` in ``top_tests.load_from_two_stores_and_cache``, variant A, four-state simulator
     - fails on every byte position, 5,516 error lines in the run
   * - A wake-up from slice 0 leaves its part waiting (the ready arm of ``PART_WAIT_FILL`` skipped for ``k == 0``, ``csl_lq_entry.sv``)
     - ``a_ready_event`` in ``top_tests.single_loads_and_stores``, variant A, four-state simulator
     - fails four times before the testbench watchdog ends the run at cycle 4,093
   * - A ready part is not ready in any cycle with a wake-up (``&& !(|wake_valid_i)`` on ``ready_o``, ``csl_lq_entry.sv``)
     - ``a_ready_held`` in ``top_tests.single_loads_and_stores``, variant A, four-state simulator
     - fails four times, and ``a_ready_event`` seven times, while the testbench passes the run
   * - Loads take the array byte where the write buffer holds a newer one (the write-buffer arm of the E3 merge, ``csl_dbank.sv``)
     - ``a_bank_fresh`` in ``top_tests.load_from_two_stores_and_cache`` and ``forward_tests.stb1_coverage``, variant A, four-state simulator
     - fails once in each, on the load that the testbench then reports with a wrong value. Not caught in ``top_tests.single_loads_and_stores``, where the testbench passes too
   * - A held replay offer is never replaced by an older or woken pick (``|| pick_better`` removed from ``load_pick``, ``csl_lq_replay.sv``)
     - ``lq replay`` (since dropped), ``lq_bound bound``
     - not caught within 11 cycles, and the induction no longer closes (whether the change can break the bound was not analysed)
   * - A load whose check failed or asked it to wait completes (``csl_lq.sv``)
     - ``a_watch_fast_checked`` in ``forward_tests.stb1_overwritten_store`` and ``atomic_tests.ssbd_latency``, variant A
     - not shown: the testbench stops the simulation on the completion in the same clock edge, before the simulator reports the assertion
   * - A load whose check failed completes on the slot of its slice (``check_o.complete`` set in the failing branch, ``csl_lq_check.sv``)
     - ``a_watch_fast_checked`` in ``forward_tests.stb1_overwritten_store``, variant A
     - fails at 3,667 ns, on the completion of cycle 366, and once for each of the eight rounds. The testbench's own error for a load that completes without data was turned into a soft error in the copy of the testbench, because it otherwise ends the run in the cycle of the completion, before the edge at which the assertion samples. The check failed after the load took cache bytes under a covering older store.
   * - The same, for loads whose data was released in cycle 4 only (a load that took an STB1 byte), through a three-cycle delay of ``load_ok_o`` (``csl_lq.sv``)
     - ``a_watch_fast_checked`` in ``forward_tests.stb1_overwritten_store``, variant A
     - not caught: the run passes, because no load of that test takes an STB1 byte and then fails its check
   * - The E3 record names the SQ id of byte 0 for every STB1 byte (``csl_dbank.sv``)
     - ``a_bank_stb1_byte`` in ``top_tests.load_from_two_stores_and_cache``, variant A
     - fails at 187 ns and on 742 bytes in all, while the testbench passes the test, since the failing checks only add redispatches
   * - The same
     - ``bank_load data``
     - ``p_bank_stb1_byte`` fails at step 9
   * - The E3 record never names byte 0 as an STB1 byte (``& 8'hfe`` on ``e3_o.fwd.stb1``, ``csl_dbank.sv``)
     - ``bank_load data``
     - ``p_bank_cache_byte`` fails at step 9
   * - Loads take no write-buffer byte (the write-buffer arm of the E3 merge returns the array byte, ``csl_dbank.sv``)
     - ``bank_load fresh``, 11 cycles
     - ``p_bank_fresh`` fails at step 9, on a load that reads the watched byte while its committed store is still in the write buffer
   * - A completion from the check stage is not recorded as sent (``fast_sent`` never set, ``csl_lq.sv``), with the testbench's error for a completion in the wrong state turned into a soft error in the copy
     - ``a_lq_complete_once`` in ``top_tests.single_loads_and_stores``, variant A
     - not caught by the twin, because no load completed a second time. The LQ's own ``a_retire_completed`` fails at 557 ns, when the core retires a load that the LQ does not count as completed.
   * - An aged LQ replay gives way to a reroute (``&& !reroute_valid_i`` added to the aged LQ arm, ``csl_dbank_arb.sv``)
     - ``bank_slot bound``, and a BMC of 14 cycles with the ``h_`` assertions left out
     - ``h_run_lost`` fails in the base case at step 5, and without the helpers ``p_lq_replay_lost`` fails at step 7
   * - The same
     - ``a_slot_lq_lost`` and the arbiter's own bound in ``directed_tests.reroute_one_bank``, variant A
     - not caught: the run passes, because no aged LQ replay meets a reroute in that test
   * - A woken load no longer withholds issue (``wake_valid_i ||`` removed from ``waiting``, ``csl_dbank_arb.sv``)
     - ``bank_slot bound``, and the same BMC
     - ``h_lq_age`` fails at step 4, and without the helpers ``p_lq_replay_lost`` and ``p_lq_run_lost`` fail at step 9
   * - The aged STB2 replay never gets its turn (``sq_turn_q`` never set, ``csl_dbank_arb.sv``)
     - ``bank_slot bound``, and the same BMC
     - ``h_sq_turn`` fails at step 5, and without the helpers ``p_sq_run_lost`` fails at step 6, in the cycle of the fifth lost slot
   * - The same
     - ``a_slot_sq_run_lost``, bound into the slot arbiter unit testbench (seed 1), with the testbench's own stop turned into a count in the copy
     - fails at 75 ns, at the clock edge after the testbench's own checks of the offer and of the run failed on the fifth lost slot
   * - The LQ port starts its aging again at each grant (``|| grant_lq_o`` added to the reset of ``lq_age_q``, ``csl_dbank_arb.sv``)
     - ``bank_slot bound``, and the same BMC
     - ``h_run`` fails at step 4, and without the helpers ``p_lq_run_lost`` fails at step 9
   * - The grant of an aged LQ replay no longer withholds issue (``|| lq_aged`` removed from ``waiting``, ``csl_dbank_arb.sv``)
     - ``bank_slot bound``, and the same BMC
     - ``h_lq_age`` fails at step 5, and without the helpers ``p_lq_run_lost`` fails at step 11

Not proven
----------

* Only ``check bytes``, ``lq_bound`` and ``bank_slot bound`` are unbounded
  proofs. The others are bounded and hold only for traces of at most their
  depth.
* ``stb1 forward`` did not close by k-induction at k = 8 with the ``h_``
  helper invariants, so it runs as a BMC.
* The STB1 harness takes the upper-part marking as a free input. That the
  bank marks exactly the second part of a split store in one line
  (``stb1_upper`` in ``csl_dbank``) is not proven, and neither is that an
  upper part stays until its own write-out, which affects only how often
  STB1 forwards.
* The store path is proved for stores only: no SC, AMO, probe, fill or DTLB
  miss, and with the write buffers reduced to a free credit. The drain's
  behaviour toward an SC's WRITE_ACK (``write_ack_taken_o``) and the L2
  port's ordering of an AMO behind older WRITEs are not proven.
* The switch sequence is a model of ``csl_ctl`` written from the Design page.
  ``csl_ctl`` itself is not part of any proof, so neither are its STATUS
  timing and the 32-cycle switch target.
* The bank's part of invariant 3 is proved on one bank by bounded checks.
  In ``bank_load data`` (11 cycles) the arrays and the write buffer are
  free, so it shows the merge and the E3 record, not the bytes that the
  arrays and the write buffer hold. ``bank_load fresh`` keeps them, in two
  sets with a macro model of two words, stops
  at 10 cycles, before a load that reads the array after a write-buffer
  update reaches E4, and watches one byte of a line that is filled once
  and takes no store before its fill, so a store that waits for the fill
  of its line, a READ of the watched line and a second alias of it are
  not covered. That the write
  buffer's promise holds for every store older than ``visible_sq_id`` at
  the top level, and the aligned value in ``e4_o.data``, are not proven.
  ``csl_lsu`` as a whole is not run in a proof.
* The bank slot proof holds for one arbiter with its inputs free. The pair
  rule of variant B (both banks of a pair take a fill or probe in one slot)
  is admitted through free partner flags, not proven for two arbiters
  together.
* The store replay bound is proved on the bank side only. That STB2
  offers a part within three cycles of the end of its walk, the next part
  right after a grant or a flush of the part on offer, and the oldest part
  of its bank first, is checked by the STB2 unit testbench and by the
  assertions of ``csl_stb2_replay``, not proven.
* ``p_replay_bound`` and its twin excuse a cycle in which the offer
  register of the part's bank holds the watched part (or a part ahead of
  it) and the picker does not offer it, which is meant for a load that
  halts or is flushed. A picker that held back its own offer for another
  reason would pass both. This was found by reading and not run.
* The completion within five cycles of E2 is not proven.
* ``csl_lq_snoop`` and ``csl_lq_redispatch`` are not part of any proof. The
  LQ unit testbench checks the probe search against its reference model.
  ``csl_lq_redispatch`` uses ``$stable`` and ``$onehot0`` in assertions outside
  the ``SYNTHESIS`` guard that the other units use, and Yosys refuses them.
* The watched bytes of the drain and store path proofs lie in the first
  granule of line 0 or 1, so a fault that depends on a line address bit
  above bit 6 would be missed.
* The drain check "an entry closed by a newer entry or a barrier takes no
  stores" is not caught within 8 cycles (see Deliberate test bugs), which
  was argued by hand and not proven.
* With every input free, invariant 1 across the whole store path is
  checked for the first WRITEs after reset only (13 cycles, ``line`` and
  ``order``). Deeper stores are checked by ``stream`` at 16 cycles, without
  L2 or write-buffer backpressure, without flushes and with at most two
  stores per dispatch group. The landing of a
  store behind two older ones (first reached at step 17 by a cover of
  22 cycles run once) is beyond every task's depth, and global order under
  TSO for stores other than the first few is exercised only by the drain
  harness, at 8 cycles.
* That the second part of a split store always enters a drain of five
  entries is checked by ``progress_line`` up to 12 cycles and by
  ``progress`` up to 16 cycles only, and otherwise rests on the argument on
  the Design page (Drain) and the assertion ``a_waiting_head_room`` in
  simulation. No store path property checks that stores keep moving, so in
  a trace where the drain stops, the stores behind it are never written and
  no store path task reports it.
* ``p_split_progress`` does not allow for an L2 that holds back its
  acknowledgements, and no task reaches 255 unacknowledged WRITEs. The head
  rule at 255 WRITEs is checked by the drain unit testbench only
  (``test_outstanding_full``).
* The ``stream`` and ``cover`` tasks dispatch at most two stores a cycle
  and watch byte lanes 0 and 1 only. Groups of three and four stores and
  the other byte lanes are checked by ``line`` and ``order`` only, which end
  before any WRITE of a store behind a split store.
* The store path tags use the low six bits of each data byte, so a fault
  confined to the two upper bits of a byte would be missed.
* ``lq complete`` reached 9 cycles, and its 10-cycle run ended at its time
  limit, so the task is bounded at 9 cycles.
