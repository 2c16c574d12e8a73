Unit boundaries
===============

This page states the contract between the units of csl_lsu: which unit drives
each internal signal, in which cycle it is valid, and what each side may rely
on. The port structs are defined in ``csl_pkg`` and the connections are those
of ``rtl/csl_lsu.sv``. Cycle numbers count from the cycle in which a µop is
accepted on an issue port (cycle 0).

Identifiers
-----------

LQ and SQ identifiers carry a wrap bit above the index (``{wrap, index}``),
with the index in the range 0 to depth minus one. The index advances from
depth minus one to zero and the wrap bit toggles there. Between two entries
in flight, ``lq_older(a, b)`` and ``sq_older(a, b)`` give program order.

A flush point or a boundary can be the tail of a full queue, which has the
index of the head and the other wrap bit, and ``lq_older`` then calls the
head younger than the tail. To compare an entry in flight with such a point,
use ``lq_entry_older(entry, point)`` or ``sq_entry_older(entry, point)``,
which count an entry with the point's index and the other wrap bit as a whole
queue older.

Every µop carries both identifiers. A load carries its own LQ id and, as its
SQ id, the id that the next store dispatched after it receives (its store
boundary). A store carries its own SQ id and, as its LQ id, the id of the
next load dispatched after it (its load boundary). The dispatch response
gives both for every slot.

The LQ allocates an entry for ``MEM_LOAD``, ``MEM_LR`` and ``MEM_AMO``. STB2
allocates an entry for ``MEM_STORE`` and ``MEM_SC``. Other operations take
no entry. STB2 gives the SQ ids in the dispatch cycle and writes the entries
in the next cycle, so a store may reach E3, and a load may name it as older,
no earlier than the second cycle after its dispatch. The slice pipeline
allows E3 from the fourth.

Slice pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Signals
   * - 0
     - I
     - ``issue_valid_i`` and ``issue_ready_o`` on port s. Ready depends on
       registered state only.
   * - 1
     - E1
     - The address unit holds the µop, adds, checks the bank and splits. A
       part for bank s drives ``e1_valid_o[s]``. Parts for other banks are
       written into the reroute queue of their bank at the end of the cycle.
   * - 1
     - arbitration
     - Each bank chooses among its requests of this cycle. The winner is
       registered into E2.
   * - 2
     - E2
     - ``e2_valid_o`` and ``e2_uop_o`` come from the E2 register. The macros
       and the DTLB lookup take their inputs from it.
   * - 3
     - E3
     - ``e3_o`` combines the E3 register, the macro outputs and the DTLB
       answer (``tlb_rsp_i``, registered by the DTLB). STB2, the LQ and the
       miss path read ``e3_o`` in this cycle. STB2 runs the first check
       stage on loads and writes stores.
   * - 4
     - E4
     - ``e4_o`` holds aligned load data. ``check_rsp_o`` (registered) gives
       the check result. The LQ drives ``load_ok_o`` from these, which
       becomes the cancel bit of the load data port.

``slot_allow_o[b]`` in cycle t promises that a µop accepted on port b in
cycle t and found in E1 for bank b in cycle t+1 wins the arbitration of bank
b in that cycle. The bank never gives that slot to another source. A µop
accepted on port b for another bank leaves the slot free for other sources.

The arbitration order, highest first, is fill, loads woken by a fill
(``lq_replay_wake_i``), probe, write-buffer update when ``wb_force_level`` or
more entries wait, rerouted µop, LQ replay, STB2 replay, issued µop. An
aged LQ or STB2 replay goes ahead of the rerouted µop (see Bank slots on the
Design page). The write buffer takes any slot left idle. A fill and a write-buffer update each
hold two back-to-back slots, reserved one cycle ahead.

The LQ offers each bank at most one replay a cycle from a register, picked
in the cycle before, and the bank's ready grants it in the same cycle. An
offer can be withdrawn before its grant (see Replay on the Design page), so
the bank must not expect an offer to stay until it is granted.

``reroute_valid_o[b]`` shows the head of the reroute queue of bank b and
``reroute_pop_i[b]`` removes it in the cycle the bank takes it. The address
unit withholds issue, from registered state, so that no accepted µop finds
its reroute queue full.

Kinds of µop
------------

``UOP_LOAD`` and ``UOP_STORE`` are granule-contained parts of loads and
stores. An access that crosses an aligned 8-byte granule becomes two parts
with ``split`` set, ``part`` 0 at the original address and ``part`` 1 at the
next granule. ``UOP_RETURN`` is a replay slot that returns the assembled data
of a split load through the load data port. Its data is aligned and extended
by the LQ, and the bank passes it to ``e4_o.data`` unchanged.

The address unit sets ``agu_fault`` when bits 63 to 47 of the address are
not all equal (not canonical for Sv48) and translation is on. It takes the
mode from ``translate_o`` of the DTLB, which is decoded from the DTLB's own
registered copy of ``xlate_i``, in the cycle the part leaves E1. The DTLB
answers a part with ``agu_fault`` with a page fault. It answers a part
whose bits 63 to 47 are not all equal and that carries no ``agu_fault`` as
in bare mode, whatever its own settings in E2, because such a part left E1
with translation off or is a replay of one. A part therefore never sees the
two units disagree about the mode when ``xlate_i`` changes while it is in
flight. In bare mode and in M mode the DTLB reports an access fault for an
address with any of bits 63 to 56 set.

Replicated pairs
----------------

In variant B with the full map (``pairs_replicated``), each bank takes
``pair_i`` from its partner (bank *b* XOR 1) and drives ``pair_o`` to it in
every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field of ``csl_pair_t``
     - Contract
   * - ``fill_ok``, ``probe_ok``
     - This bank can take a fill or a probe into the slot of this cycle.
       ``fill_ok`` depends on this bank alone, and ``probe_ok`` on the
       partner only through its ``fill_ok``, so the two banks form no loop.
       A bank grants a fill or probe only when the partner's flag is also
       set, so both take it in the same slot
   * - ``victim``
     - The way this bank would fill in the write slot. The upper bank
       writes the lower bank's victim
   * - ``touch``, ``touch_set``, ``touch_way``
     - A load hit in E3. Both banks apply both touches, the lower bank's
       first
   * - ``inval``, ``inval_set``, ``inval_way``
     - A probe or write-buffer alias lookup cleared a way in E3. Both banks
       clear it

The MSHRs and the L2 port address fills and probes to the lower bank of a
pair (``line_home_bank``), and ``csl_lsu`` gives them to the upper bank as
well. Only the lower bank's ``fill_ready_o``, ``fill_done_o``,
``probe_ready_o`` and ``probe_done_o`` reach the MSHRs, the L2 port and the
LQ probe search. The LQ replay picker sends an entry with an even index to
``home_bank``, the lower bank of the pair, and one with an odd index to the
upper bank. The STB2 replay picker does the same by SQ index.

The address unit sets ``pair_copy`` on the parts of the upper half of a
pair-issued store. The bank treats such a part as a store, allocates and
translates its STB1 entry, and reports it in ``e3_o``. ``csl_lsu`` clears
``valid`` of such ``e3_o`` and ``e4_o`` records before STB2, the LQ, the
predictors and the atomics unit see them. STB2 shows its entries that hold a
store not yet committed (``uncommitted_o``) and their wrap bits
(``wrap_o``), and ``csl_lsu`` tells each upper bank whether the store of the
copy in its E2 is among them (``copy_live_i``). The bank allocates an STB1
entry for a copy only then. The address unit discards a copy part that has
not left its slice or queue 32 cycles after its issue.

Translation
-----------

The DTLB answers every E2 lookup in E3. A miss gives a walk id. For a µop
reported in E3 in cycle t with a miss and walk id w, ``walk_done_valid_o``
for w is asserted in cycle t or later, never earlier. A unit that sees both
in the same cycle must treat the µop as woken. ``walk_done_fault_o`` and
``walk_done_access_o`` say that the walk ended in a page fault or an access
fault, and the waiting µops then complete with the fault of their kind
without another lookup.

Misses and fills
----------------

A load in E3 with a translation and no hit sends a miss request. In cycle 4
the MSHR unit answers with ``MISS_ALLOCATED`` or ``MISS_MERGED`` and an MSHR
id, ``MISS_FULL`` when no MSHR is free, or ``MISS_RETRY`` when the load must
replay at once (its line is being written into the bank). ``wake_valid_o``
for MSHR m comes strictly after every answer naming m. ``mshr_freed_o``
pulses when an MSHR becomes free, which wakes the loads that were refused
with ``MISS_FULL``.

A fill is handed to the bank of its line with a valid and ready handshake.
The bank takes two reserved slots and pulses ``fill_done_o`` after writing
the line, and the MSHR unit then wakes the loads of that MSHR. A fill with
the error flag takes the same slots and writes nothing. Its loads are woken
with ``error`` set after ``fill_done_o`` and complete with a load access
fault.

``read_sent_valid`` pulses with the line and alias when an MSHR's READ is
accepted by the L2. The bank of that line drops the bytes of its
write-buffer entry for the line and invalidates a copy under another alias.
Entries for the line created in or after that cycle wait until the fill of
the line is written and then apply over it. Before sending a READ, the MSHR
unit presents the line on ``read_query`` and waits while the drain holds
stores to it. The query also asks the drain to write those stores first.

Stores
------

STB2 writes the address, mask and data of a store from E3 and completes it
on ``complete_o.other`` three cycles later. By then the LQ presents any
redispatch request that the ordering search of the store causes. A store that misses the DTLB waits
in STB2 and replays through ``sq_replay``. The LQ reads the same E3 record
and searches for younger performed loads one cycle later, so a load and a
store that meet in E3 in the same cycle are caught by the search.

The core commits stores with ``commit_i.stores``. Committed stores leave
STB2 in program order, at most two a cycle, into the drain and into the
write-out stage. A store leaves only when the drain accepts it and every
bank it targets has credit (``wb_credit``, a registered free-entry count of
the write buffer, larger than the stores the stage writes into that bank in
the same cycle). The stage drives ``wb_valid`` in the next cycle, and the
write buffer must take the store (``wb_ready`` high), which STB2 asserts.
``visible_sq_id_o`` is the id of the oldest store not yet in its bank's
write buffer. Every store older than it is visible to any E2 access from
the current cycle on. ``head_sq_id_o`` is the id of the oldest store still
in STB2, which stays on a split store until both of its parts have left, so
the drain reads it to tell when the second part of a store is still to come.
The visible point can trail it while the stage holds an older store.

Load checks
-----------

STB2 checks every load that translated without a fault, in four stages from
E3 (see Load check on the Design page). ``release_o`` (registered, cycle 4)
allows the load data to leave with ``cancel`` = 0, and the LQ drives
``load_ok_o`` from it. ``check_rsp_o`` comes in cycle 6, combinational from
the C4 stage. It passes, asks to wait with the youngest store to wait on in
``wait_sq_id``, or fails with ``pass`` and ``wait_store`` both 0. A flush in
cycles 3 to 5 removes the check of every load that it removes. A load
waiting on a store is held until ``sq_older(wait_sq_id, visible_sq_id)`` and
then replays. A failed load asks for a redispatch with ``skip_stb1`` set.
``ssbd_i`` is sampled with the load in E3.

Loads and recovery
------------------

The LQ completes a load on ``complete_o.load`` once its check has passed
and no part is outstanding. ``commit_i.loads`` retires the oldest entries,
which must have completed, and is zero in every cycle in which
``redispatch_valid_o`` is high. A load that passes in C4 completes on the
slot of its slice in cycle 6. Other completions take the slots that no
load armed for that cycle holds. A completion that the flush of the same
cycle removes can still show in that cycle, and it is void. A store that finds a younger performed load that
overlaps it asks for a redispatch from the oldest such load. The core
answers every redispatch with a flush to the load's identifiers.

A flush in cycle t removes, at the end of cycle t, every LQ entry not older
than ``flush_i.lq_id``, every uncommitted STB2 entry not older than
``flush_i.sq_id`` and every atomics record not older than ``flush_i.amo_id``,
and kills µops of those entries in every stage and queue. Only ``csl_amo``
reads ``flush_i.amo_id``.
The core does not dispatch in a flush cycle.

Bank map and fences
-------------------

``csl_ctl`` drives ``bank_map`` from a register, ``MAP_FULL`` after reset,
and gives each mapping unit its own copy (``bank_map_agu_o``,
``bank_map_stb2_o``, ``bank_map_lq_o``, ``bank_map_mshr_o``,
``bank_map_l2_port_o``, ``bank_map_amo_o`` and ``bank_map_pred_o``), loaded
at the same edge. Each bank holds its copy itself and loads it in the clear
cycle from the registered request (``bank_map_request_o``, taken as
``map_request_i``). Every unit that maps an
address to a bank, set or alias takes its copy as ``bank_map_i`` and passes ``map_banks(Cfg, bank_map_i)`` to the functions of
``csl_pkg``, never ``Cfg.banks``. The value changes only at the end of the
clear cycle of a fence, so a unit may compute a bank, set or alias in one
cycle and use it in a later one as long as nothing of the kind is held
across a fence.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Signal
     - Direction
     - Contract
   * - ``bank_map_i``
     - every mapping unit
     - The map in force. The address unit checks and reroutes with it, the
       bank forms sets and aliases, the write buffer chooses the lines whose
       READs it tracks, the MSHRs choose the bank and set of a fill, the LQ
       and STB2 choose replay banks, STB2 chooses commit targets and
       aliases, the L2 port chooses the bank of a probe, the atomics unit the
       reservation set and the alias count, and the predictors clear the
       upper bank bit under a two-bank map
   * - ``fence_active``
     - ctl to address unit, banks, STB2
     - From the cycle after the BANKS write to the clear cycle. Every
       ``issue_ready_o`` is low (``issue_hold_i``), LQ replay offers are
       hidden from the banks, and STB2 loads no new replay offer
       (``replay_hold_i``). An offer already held is still taken
   * - ``fence_quiet``
     - to ctl
     - The address unit is idle (``idle_o``), no bank has a µop or fill in
       E2 or E3 (``uop_idle_o``), the MSHRs are idle (``idle_o``) and no
       STB2 replay is offered
   * - ``fence_freeze``
     - ctl to banks, top level
     - Probes are hidden from the banks, write-buffer updates are not
       requested, and ``wb_credit`` is held at zero toward STB2, which stops
       the write-out into the drain and the stage. The stage still writes
       into the write buffers in the first freeze cycle
   * - ``fence_idle``
     - to ctl
     - Every bank has E2 and E3 empty (``idle_o``)
   * - ``fence_clear``
     - ctl to banks
     - One cycle. The write buffer drops every entry and its READ
       tracking, every valid bit of the bank is cleared, and STB1 is purged
       (``stb1_purge_i``). The bank asserts that its stages are empty

Atomics
-------

``csl_amo`` records the LR, SC, AMO and fence µops of each dispatch group
and raises ``dispatch_ready_o`` only when it has a record for each of them.
It gives the record id of every slot on ``dispatch_amo_id_o``, which the top
level places in ``dispatch_rsp_o``.
It reads ``e3_o`` of every slice and matches an LR by its LQ id and a
``UOP_LOAD`` kind, and an SC or AMO by both identifiers and a ``UOP_STORE``
kind. The same match on the issue ports (``issue_atomic_o``) sets ``nfs`` on
an issued SC or AMO before the address unit sees it, and the match in E3
(``e3_amo_o``) hides an AMO from STB2, the LQ and the predictors. The LQ completion of an LR and the STB2 completion of an SC are matched
by ROB id and removed from ``complete_o`` by the top level. The unit's own
completions take the first ``complete_o.other`` slot that STB2 leaves free.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Signal
     - Direction
     - Contract
   * - ``barrier_valid_o``
     - to drain
     - One cycle per barrier, only after every older store has left STB2.
       The drain places it in the same cycle
   * - ``write_ack_taken_o``
     - to drain
     - The WRITE_ACK of this cycle belongs to an SC. The drain does not
       count it
   * - ``mshr_query_line_o``, ``mshr_line_open_i``
     - MSHRs (``line_query_i``, ``line_open_o``)
     - The AMO at the head asks whether an MSHR is open for its line. A miss
       in E3 in the same cycle counts as open
   * - ``read_block_valid_o``, ``read_block_line_o``
     - MSHRs (``read_block_valid_i``, ``read_block_line_i``)
     - No READ of the line may be sent while asserted. READs of other lines
       are selected and sent as usual
   * - ``ack_hold_o``, ``ack_hold_line_o``
     - L2 port
     - No probe acknowledgement for the line while asserted. The held probe
       keeps the sequencer, so no later PROBE is taken either. Low in the
       cycle the L2 takes the SC's WRITE
   * - ``probe_ack_i``, ``probe_ack_line_i``
     - from L2 port (``probe_ack_o``, ``probe_ack_line_o``)
     - A probe of the line is acknowledged in this cycle
   * - ``inval_valid_o``, ``inval_ready_i``, ``inval_done_i``
     - L2 port probe sequencer
     - Invalidation of one alias set of the AMO's line, with the bank slot
       and the LQ search of a probe and no acknowledgement to the L2.
       ``inval_done_i`` comes in the cycle an acknowledgement would
   * - ``snoop_valid_o``, ``snoop_line_o``
     - LQ probe search
     - A successful SC searches the LQ for its line as a probe does, in the
       cycle of ``snoop_valid_o`` or, when a probe search takes the LQ then,
       in the next
   * - ``order_hold_valid_o``, ``order_hold_lq_id_o``
     - LQ
     - Loads whose LQ id is not older than ``order_hold_lq_id_o`` follow an
       incomplete fence, AMO or acquire, or a successful SC between its
       decision and its completion
   * - ``sc_done_valid_o``, ``sc_done_sq_id_o``, ``sc_done_success_o``
     - STB2
     - Given in the cycle the SC decides, before it can complete. A failed SC
       leaves STB2 without reaching the drain or the write buffer, and a
       successful one reaches the write buffer only. An SC leaves STB2 alone
   * - ``redispatch_valid_o``, ``redispatch_o``
     - redispatch port, ahead of the LQ
     - Redispatch request for the LR or AMO at the head. The LQ's request
       stays in front when it names the same LR
   * - ``redispatch_taken_i``, ``port_redispatch_i``
     - top level
     - The core takes the request on ``redispatch_o`` of the top level in
       this cycle, from either source
   * - ``issue_ready_i``
     - issue ports (``issue_ready_o``)
     - With ``issue_store_i``, an AMO is accepted on the port in this cycle
   * - ``l2_req_valid_o``, ``l2_req_ready_i``
     - L2 port (``amo_valid_i``, ``amo_ready_o``)
     - The AMO request or the WRITE of an SC. Ready means that the L2 has
       taken it from the port's request register
   * - ``amo_rsp_valid_i``
     - L2 port (``amo_rsp_valid_o``)
     - The AMO_RESP, taken in the same cycle
