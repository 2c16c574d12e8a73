Interface specification
=======================

``csl_lsu`` is the load-store subsystem of an eight-wide out-of-order RV64
core. It connects to the core through dispatch, issue, load-data, complete,
commit, redispatch and flush ports, to a page-table walker, to a private L2
through a request channel, a response channel, a probe acknowledgement and a
link handshake, and to software through a 32-bit register bus. Everything
runs on one clock, ``clk_i``, with one active-low asynchronous reset,
``rst_ni``.

This page states what you see at these ports. The units behind them and the
timing between them are described on the Design and Unit boundaries pages.

Conventions
-----------

A transfer on a valid/ready port takes place at a rising edge of ``clk_i`` at
which valid, ready and ``rst_ni`` are all high. Once a sender asserts valid,
it keeps valid asserted and the payload unchanged until the transfer, unless
the port description says otherwise. Ports without a ready signal transfer in
every cycle in which their valid is high, and the receiver must take them.

Cycle numbers on this page count from the cycle of a transfer (cycle 0). "In
cycle *n*" means that the output is asserted during cycle *n* and sampled at
the rising edge that ends it.

Fields that a given operation does not use are don't-care. A receiver must
not depend on their value.

Identifiers
~~~~~~~~~~~

LQ and SQ identifiers are ``{wrap, index}`` values: 9 bits for the LQ
(``lq_id_t``, index 0 to 159) and 8 bits for STB2 (``sq_id_t``, index 0 to
111). The index counts up in allocation order, returns to zero after the last
entry, and the wrap bit toggles when it does. For two identifiers in flight,
``lq_older`` and ``sq_older`` in ``csl_pkg`` give program order.

The LQ allocates an entry for ``MEM_LOAD``, ``MEM_LR`` and ``MEM_AMO``. STB2
allocates an entry for ``MEM_STORE`` and ``MEM_SC``. ``MEM_FENCE`` and
``MEM_FENCE_TSO`` take no entry. Every µop nevertheless carries both
identifiers:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - µop
     - ``lq_id``
     - ``sq_id``
   * - LQ operation
     - its own entry
     - store boundary: the id that the next STB2 operation dispatched after
       it receives
   * - STB2 operation
     - load boundary: the id that the next LQ operation dispatched after it
       receives
     - its own entry
   * - fence
     - load boundary
     - store boundary

A store is older than a load when ``sq_older(store.sq_id, load.sq_id)``
holds. Equivalently, the store's ``lq_id`` is the load's ``lq_id`` or an
older one.

The atomics unit numbers its records in the same way, with 4-bit
``amo_id_t`` values (``{wrap, index}``, index 0 to 7). Every LR, SC, AMO,
FENCE and FENCE.TSO receives its own record id, and every other µop carries
the atomics boundary, the id that the next of them dispatched after it
receives. Because the eight records fill the index, the wrap bit is its
carry, and ``amo_entry_older`` in ``csl_pkg`` compares a record with a
flush point.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Parameter
     - Meaning
   * - ``Cfg``
     - Configuration struct (``csl_cfg_t``). The default is ``CslCfgA``, or
       ``CslCfgB`` when ``CSL_VARIANT_B`` is defined. ``CslCfgFormal`` is the
       small configuration for proofs. Other values are not supported.
   * - ``dispatch_t`` to ``reg_rsp_t``
     - Port payload types. The defaults are the structs of ``csl_pkg`` named
       in the port tables below. A replacement must keep every field that
       this page names.

.. list-table:: Configuration fields
   :header-rows: 1
   :widths: 25 15 15 45

   * - Field
     - ``CslCfgA``
     - ``CslCfgB``
     - Meaning
   * - ``variant``
     - ``VARIANT_A``
     - ``VARIANT_B``
     - Read back in CONFIG. Variant B holds its lines in two replicated
       pairs of banks (see Replicated pairs)
   * - ``banks``
     - 4
     - 4
     - Cache banks and slices
   * - ``stb1_entries``
     - 16
     - 16
     - Entries per STB1
   * - ``stb2_entries``
     - 112
     - 112
     - Stores in flight
   * - ``window_entries``
     - 8
     - 8
     - Written-store window beside STB2
   * - ``lq_entries``
     - 160
     - 160
     - Loads in flight (LQ operations)
   * - ``mshr_entries``
     - 16
     - 16
     - Miss status holding registers
   * - ``drain_entries``
     - 8
     - 8
     - Line entries of the drain, at least 5, because a smaller drain can
       refuse the second part of a split store forever (see Drain on the
       Design page)
   * - ``wb_entries``
     - 8
     - 8
     - Line entries of each bank write buffer
   * - ``wb_force_level``
     - 6
     - 6
     - Write-buffer occupancy from which an update outranks µops
   * - ``dtlb_entries``
     - 64
     - 64
     - DTLB entries
   * - ``walks``
     - 4
     - 4
     - Walks outstanding on the walker port
   * - ``reroute_depth``
     - 6
     - 3
     - Reroute queue entries per slice
   * - ``bank_pred_entries``, ``store_set_entries``, ``nfs_entries``
     - 1024, 1024, 512
     - 1024, 1024, 512
     - Entries of each bank predictor table, of the store-set table and
       of the non-forwarding store table (powers of two)
   * - ``drain_timeout``
     - 64
     - 64
     - Idle cycles after which the drain writes an entry
   * - ``reset_tso``
     - 0
     - 0
     - Ordering mode after reset (1 selects TSO)

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 25 40

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - Core clock, 400 MHz
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous reset, active low, released synchronously to ``clk_i``
   * - ``dispatch_valid_i``
     - in
     - ``logic``
     - A dispatch group is offered
   * - ``dispatch_ready_o``
     - out
     - ``logic``
     - The group is accepted whole
   * - ``dispatch_i``
     - in
     - ``csl_dispatch_t``
     - Up to four µops in program order
   * - ``dispatch_rsp_o``
     - out
     - ``csl_dispatch_rsp_t``
     - Identifiers of each slot, in the same cycle
   * - ``predict_o``
     - out
     - ``csl_predict_t``
     - Predictions for the group accepted in the previous cycle
   * - ``issue_valid_i[s]``
     - in
     - ``logic [3:0]``
     - A µop is offered on port *s*
   * - ``issue_ready_o[s]``
     - out
     - ``logic [3:0]``
     - Port *s* accepts a µop
   * - ``issue_i[s]``
     - in
     - ``csl_issue_t [3:0]``
     - The µop
   * - ``load_data_valid_o[s]``
     - out
     - ``logic [3:0]``
     - A load return on port *s*
   * - ``load_data_o[s]``
     - out
     - ``csl_load_data_t [3:0]``
     - Load identifier and data, or a cancel
   * - ``complete_o``
     - out
     - ``csl_complete_t``
     - Up to four load and four other completions a cycle
   * - ``commit_i``
     - in
     - ``csl_commit_t``
     - Retire counts and the go signal, every cycle
   * - ``redispatch_valid_o``
     - out
     - ``logic``
     - A redispatch request is offered
   * - ``redispatch_ready_i``
     - in
     - ``logic``
     - The core takes the request
   * - ``redispatch_o``
     - out
     - ``csl_redispatch_t``
     - The load to redispatch from
   * - ``flush_valid_i``
     - in
     - ``logic``
     - Roll back in this cycle
   * - ``flush_i``
     - in
     - ``csl_flush_t``
     - First identifiers removed
   * - ``sfence_valid_i``
     - in
     - ``logic``
     - An SFENCE.VMA is offered
   * - ``sfence_ready_o``
     - out
     - ``logic``
     - The SFENCE.VMA is accepted
   * - ``sfence_i``
     - in
     - ``csl_sfence_t``
     - Scope of the SFENCE.VMA
   * - ``xlate_i``
     - in
     - ``csl_xlate_t``
     - Translation mode, ASID and privilege, every cycle
   * - ``ptw_req_valid_o``
     - out
     - ``logic``
     - A walk request is offered
   * - ``ptw_req_ready_i``
     - in
     - ``logic``
     - The walker accepts the request
   * - ``ptw_req_o``
     - out
     - ``csl_ptw_req_t``
     - Walk request
   * - ``ptw_rsp_valid_i``
     - in
     - ``logic``
     - A walk response, always taken
   * - ``ptw_rsp_i``
     - in
     - ``csl_ptw_rsp_t``
     - Walk response
   * - ``l2_req_valid_o``
     - out
     - ``logic``
     - An L2 request is offered
   * - ``l2_req_ready_i``
     - in
     - ``logic``
     - The L2 accepts the request
   * - ``l2_req_o``
     - out
     - ``csl_l2_req_t``
     - READ, WRITE or AMO
   * - ``l2_rsp_valid_i``
     - in
     - ``logic``
     - An L2 response is offered
   * - ``l2_rsp_ready_o``
     - out
     - ``logic``
     - The LSU accepts the response
   * - ``l2_rsp_i``
     - in
     - ``csl_l2_rsp_t``
     - FILL, WRITE_ACK, AMO_RESP or PROBE
   * - ``probe_ack_o``
     - out
     - ``logic``
     - One-cycle pulse acknowledging the oldest unacknowledged probe
   * - ``link_active_o``
     - out
     - ``logic``
     - The LSU is out of reset and its L2 state is valid
   * - ``link_ready_i``
     - in
     - ``logic``
     - The L2 has cleared its state for this LSU and accepts traffic
   * - ``reg_req_valid_i``
     - in
     - ``logic``
     - A register access is offered
   * - ``reg_req_ready_o``
     - out
     - ``logic``
     - The access is accepted
   * - ``reg_req_i``
     - in
     - ``csl_reg_req_t``
     - Address, direction and write data
   * - ``reg_rsp_valid_o``
     - out
     - ``logic``
     - Response pulse, one cycle after an accepted access
   * - ``reg_rsp_o``
     - out
     - ``csl_reg_rsp_t``
     - Read data and error

Dispatch
--------

The core offers a group of up to four µops in program order. Slot 0 is the
oldest, and the valid slots must be contiguous from slot 0. The LSU accepts
the whole group or none of it. The core must not assert
``dispatch_valid_i`` in a cycle in which it asserts ``flush_valid_i``.

.. list-table:: ``csl_dispatch_slot_t`` (``dispatch_i.slot[k]``)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - The slot holds a µop
   * - ``op``
     - 3
     - ``mem_op_e``: load, store, LR, SC, AMO, FENCE or FENCE.TSO
   * - ``size``
     - 2
     - ``mem_size_e``: 1, 2, 4 or 8 bytes
   * - ``is_unsigned``
     - 1
     - Zero-extend a load result
   * - ``aq``, ``rl``
     - 1, 1
     - Acquire and release bits of LR, SC and AMO
   * - ``amo_op``
     - 4
     - ``amo_op_e`` of an AMO
   * - ``fence_pred``, ``fence_succ``
     - 4, 4
     - Predecessor and successor sets of a FENCE (bit 0 ``FENCE_W``, 1
       ``FENCE_R``, 2 ``FENCE_O``, 3 ``FENCE_I``)
   * - ``rob_id``
     - 9
     - ROB entry, returned on completion and redispatch
   * - ``pc``
     - 64
     - Program counter of the instruction

``dispatch_ready_o`` is never asserted when the LQ or STB2 lacks an entry
for an operation of the group, or when the atomics unit lacks a record for
an LR, SC, AMO, FENCE or FENCE.TSO of the group. The atomics unit holds eight
records. A record is held from dispatch until its µop completes after
``go`` without an exception, or until a flush removes it, so a µop that
completes with an exception keeps its record until the flush of its trap. A
record whose µop completes in cycle *t* counts as free from cycle *t* + 1.
``dispatch_ready_o`` is asserted in every cycle outside reset in
which the LQ, STB2 and the atomics unit each have four or more free entries.
STB2 entries whose stores left for the write buffers in the previous cycle
count as free only from the next cycle on, and an LQ entry that
``commit_i.loads`` retires in cycle *t* counts as free from cycle *t* + 2.
In between, it may depend on the group offered in the same cycle. The core must not make
``dispatch_valid_i`` depend on ``dispatch_ready_o``.

``dispatch_rsp_o.slot[k]`` gives the ``lq_id``, ``sq_id`` and ``amo_id`` of
slot *k* in the cycle of the transfer (see Identifiers). The first LQ
operation dispatched after reset receives LQ id 0, the first STB2 operation
SQ id 0 and the first LR, SC, AMO, FENCE or FENCE.TSO record id 0. After a
flush, the next LQ operation receives ``flush_i.lq_id``, the next STB2
operation ``flush_i.sq_id`` and the next LR, SC, AMO, FENCE or FENCE.TSO
``flush_i.amo_id``.

.. list-table:: ``csl_dispatch_ids_t`` (``dispatch_rsp_o.slot[k]``)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``lq_id``
     - 9
     - LQ entry, or load boundary
   * - ``sq_id``
     - 8
     - STB2 entry, or store boundary
   * - ``amo_id``
     - 4
     - Atomics record, or atomics boundary

The response is combinational from ``dispatch_i`` in the cycle of the
transfer. The core must therefore drive ``dispatch_i`` within the first
quarter of the cycle and take ``dispatch_rsp_o`` in its last quarter
(625 ps each at 400 MHz), which leaves the LSU half the cycle for the path.

In the cycle after a group is accepted, ``predict_o.slot[k]`` gives the
prediction for slot *k* (see Predictions).

An LR, SC or AMO must have size ``SIZE_W`` or ``SIZE_D``, and its
``is_unsigned`` is ignored. ``amo_op`` is read for an AMO only, and
``fence_pred`` and ``fence_succ`` for a FENCE only. See Atomics and fences
under Memory model for how these operations execute.

Predictions
-----------

The LSU predicts, for every load and store it accepts, the bank that the
access will use, whether a store will forward to a load, and which older store
a load should wait for. The predictions are hints. You may follow them, ignore
them or follow them in part, and the values the LSU returns, the stores it
writes and its completions are the same whatever you do. A wrong prediction
costs time only: a wrong bank is rerouted, a wrong ``nfs`` bit makes a load
wait or be redispatched, and a wrong wait delays a load.

For a group accepted in cycle *t*, ``predict_o`` holds the predictions of its
slots in cycle *t* + 1 only. In every other cycle, and while ``rst_ni`` is
low, ``predict_o`` is zero. The prediction of slot *k* depends only on the
µops of slots 0 to *k* of its group and on the predictor state at the start
of cycle *t*, so a µop that is flushed later still has a valid prediction.

.. list-table:: ``csl_predict_slot_t`` (``predict_o.slot[k]``)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Slot *k* of the group was a ``MEM_LOAD`` or a ``MEM_STORE``. The
       other fields are 0 when ``valid`` is 0
   * - ``bank``
     - 2
     - Predicted bank of the first byte of the access. In variant B only the
       pair (VA[6]) is predicted and ``bank`` names the lower bank of the
       pair (0 or 2)
   * - ``nfs``
     - 1
     - A store is predicted not to forward to any load. Always 0 for a load
   * - ``wait_valid``
     - 1
     - A load is predicted to depend on an older store. Always 0 for a store
   * - ``wait_sq_id``
     - 8
     - SQ id of that store when ``wait_valid`` is 1, otherwise 0

A store with ``nfs`` set may be issued on any port with its ``nfs`` issue bit
set. When ``wait_valid`` is 1, ``wait_sq_id`` names a store of an earlier
group, or of an older slot of the same group, that had not committed before
the cycle in which the load's group was accepted. You should hold the load until that store has
issued. A wait on a store that has already issued, committed or been flushed
is already met.

The predictors learn from the µops that retire. A load trains the bank
predictor when ``commit_i.loads`` retires it, and a store trains the bank,
non-forwarding and store-set predictors when ``commit_i.stores`` commits it.
A µop removed by a flush never trains. The tables are reset with the LSU, so
after every reset the predictions of a given µop stream are the same: bank 0
for every access (bank 0 or pair 0 in variant B), ``nfs`` 0 and no wait,
until training changes them. The tables, their sizes and the update rules are
given on the Design page.

Issue
-----

Each slice *s* has its own issue port. The core issues a load on the port of
its predicted bank, which is VA[7:6] in the four-bank map of variant A. In
variant B it issues a load on either port of its predicted pair (see
Replicated pairs). A store with ``nfs`` set is predicted not to forward and
may be issued on any port. A µop whose prediction is wrong is rerouted
inside the LSU and the core is not involved.

.. list-table:: ``csl_issue_t`` (``issue_i[s]``)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``is_store``
     - 1
     - 1 for a store, 0 for a load
   * - ``size``
     - 2
     - Access size, as dispatched
   * - ``is_unsigned``
     - 1
     - Zero-extend the load result, as dispatched
   * - ``lq_id``
     - 9
     - LQ id from dispatch
   * - ``sq_id``
     - 8
     - SQ id from dispatch
   * - ``base``
     - 64
     - Base register value
   * - ``offset``
     - 12
     - Immediate, sign-extended and added to ``base`` to form the VA
   * - ``store_data``
     - 64
     - Store data in the low ``size`` bytes
   * - ``pred_bank``
     - 2
     - Predicted bank. It must equal *s* except for a store with ``nfs`` set
   * - ``skip_stb1``
     - 1
     - The load takes no byte from STB1. Set on a load re-dispatched after a
       request with ``skip_stb1`` set. It may also be set on any other load,
       which costs time only
   * - ``pair_issue``
     - 1
     - Pair issue of a store in variant B (see Replicated pairs). Must be 0
       in variant A, for a load and with ``nfs`` set
   * - ``nfs``
     - 1
     - Store predicted not to forward. It is never written into STB1, so
       no load takes its bytes before it reaches the write buffer

``issue_ready_o[s]`` depends on registered state only. The core may issue a
µop from the cycle after its group was accepted, and issues each µop once per
dispatch. Its identifiers, size and sign must match its dispatch. A µop
accepted in the cycle of a flush that removes its entry is discarded. After
a flush, withdraw or replace every offer whose µop it removed. This is an
exception to the rule that valid is held until the transfer.

An LR is issued like a load (``is_store`` = 0), on the port of its bank or
any other. An SC is issued with ``is_store`` = 1 and its data in
``store_data``, and an AMO with ``is_store`` = 1 and its operand in the low
``size`` bytes of ``store_data``. An SC or AMO may be issued on any port.
The LSU treats it as a store with ``nfs`` set, whatever ``nfs`` and
``pred_bank`` say, so it is never written into STB1 and is performed on the
slice of the port that took it. Fences are not issued. The identifiers of
each are those returned at its dispatch.

Loads and stores of any alignment are performed without an exception. An
LR, SC or AMO whose address is not a multiple of its size raises an
address-misaligned exception and is not performed. An
access that crosses an
aligned 8-byte granule is performed as two parts, which may lie in two lines,
two banks or two pages.

Replicated pairs
~~~~~~~~~~~~~~~~

In variant B, banks 0 and 1 form pair 0 and banks 2 and 3 form pair 1. Both
banks of a pair hold the same lines, so the cache holds 32 KiB. VA[6]
selects the pair, VA[12:7] the set and VA[12] the alias (see Bank fences).
The A+B=K check tests the pair bit only, so a µop issued on either port of
the right pair is not rerouted. A rerouted µop moves to the bank of the
right pair that has its port's low bit (port 1 to bank 3, for example).

A load reads only the bank of the port it was issued on, and takes STB1
bytes only from that bank's STB1. Apart from STB1, either bank of the pair
returns the same data.

A store that may forward is pair-issued: you offer it on both ports of its
pair (ports 0 and 1, or 2 and 3) in the same cycle, with ``pair_issue`` = 1
and identical fields except ``pred_bank``, which names each port. Start a
pair offer in a cycle in which both ports are ready, so that it is accepted
whole. The store is then written into both STB1s of the pair. It is one
store for everything else: it writes STB2 once, searches the LQ once,
completes once on ``complete_o.other`` and counts once in COUNTER1.

A pair offered otherwise is legal. A half that is accepted alone (offered
on one port only, or while the other port was not ready) executes as an
ordinary store of its port and is written into the STB1 of that bank only.
Withdraw the other half then, which is an exception to the rule that valid
is held until the transfer, and never issue it again. A load of the other
bank cannot take the store's bytes from STB1 and is redispatched with
``skip_stb1`` set if it needs them, which costs time only.

A store with ``nfs`` set is issued on one port with ``pair_issue`` = 0 and
is written into neither STB1. Loads, LR, SC and AMO always have
``pair_issue`` = 0. In the fenced map only banks 0 and 2 are active, and
every store is issued on one port with ``pair_issue`` = 0. A store that was
offered as a pair before a BANKS write and is accepted as a pair after the
fence to the fenced map executes once, through the lower port, and its upper
half is discarded.

Fills, probes, evictions and write-buffer updates reach both banks of a
pair, and each line is installed, evicted and invalidated in both banks in
the same cycle. A probe takes one slot in both banks together and is
acknowledged once. LQ replays and split-load returns use the lower bank of
the pair (bank 0 or 2) for an even LQ index and the upper bank for an odd
one. A store with ``nfs`` set that replays after a DTLB miss chooses its
bank by SQ index in the same way. A store without ``nfs`` replays through
both banks of its pair in one slot and is written into both STB1s, whether
it was pair-issued or accepted alone, and it still writes STB2 and completes
once.

Load data
---------

``load_data_o[s]`` carries ``cancel``, ``lq_id`` and ``data``. There is no
ready signal and you must take every return. ``data`` is the loaded value,
aligned and sign- or zero-extended to 64 bits.

For a load accepted on port *s* in cycle 0, port *s* shows in cycle 4 one of
these:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Return in cycle 4
     - Meaning
   * - ``lq_id`` of the load, ``cancel`` = 0
     - The load hit in its predicted bank, or took every byte from STB1.
       This is its value unless a later non-cancelled return replaces it.
   * - ``lq_id`` of the load, ``cancel`` = 1
     - The data will come later.
   * - No return for this ``lq_id``
     - The load was rerouted. The data will come later.

A load that took no byte from STB1 shows ``cancel`` = 0 in cycle 4 only when
no older store that the cache could not show to it covers any of its bytes.
A load that took a byte from STB1 may show ``cancel`` = 0 and later be named
in a redispatch request, and then it never completes. While SSBD is in force,
``cancel`` = 0 in cycle 4 also requires that every older store has executed
and that the load took no byte from STB1.

The data then comes in a later return with ``cancel`` = 0, on any port,
unless the load completes with an exception. Cancelled returns may also
appear for the parts of a split load and for replays, and they carry no
data. Returns that name the ``lq_id`` of an LR or AMO carry no meaning, and
you must ignore them. Their values come on ``complete_o.other``. In one
cycle at most one non-cancelled return names a given
``lq_id``. The value of a load is its last non-cancelled return before its completion on
``complete_o.load``. A load removed by a flush in cycle *t* has no return
after cycle *t*.

Forwarding from STB1
~~~~~~~~~~~~~~~~~~~~

Each bank keeps its 16 most recently executed stores that are still in
STB2 in its STB1, and a load of the bank takes each byte from the most
recently executed of them that covers it. The data comes in cycle 4 as for
a hit, also when the line is not in the L1. A load that takes every byte
from STB1 sends no READ, so a FILL with ``error`` set for its line does not
fault it. A load sees a store of its bank
when it is issued on the bank's port one cycle or more after the store
(issue distance 1). A µop that was rerouted counts from the cycle in which
it reached its bank, which is no earlier than it would have been without the
reroute. In variant B a pair-issued store is a store of both banks of its
pair, so a load sees it on either port of the pair. A store without
``nfs`` that replayed after a DTLB miss is a store of both banks as well,
and a load issued on either port of the pair in or after the cycle in which
the store completes sees it. Each part of the upper half of a pair-issued
store is discarded when it has not reached its bank 32 cycles after its
issue, or when it reaches it after the store's commit. A part of the upper
half that arrives after the store's replay and then misses the DTLB removes
the replay's entry. Loads of the upper bank then do not see that
part, and one that needs its bytes is redispatched with ``skip_stb1`` set,
which costs time only.

A load whose bytes come partly from STB1 and whose line misses returns
``cancel`` = 1 in cycle 4 and takes its data after the fill, when the STB1
bytes are read again. A load issued with ``skip_stb1`` set and a store
issued with ``nfs`` set never meet in STB1.

STB1 compares no program ages, so a load can read a byte of a younger store
or of an older store that is not the youngest one before it. Such a load
never completes with that byte. Its STB2 check fails and the LSU asks for a
redispatch with ``skip_stb1`` set.

Completion
----------

``complete_o.load[k]`` and ``complete_o.other[k]`` are four slots each, and
the slot number carries no meaning. Completions come in any order. Every
dispatched µop completes exactly once unless a flush removes it first. Loads
complete on ``complete_o.load``. Stores, LR, SC, AMO and fences complete on
``complete_o.other``.

.. list-table:: ``csl_complete_slot_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - The slot holds a completion
   * - ``rob_id``
     - 9
     - ROB id from dispatch
   * - ``exception``
     - 1
     - The µop raised an exception
   * - ``cause``
     - 5
     - Exception cause (see below), 0 when ``exception`` is 0
   * - ``tval``
     - 64
     - Virtual address of the first byte of the faulting part
   * - ``value``
     - 64
     - Value of an LR or AMO, sign-extended from its size, or the result
       of an SC (0 for success, 1 for failure). 0 for stores and fences

A load completes on ``complete_o.load`` once its STB2 check has passed and
no part of it is outstanding. A load that is not split, hits its predicted
bank and passes its check on the first access completes in cycle 6 after its
issue, four cycles after its bank access. Every load access that is checked,
replays included, has its check decided four cycles after its bank access. A store completes on ``complete_o.other`` three cycles after the
last of its parts was translated in E3, which is cycle 6 for a store that
needs no reroute and hits the DTLB. The delay lets the ordering search of the
store finish first: a redispatch request that a store causes is presented on
``redispatch_o`` no later than the cycle in which that store completes.

.. list-table:: Exception causes
   :header-rows: 1
   :widths: 45 15 15 25

   * - Event
     - Load
     - Store
     - Source
   * - Sv48 page fault (permission, non-canonical, walker ``page_fault``)
     - 13
     - 15
     - DTLB
   * - Access fault (bare or M mode with VA[63:56] not zero, walker
       ``access_fault``)
     - 5
     - 7
     - DTLB
   * - FILL with ``error`` set
     - 5
     - not applicable
     - L2
   * - LR, SC or AMO address not a multiple of its size
     - 4
     - 6
     - LSU
   * - AMO_RESP with ``error`` set
     - not applicable
     - 7
     - L2

An LR takes the causes of a load, and an SC or AMO those of a store,
including the Sv48 permissions of a store. When both parts of a split
access fault, the first part is reported. A misaligned LR, SC or AMO is
reported before translation and has ``tval`` set to its address.

Commit
------

``commit_i`` is sampled in every cycle outside reset and has no handshake.

.. list-table:: ``csl_commit_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``loads``
     - 3
     - 0 to 4. Retires the oldest LQ entries, which must have completed
       without an exception in an earlier cycle
   * - ``stores``
     - 2
     - 0 to 2. Commits the oldest uncommitted STB2 entries, which must have
       completed without an exception in an earlier cycle
   * - ``go``
     - 1
     - The LR, SC, AMO, FENCE or FENCE.TSO named by ``go_rob_id`` is the
       oldest µop in the ROB and may execute
   * - ``go_rob_id``
     - 9
     - ROB id of that µop

A committed store is never removed by a flush. It reaches the L2 later
(see Drain and write acknowledgements under Memory model). The core never
commits a µop that completed with an exception. It takes the trap and
flushes it.

The core asserts ``go`` for an LR, SC, AMO, FENCE or FENCE.TSO once the µop
is the oldest in the ROB, every older LQ operation has retired and every
older store is committed. It may keep ``go`` asserted, naming the same µop,
until the µop completes, and a µop executes once for each dispatch. ``go``
may come before the µop is issued, and is never given to a µop that has
completed with an exception. Between ``go`` and the completion of the µop,
the core must not flush it, except to answer a redispatch request that names
it. After the completion, an LR or AMO is retired
with ``commit_i.loads`` and an SC is committed with ``commit_i.stores``, like
any other LQ operation or store. A fence needs no count.

Redispatch and flush
--------------------

The LSU asks for a redispatch when a load has performed in a way that could
break the memory model. ``redispatch_o`` names the load:

.. list-table:: ``csl_redispatch_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``rob_id``
     - 9
     - ROB id of the load
   * - ``lq_id``
     - 9
     - LQ id of the load
   * - ``sq_id``
     - 8
     - Store boundary of the load
   * - ``skip_stb1``
     - 1
     - Issue the re-dispatched load with ``skip_stb1`` set. Set when the
       load failed its STB2 check

A load fails its STB2 check when, for some byte, the youngest older store
that covers the byte and that the cache could not show to the load is not
the store that STB1 supplied the byte from, or when STB1 supplied a byte that
no such store covers. The request for a failed check is presented from cycle
7 after the issue of the failing access, with ``skip_stb1`` = 1. That is one
cycle after the check result, because the LSU presents every redispatch
request from a register. The oldest cause among the LQ entries, the failure
of cycle 6 included, is loaded into it at the end of that cycle. A load issued
with ``skip_stb1`` set never fails its check. It waits instead until its
covering older stores have left STB2 and replays, so it completes after at
most one more check than it has older stores, each replay within the replay
bound on the Design page.

While ``redispatch_valid_o`` waits for ``redispatch_ready_i``, the LSU may
replace the request with one for an older load, never with one for a younger
load. The core must not commit any load in a cycle in which
``redispatch_valid_o`` is high, because a load older than the named one may
have a cause that is not yet presented. When a flush removes the named load, ``redispatch_valid_o`` falls in the
next cycle. A request accepted in the cycle of a flush that removes its load
is void. After accepting a request, the core must flush to its ``lq_id`` and
``sq_id``, with the ``amo_id`` that the named µop received at dispatch, and
dispatch again from the load.

The core flushes with ``flush_valid_i`` and ``flush_i``, for a redispatch or
for its own reasons. To flush from a µop, the core gives the three
identifiers that the µop received at dispatch.

.. list-table:: ``csl_flush_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``lq_id``
     - 9
     - First LQ id removed
   * - ``sq_id``
     - 8
     - First SQ id removed
   * - ``amo_id``
     - 4
     - First atomics record id removed

A flush in cycle *t* removes, at the end of cycle *t*, every LQ entry not
older than ``flush_i.lq_id``, every uncommitted STB2 entry not older than
``flush_i.sq_id`` and every atomics record not older than
``flush_i.amo_id``, and kills their µops in every stage and queue. From cycle
*t* + 1 no load data, completion or redispatch request names a removed µop.
In cycle *t* itself you must ignore outputs that name them.

``flush_i.lq_id`` must lie between the oldest LQ entry and the next LQ id to
be allocated, both included. ``flush_i.sq_id`` must lie between the oldest
STB2 entry that is still uncommitted after the commits of cycle *t* and the
next SQ id to be allocated, both included. ``flush_i.amo_id`` must lie
between the oldest held atomics record and the next record id to be
allocated, both included. The core therefore never flushes an LR, SC, AMO
or fence that has completed without an exception.

Translation
-----------

The DTLB registers ``xlate_i`` and translates each access in E2 under the
value that ``xlate_i`` had in the cycle before, so a µop issued in the cycle
of a change or later translates under the new value. If you change
``xlate_i`` while µops are in flight, each of them translates under either
the old or the new value.

.. list-table:: ``csl_xlate_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``sv48``
     - 1
     - satp.MODE is Sv48
   * - ``asid``
     - 16
     - Current ASID
   * - ``priv``
     - 2
     - ``priv_e``: effective privilege of loads and stores (U, S or M)
   * - ``sum``
     - 1
     - mstatus.SUM
   * - ``mxr``
     - 1
     - mstatus.MXR

Translation is off when ``sv48`` is 0 or ``priv`` is ``PRIV_M``. The PA is
then VA[55:0], and an access with any of VA[63:56] set takes an access
fault. Under Sv48, an address whose bits 63 to 47 are not all equal takes a
page fault. The leaf permissions are checked as follows, and any failure is
a page fault:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Requires
   * - Load
     - R, or X with MXR
   * - Store
     - W and D
   * - Any access
     - A
   * - U mode
     - U
   * - S mode on a page with U set
     - SUM

SFENCE.VMA
~~~~~~~~~~

``sfence_valid_i`` and ``sfence_ready_o`` form a valid/ready port.
``sfence_ready_o`` depends on registered state only.

.. list-table:: ``csl_sfence_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``by_va``
     - 1
     - Only translations of ``va`` are removed (rs1 not x0)
   * - ``by_asid``
     - 1
     - Only translations of ``asid`` are removed, global ones kept (rs2 not
       x0)
   * - ``va``
     - 64
     - Virtual address
   * - ``asid``
     - 16
     - Address space

An SFENCE.VMA accepted in cycle *t* removes the DTLB entries in its scope at
the end of cycle *t*. Lookups in E2 in cycle *t* + 1 or later do not use
them. Every walk outstanding in cycle *t* that it covers becomes stale,
including a walk whose response arrives in cycle *t*. A walk is covered
when, with ``by_va``, its VA lies in the same 1 GiB region as ``va``, and,
with ``by_asid``, its ASID equals ``asid``, whatever leaf it returns. No
later miss merges into a stale walk, its response is not installed whether
or not it carries a fault, and the µops waiting on it look up the DTLB again
and walk anew.

Walker
~~~~~~

A DTLB miss sends one walk request per missing page and ASID, and further
misses to that page merge into it. Up to ``walks`` (4) walks are outstanding,
each with its own ``id``.

.. list-table:: ``csl_ptw_req_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 2
     - Walk id, not reused before its response
   * - ``vpn``
     - 36
     - VA[47:12]
   * - ``asid``
     - 16
     - ASID of the access

.. list-table:: ``csl_ptw_rsp_t``
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 2
     - Walk id of the request
   * - ``ppn``
     - 44
     - PPN of the leaf. Bits below the page size are ignored
   * - ``page_size``
     - 2
     - ``page_size_e``: 4 KiB, 2 MiB or 1 GiB
   * - ``d``, ``a``, ``g``, ``u``, ``x``, ``w``, ``r``
     - 7
     - Leaf PTE bits
   * - ``page_fault``
     - 1
     - The walk found no valid leaf (including a misaligned superpage)
   * - ``access_fault``
     - 1
     - The walk's memory access failed

The walker answers every accepted request exactly once, no earlier than the
cycle after it was accepted, in any order. ``ptw_rsp_valid_i`` has no ready
and the LSU takes every response. The walker does not set A or D bits. The
walker must be reset together with the LSU.

L2 channels
-----------

Requests
~~~~~~~~

.. list-table:: ``csl_l2_req_t``
   :header-rows: 1
   :widths: 20 10 20 50

   * - Field
     - Bits
     - Used by
     - Meaning
   * - ``op``
     - 2
     - all
     - ``L2_READ``, ``L2_WRITE`` or ``L2_AMO``
   * - ``line``
     - 50
     - all
     - PA[55:6]
   * - ``alias_bits``
     - 2
     - READ
     - Alias under which the line is filled: VA[13:12] of the miss while
       four banks are in force in variant A, and {0, VA[12]} under the
       two-bank map and in variant B, whose two pairs count as two banks
   * - ``mshr_id``
     - 4
     - READ
     - MSHR that waits for the FILL
   * - ``data``
     - 512
     - WRITE
     - Byte *i* of the line in ``data[i]``
   * - ``mask``
     - 64
     - WRITE
     - Bytes to write, never zero
   * - ``amo_op``, ``amo_size``, ``amo_offset``, ``amo_operand``
     - 4, 2, 6, 64
     - AMO
     - Operation, size (``SIZE_W`` or ``SIZE_D``), byte offset of the
       naturally aligned word in the line, and operand in the low ``size``
       bytes
   * - ``aq``, ``rl``
     - 1, 1
     - AMO
     - Ordering bits of the AMO

The LSU keeps at most one READ outstanding per line and per MSHR. It sends
no READ for a line while the drain holds stores to that line that the L2 has
not accepted. It sends no request while ``link_ready_i`` is low.

At most one AMO is outstanding. The LSU sends an AMO only when no READ of its
line is outstanding, and sends no READ of that line from then until the
AMO_RESP arrives. The WRITE of a successful SC carries the SC's bytes only
and is acknowledged like any other WRITE. An AMO and the WRITE of an SC are
sent only when every older store has its WRITE_ACK, and no younger store is
sent before the AMO_RESP arrives or the WRITE of the SC is accepted, so the
L2 accepts the LSU's WRITEs and AMOs in program order whatever their lines.

Responses
~~~~~~~~~

.. list-table:: ``csl_l2_rsp_t``
   :header-rows: 1
   :widths: 20 10 25 45

   * - Field
     - Bits
     - Used by
     - Meaning
   * - ``op``
     - 2
     - all
     - ``L2_FILL``, ``L2_WRITE_ACK``, ``L2_AMO_RESP`` or ``L2_PROBE``
   * - ``mshr_id``
     - 4
     - FILL
     - MSHR of the READ
   * - ``line``
     - 50
     - PROBE
     - PA[55:6] of the probed line
   * - ``alias_bits``
     - 2
     - PROBE
     - Alias of the L1 copy recorded by the L2, or 0 when none is recorded
   * - ``data``
     - 512
     - FILL, AMO_RESP
     - Line data, or the old value of an AMO in its ``amo_size`` bytes at
       ``amo_offset`` of the request
   * - ``error``
     - 1
     - FILL, WRITE_ACK, AMO_RESP
     - The L2 could not perform the request

The L2 sends one FILL per READ, one WRITE_ACK per WRITE and one AMO_RESP per
AMO. A probe accepted in cycle *t* is
acknowledged by a ``probe_ack_o`` pulse in cycle *t* + 1 or later, after the
L1 copy of the line (if any) has been invalidated and the LQ has been
searched for loads of the line. Acknowledgements come in probe order, one
pulse per probe.

A FILL with ``error`` set installs nothing, and the loads waiting on it
complete with a load access fault. A WRITE_ACK with ``error`` set sets
ERROR.WRITE_ERROR. The store itself has already completed and no exception
is raised.

L2 contract
~~~~~~~~~~~

The L2 is outside this block, but the LSU relies on the rules below, and the
testbench L2 model must keep them.

#. The L2 performs requests to one line in the order it accepts them, and
   performs this LSU's WRITEs and AMOs in the order it accepts them,
   whatever their lines.
#. WRITE_ACKs come in the acceptance order of their WRITEs. A WRITE is
   globally visible when its WRITE_ACK is sent, and the LSU treats a store as
   visible to other harts only then.
#. Before another agent's write to a line is performed, the L2 sends a PROBE
   for the line and waits for its acknowledgement. It does so even when it
   has recorded no L1 copy of the line, because the probe must also reach the
   LQ. Every request accepted before that acknowledgement is ordered before
   the remote write.
#. The L2 keeps at most one alias of a line in this L1. Before it fills a
   line under a new alias, it probes the old one, and that PROBE precedes the
   FILL on the response channel.
#. A FILL sent before a pending remote write to its line is performed is
   followed by a PROBE for the line, and the remote write is performed only
   once that PROBE has been acknowledged as well.
#. The L2 accepts requests without waiting for probe acknowledgements, and
   the LSU accepts responses without waiting to send requests.
#. The L2 performs an AMO when it accepts it, like a WRITE of this LSU, and
   returns the old value in AMO_RESP. It sends no PROBE to this LSU for its
   own AMO, and from then on it records no L1 copy of the line. An AMO_RESP
   with ``error`` set means that memory was not changed.
#. The L2 sends no response while ``link_ready_i`` is low.

The LSU keeps these rules on its side:

#. A PROBE takes effect after every FILL accepted before it. A fill that
   precedes a probe of its line is therefore invalidated by it.
#. A PROBE invalidates the line only in the set of its alias. The other
   alias sets are kept free of the line by the alias rule above and by the
   write-buffer rule on the Design page.
#. When the L2 accepts a READ, the bytes of the write-buffer entry of that
   line are dropped, because the drain has already written their stores.
   The entry stays until it has invalidated a copy of the line under any
   other alias, and until then a load that finds the line under another
   alias misses. Entries for the line created from that cycle on wait for
   the FILL and apply over it.
#. Lines are evicted silently. The L2's record may name a line that the L1
   no longer holds, and a probe for it is acknowledged like any other.
#. Before it sends an AMO, the LSU invalidates its own copy of the line under
   every alias. The L2 sends no PROBE for the AMO, and no ``probe_ack_o``
   pulse is given for this invalidation.

Link
~~~~

The link handshake tells the L2 when this LSU has lost its state.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Step
     - LSU
     - L2
   * - 1
     - Holds ``link_active_o`` low in reset.
     - On ``link_active_o`` low, drops this LSU's outstanding requests and
       owed responses, treats its pending probes as acknowledged and its L1
       as empty, then drives ``link_ready_i`` low.
   * - 2
     - After reset, raises ``link_active_o`` once ``link_ready_i`` is low.
     - Keeps ``link_ready_i`` low while ``link_active_o`` is low.
   * - 3
     - Sends no request and accepts no response while ``link_ready_i`` is
       low.
     - Raises ``link_ready_i`` after ``link_active_o`` rises.

The L2 lowers ``link_ready_i`` only in step 1. Holding ``link_active_o`` low
until ``link_ready_i`` falls makes sure that the L2 sees even a short reset.

Registers
---------

The register bus is a valid/ready request port and a response without
ready. ``reg_req_ready_o`` is high when no response is pending, and depends on
registered state only. A request accepted in cycle *t* is answered by
``reg_rsp_valid_o`` in cycle *t* + 1 exactly, so the bus takes at most one
request every two cycles.

.. list-table:: Register bus payloads
   :header-rows: 1
   :widths: 25 10 65

   * - Field
     - Bits
     - Meaning
   * - ``reg_req_i.addr``
     - 12
     - Byte address, a multiple of 4
   * - ``reg_req_i.write``
     - 1
     - 1 for a write
   * - ``reg_req_i.wdata``
     - 32
     - Write data
   * - ``reg_rsp_o.rdata``
     - 32
     - Read data, 0 for a write
   * - ``reg_rsp_o.error``
     - 1
     - The access was refused and changed nothing

An access to an unmapped or unaligned address, and a write to a read-only
register, answers ``error`` = 1 and changes nothing. A read of a write-only
register returns 0 without error. Reserved bits read 0 and ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 15 20 10 55

   * - Offset
     - Name
     - Access
     - Content
   * - 0x000
     - ID
     - RO
     - 0x43534C55
   * - 0x004
     - VERSION
     - RO
     - 0x00000100
   * - 0x008
     - CONFIG
     - RO
     - Build configuration (0x08081040 for variant A, 0x08081041 for B)
   * - 0x00C
     - STATUS
     - RO
     - Live state
   * - 0x010
     - ERROR
     - RW1C
     - Sticky error flags
   * - 0x014
     - COUNTER_CTRL
     - WO
     - Counter control
   * - 0x018
     - MODE
     - RW
     - Requested ordering mode and SSBD
   * - 0x01C
     - BANKS
     - RW
     - Requested bank map (see Bank fences)
   * - 0x100 + 8 *n*
     - COUNTER\ *n*\ _LO
     - RO
     - Low half of counter *n*. Reading it captures the high half
   * - 0x104 + 8 *n*
     - COUNTER\ *n*\ _HI
     - RO
     - High half of counter *n* as captured by the last read of
       COUNTER\ *n*\ _LO

.. list-table:: CONFIG
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 0
     - Variant (0 = A, 1 = B)
   * - 7:4
     - Banks
   * - 15:8
     - MSHR entries
   * - 23:16
     - Write-buffer entries per bank
   * - 31:24
     - Drain entries

.. list-table:: STATUS
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 0
     - TSO in force
   * - 1
     - SSBD in force
   * - 2
     - L2 link up (``link_active_o`` and ``link_ready_i`` both high)
   * - 3
     - STB2 empty
   * - 4
     - Drain acknowledged. Every store that has left STB2 has its WRITE_ACK
   * - 5
     - Switching. A MODE write is waiting for older stores (see Mode
       switches)
   * - 6
     - Fencing. A BANKS write is being carried out (see Bank fences)
   * - 11:8
     - Active banks, one bit a bank: 0xF for the full map, 0x3 for the
       fenced map of variant A and 0x5 for that of variant B

.. list-table:: ERROR and COUNTER_CTRL
   :header-rows: 1
   :widths: 25 10 65

   * - Register
     - Bits
     - Field
   * - ERROR
     - 0
     - WRITE_ERROR. Set when a WRITE_ACK carries ``error``. Writing 1 clears
       it.
   * - COUNTER_CTRL
     - 0
     - Writing 1 clears every counter. Writing 0 has no effect.
   * - MODE
     - 0
     - TSO. 1 selects TSO, 0 selects RVWMO. Reset value ``reset_tso``
   * - MODE
     - 1
     - SSBD. 1 disables speculative store bypass. Reset value 0
   * - BANKS
     - 0
     - FENCED. 1 selects the fenced map, 0 the full map. Reset value 0

The counters are 64 bits wide and wrap to zero. Events at the four slices
are counted separately, so a counter can advance by up to four in a cycle.

.. list-table:: Counters
   :header-rows: 1
   :widths: 10 25 65

   * - *n*
     - Name
     - Event
   * - 0
     - loads
     - A load part in E3, replays included
   * - 1
     - stores
     - A store part in E3, replays included
   * - 2
     - check waits
     - A load check that found an older store the cache cannot show yet
   * - 3
     - ordering violations
     - A store found a younger performed load that overlaps it
   * - 4
     - redispatch requests
     - A redispatch request accepted by the core
   * - 5
     - reroutes
     - A µop part sent to another slice
   * - 6
     - replays
     - An LQ or STB2 replay given a bank slot
   * - 7
     - misses
     - A translated load part in E3 that missed the L1, merges and refusals
       included

LR parts count as loads (COUNTER0) and SC parts as stores (COUNTER1). AMO
parts count in neither.

Memory model
------------

The LSU keeps RVWMO, or TSO when STATUS.TSO is set. After reset the mode
is ``reset_tso`` and SSBD is off. You change either with a write to MODE
while traffic runs, as described under Mode switches.

Loads
~~~~~

A load returns, for each byte, the value of the youngest older store to that
byte in program order, and otherwise memory. A load never returns a value
that breaks the ordering mode in force. The LSU reaches this by waiting,
replaying or asking for a redispatch, and a load that completes has passed
its check.

Drain and write acknowledgements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every committed store reaches the L2 exactly once, in a WRITE whose mask
covers its bytes. This holds for a store that crosses an aligned 8-byte
granule inside one line too, so another agent never sees part of it. A store
that crosses a line boundary is written in two WRITEs, one for each line.
Stores to one line reach the L2 in program order. Under TSO, all stores
reach the L2 in program order. Several stores to one line may be merged into
one WRITE, as the drain rules on the Design page allow.
STATUS bits 3 and 4 together tell you that every committed store is globally
visible.

Mode switches
~~~~~~~~~~~~~

A write to MODE accepted in cycle *t* takes effect in program order at the
dispatch point of that cycle. Every µop dispatched in cycle *t* or earlier
is older than the switch, and every µop dispatched from cycle *t* + 1 on is
younger. Reading MODE returns the value last written. STATUS bits 0 and 1
show the values in force. While a switch is pending, they keep the values
of the last completed switch, and STATUS.SWITCHING is set from cycle *t* + 1
until the switch completes.

While a switch is pending, the rules of both the old and the new values
apply, and the stronger wins: TSO applies if either value selects it, and
SSBD applies if either value sets it. A second MODE write accepted while a
switch is pending moves the switch point to its own cycle, and every value
written since the last completed switch keeps applying until the new point
completes.

The switch completes once every store older than its point has its
WRITE_ACK. Stores removed by a flush do not count, and a flush that removes
stores older than the point moves the point back to the flush. Let *d* be
the latest of cycle *t*, the cycle of the last such WRITE_ACK and the cycle
of the last flush that moves the point back. STATUS shows the new values,
and STATUS.SWITCHING is clear, no later than cycle *d* + 32. The flush
counts because the LSU cannot tell, until the flush comes, whether the older
stores it removes will commit, so the switch waits for them. From then on
only the new values apply to µops dispatched after the point. Reservations
and µops in flight survive a switch.

TSO applies to a load if it applied in the cycle of the load's dispatch or
applies in the current cycle. A load dispatched under TSO therefore keeps
TSO protection until it retires, even after a switch to RVWMO. A switch
places a barrier in the drain once every store older than its point has
reached the drain, and TSO write order applies to every store that reaches
the drain while TSO applies. Stores younger than the point that reach the
drain before the barrier is placed may lie in front of it.

Under SSBD a load's data is released only when every older store has its
address and no older store that the cache cannot yet show overlaps it.

Bank fences
~~~~~~~~~~~

The bank map decides which bank holds a line and which set it uses.

.. list-table:: Bank maps
   :header-rows: 1
   :widths: 30 20 15 15 20

   * - Map
     - Bank
     - Set
     - Alias
     - Active banks
   * - A, full
     - VA[7:6]
     - VA[13:8]
     - VA[13:12]
     - 0, 1, 2, 3
   * - A, fenced
     - VA[6]
     - VA[12:7]
     - VA[12]
     - 0, 1
   * - B, full
     - pair VA[6], either bank of the pair
     - VA[12:7]
     - VA[12]
     - 0, 1, 2, 3
   * - B, fenced
     - pair VA[6], bank 0 or 2
     - VA[12:7]
     - VA[12]
     - 0, 2

A write to BANKS that changes FENCED starts a fence. A write of the value
already requested changes nothing, and a write to BANKS while STATUS.FENCING
is set is refused with ``error`` = 1. Let the write be accepted in cycle
*t*. From cycle *t* + 1 STATUS.FENCING is set and every ``issue_ready_o``
is low. µops already accepted finish under the old map, and fills and probes
in flight are completed. The write buffers are then dropped (their stores
are already in the drain), every line of every bank is invalidated, every
STB1 entry is removed and the new map is put in force. Issue then reopens,
STATUS.FENCING clears and STATUS bits 11:8 show the new active banks. Loads
waiting in the LQ replay under the new map. Every issue port stays in use
under either map. A µop accepted on a port other than its bank's, such as
port 2 or 3 under the fenced map of variant A, is rerouted inside the LSU,
and a µop offered before the write stays valid on its port and is accepted
after issue reopens. Dispatch, commit, the drain,
STB2 and the LQ go on during a fence, so no store is lost, duplicated or
reordered. A fence completes within 3,000 cycles of cycle *t* with all 16
MSHRs busy against a 20-cycle L2.

Probes and squashes
~~~~~~~~~~~~~~~~~~~

A probe takes a slot of its bank, or the same slot of both banks of its
pair in variant B, invalidates the line in the set of its alias and
searches the LQ for loads of the line. It does so for every probe,
whether or not the L1 holds the line. The probe's slot comes after the
cycle in which the PROBE is taken from the response channel, and the probe
is acknowledged on ``probe_ack_o`` exactly three cycles after its slot,
unless a successful SC holds the acknowledgement (see Atomics and fences).

A load part performs when it reads the bank, and a load has performed on
line X when a part on X has performed. Let the probe's slot be cycle
*a* - 3, so that the probe is acknowledged in cycle *a* unless an SC holds
the acknowledgement. The LQ judges the probe in
cycle *a* - 1 from the state of its loads in that cycle. A load is a
candidate when it has a part on X that read the bank in cycle *a* - 4 or
earlier, the check of that part has not failed or made it wait in cycle
*a* - 2 or earlier, no part of the load faulted in cycle *a* - 2 or
earlier, and ``commit_i.loads`` has not retired the load in cycle *a* or
earlier. A candidate is squashed when one of these holds in cycle *a* - 1:

* in either mode, an older FENCE, AMO or acquire has not completed;
* when RVWMO applies to the load, an older load has an open part whose
  line is X or not yet translated, or a part that faulted;
* when TSO applies to the load, an older load has an open part.

A load with a faulted part completes with an exception and returns no value,
so it is no candidate, and a squash behind it costs nothing because the
exception flushes every younger load. The LQ therefore counts a faulted part
as a part on every line.

A part stays open until its check has passed in cycle *a* - 2 or earlier.
A part that has not yet read the bank, waits for a replay or faulted is
open, and so is every part of a load whose check failed and every part that
read the bank in cycle *a* - 5 or later. Loads are ``MEM_LOAD`` and
``MEM_LR`` entries. A load that hits returns its data two cycles after its
bank access, so the candidates are the loads whose non-cancelled return for
X came in cycle *a* - 2 or earlier.

The LQ records a bank access two cycles after it, which is why the probe is
judged two cycles after its slot. Judging it then lets no stale value
retire, because the remote write is performed only after the
acknowledgement in cycle *a* (rule 3 of the L2 contract). A fence, AMO or
acquire that completes before cycle *a* - 1 is complete before the remote
write, and a load retired by cycle *a* has completed, like every older load,
before it. A candidate holds the value that X kept from its read until the
remote write, so it reads as if it had performed in cycle *a* - 1. A load
whose check fails or makes it wait after its read is redispatched or reads
the bank again, and keeps no value from before the probe.

Squashing a load sets a redispatch cause for it in cycle *a*. The oldest
cause wins the redispatch port, as for every other cause. From cycle *a* +
1 until a request for the squashed load or an older one is accepted, or a
flush removes the load, ``redispatch_valid_o`` is high in every cycle in
which the core does not owe the flush of a request it has accepted. No load
can therefore retire with data that a probe made stale. A squash does not
set ``skip_stb1`` and is not counted in COUNTER3.

The invalidation of an AMO and the WRITE of a successful SC search the LQ
in the same way (see Atomics and fences).

Atomics and fences
~~~~~~~~~~~~~~~~~~

LR, SC, AMO, FENCE and FENCE.TSO execute one at a time, at the head of the
ROB, when ``commit_i.go`` names them. Each is recorded by the atomics unit at
dispatch. An LR, SC or AMO also takes its LQ or STB2 entry and is issued to
give its address, data or operand, before or after ``go``. After ``go`` the
µop waits for its address and for the events in the table, then acts and
completes on ``complete_o.other``.

.. list-table::
   :header-rows: 1
   :widths: 18 32 30 20

   * - µop
     - Waits after ``go`` for
     - Then
     - Completes with ``value``
   * - FENCE with W in ``fence_pred`` and R in ``fence_succ``
     - nothing
     - Places a drain barrier, then waits until every older store has its
       WRITE_ACK
     - 0
   * - Other FENCE, FENCE.TSO
     - nothing
     - Places a drain barrier
     - 0
   * - LR
     - Its address. With ``rl``, every older store has its WRITE_ACK
     - Reads its word through the load path and sets the reservation
     - Loaded value
   * - SC
     - Its address and data, and every older store has its WRITE_ACK
     - Succeeds if the reservation names its line and sends a WRITE, or
       fails at once. Clears the reservation either way
     - 0 once the WRITE is accepted, or 1
   * - AMO
     - Its address and operand, every older store has its WRITE_ACK, and no
       READ of its line is outstanding
     - Invalidates its line in the L1 under every alias, searches the LQ and
       sends the AMO
     - Old value from AMO_RESP

For a FENCE, ``FENCE_I`` counts as R and ``FENCE_O`` as W. A µop with
``rl`` set also places a drain barrier after ``go``. The barrier is placed
once every store committed before ``go`` has left STB2, so all of them lie in
front of it, and stores committed later are never merged into an entry in
front of it nor written before it. A fence without W before and R after
completes no later than cycle 4 after ``go``, or two cycles after the last
older store has left STB2 if that is later. A FENCE with W before and R after
completes no later than two cycles after the last older WRITE_ACK, if that
is later. Add one cycle for each cycle in which all four
``complete_o.other`` slots carry stores.

Three cases end in a redispatch request that names the µop itself, after
``go``. They are an LR whose line was probed after it read (see
Reservation), an AMO whose translation missed the DTLB and whose walk did
not end with a fault of its own page (a walk that SFENCE.VMA made stale, or
the walk of another page that a miss is named to while all walks are busy,
ends without one), and an AMO that was accepted on an issue port but had not
reached E3 when a flush with ``flush_i.sq_id`` equal to its store boundary
kept it. The slices cannot tell such an AMO from a younger store and discard
it, and no unit replays an AMO. The core answers as for any redispatch,
dispatches the µop again and gives it ``go`` again. Once the core has taken
a request that names the µop, the µop neither starts nor sends an L2 request
until the flush.

An LR, SC or AMO that raises an exception (misaligned, or a translation
fault, also one that its walk returns) completes with it without waiting for
``go``, is not redispatched, and has no other effect. The completion is
offered no earlier than two cycles after the LSU learns of the exception
(the E3 of the µop, the cycle after the walk response of an AMO's DTLB
miss, or the completion of an LR or SC by the LQ or STB2), and
later while the head µop or an older exception takes the unit's turn. An AMO
whose AMO_RESP carries ``error`` completes with a store access fault (cause
7).

Reservation
   The reservation names one 64-byte line by its PA. An LR sets it when it
   completes. It is cleared by the acknowledgement of a PROBE of the line,
   by any SC, by another LR, by a FILL into the set that holds the line
   (a possible eviction), also one with ``error`` set, and by reset. A PROBE of the line
   acknowledged in the cycle in which an SC decides makes the SC fail. An LR
   may read before its ``go``. It completes only if no PROBE of its line has
   been acknowledged since the read, so that the value and the reservation
   start together. Otherwise the LSU asks for a redispatch from the LR.

Successful SC
   From the cycle in which an SC decides to succeed until the L2 accepts its
   WRITE, ``probe_ack_o`` is withheld for any PROBE of the SC's line, and so
   for every later PROBE as well. While an acknowledgement is withheld,
   ``l2_rsp_ready_o`` is low for the next PROBE, so the responses behind it
   wait. The remote write is therefore ordered after the SC. Once the core commits the SC, its bytes enter the bank write
   buffer and younger loads see them. A failed SC changes neither the L2 nor
   the cache, and a younger load of its bytes returns the older value.

Loads around an AMO or SC
   The invalidation of an AMO, and a successful SC in the cycle its WRITE is
   accepted or the next, search the LQ for loads of the line as a PROBE
   does. While the
   AMO or SC is incomplete, every younger performed load of the line is
   squashed, so no younger load keeps a value from before the AMO or SC.
   Younger loads that read the line after the invalidation miss, and their
   READ waits for the AMO_RESP. STB2 checks loads against an SC like any
   store, and SC data is never forwarded.

Acquire
   An LR, SC or AMO with ``aq`` set counts as an acquire for the squash
   rules under Probes and squashes until it completes. Every AMO, and every
   fence, counts likewise.

Flush
   A flush removes every LR, SC, AMO, FENCE and FENCE.TSO whose record id
   is not older than ``flush_i.amo_id``, and no other. An LR or AMO also
   leaves the LQ and an SC STB2 by the rules of those queues, which remove
   the same µops.

Where requests meet
-------------------

The table gives the outcome wherever two requests meet on one byte, line,
set, bank slot, entry or cycle. Where it says the order is free, either
outcome may be observed, and a test must accept both.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Load and older store to the same byte, store address known at the
       load's check
     - If the youngest such store is not yet visible in the bank and STB1
       did not supply the byte from it, a load without ``skip_stb1`` is
       redispatched with ``skip_stb1`` set. A load with ``skip_stb1`` waits
       until the store is visible, then replays and returns its byte.
   * - Load and older store to the same byte, store address unknown at the
       load's check
     - When the store executes, it finds the performed load and the LSU asks
       for a redispatch from the load.
   * - Load and older store to the same byte in E3 in the same cycle
     - Either the load's check waits for the store or the store's search
       redispatches the load. The order is free. The load never completes
       with the older value.
   * - Load and younger store to the same byte
     - The load never sees the younger store.
   * - Load assembled from several stores and memory
     - Each byte follows the load rule on its own. The load completes after
       the last byte is known.
   * - Load of a store of its bank that executed one or more cycles
       earlier and is still in STB2
     - The load takes the byte from STB1 in cycle 4, unless a store of the
       bank that executed later also covers the byte, sixteen or more
       stores of the bank executed in between, the load has ``skip_stb1``
       set, or the store is a pair-issued store whose upper part was
       discarded (see Forwarding from STB1).
   * - Load and younger store to the same byte, the store executed first
     - The load may read the store's byte from STB1. It never completes
       with it (see Forwarding from STB1).
   * - Failed STB2 check of one part of a load and a fault of the load
       (a walk fault, a FILL with ``error`` or a fault in E3)
     - Either the load is named in a redispatch request with ``skip_stb1``
       set and never completes, or it completes with the fault and is not
       named for the check. The order is free, and it never does both.
   * - Store leaving STB2 while a load of its bank is in E2
     - A load in E2 in the cycle in which the store enters the write buffer
       takes the byte from STB1. A load in E2 later takes it from the write
       buffer if its line is cached, and misses otherwise. The two parts of
       a split store in one bank enter the write buffer in different
       cycles, and each part's bytes follow this rule from its own cycle.
   * - Flush and STB1
     - Entries of removed stores are gone from the next cycle on. A load in
       E2 in the flush cycle may still read them, and its check fails it
       unless the flush removes the load too.
   * - Two stores to the same byte
     - The younger one wins in the cache and at the L2. Stores of one line
       reach the L2 in program order.
   * - Load of a line whose committed store is in the bank write buffer
     - If the line is cached under any alias, the load sees the store's
       bytes, because the write buffer is searched by PA. If the line is not
       cached, the load misses even when the write buffer holds all its
       bytes.
   * - Store written to the write buffer while the line is cached under
       another alias
     - The copy under the other alias is invalidated or updated, so no alias
       keeps the old bytes.
   * - Two misses to one line
     - The second merges into the MSHR of the first. In variant A two
       accesses to one line never reach E3 in one cycle, because a line
       lives in one bank. In variant B the two banks of a pair can both miss
       on a line in one cycle, and the second merges.
   * - Two misses to one line under different aliases
     - The second merges. After the fill it replays, misses in the set of its
       own alias and sends a new READ, before whose FILL the L2 probes the
       first alias.
   * - Miss while every MSHR is busy
     - The load waits and replays when an MSHR frees.
   * - Miss to a line whose fill is being written
     - The load replays at once.
   * - Load of a line whose FILL carries ``error``, every byte of the load
       written by older stores
     - The load completes with a load access fault, or with the bytes of
       those stores and no fault when it took every byte from STB1 (see
       Forwarding from STB1). The order is free. A load with a byte from an
       SC, an AMO or memory never takes that byte from STB1, so it misses and
       faults.
   * - Miss to a line with stores in the drain
     - The READ waits until the drain has written them, and the FILL
       includes them.
   * - Store committed to a line whose READ is outstanding
     - Its write-buffer entry waits for the FILL and applies after it.
   * - Fill and write-buffer update to one set
     - Each takes two back-to-back slots reserved a cycle ahead. Nothing else
       touches the set between the read and the write.
   * - Probe and load of one line
     - A load in an earlier slot has performed and is subject to the squash
       rules. A load in a later slot misses. They never share a slot.
   * - PROBE after a FILL of its line
     - The fill is written and then invalidated. Loads woken by the fill take
       their slots before the probe, so they perform first.
   * - PROBE under another alias taken after the FILL of its line
     - The fill is written first and the probe finds no copy in its set. A
       write-buffer entry released by the fill applies to the new copy or
       invalidates it.
   * - PROBE for a line not in the L1
     - Nothing is invalidated. The LQ is searched and the probe is
       acknowledged.
   * - Eviction of a line with performed loads that have not retired
     - The L2 still probes before every remote write to the line, so those
       loads stay subject to the squash rules.
   * - PROBE while the READ of its line is outstanding
     - The probe is acknowledged without waiting for the FILL. The L2 follows
       the FILL with another probe if the remote write is still pending.
   * - PROBE and write-buffer entry of one line
     - The line is invalidated. The entry stays for loads until it updates
       the array, finds the line gone and is dropped.
   * - WRITE and remote write to one line
     - Ordered by the L2 by acceptance against the probe acknowledgement.
       The LSU never reorders them.
   * - Pair-issued store offered while only one of its two ports is ready
     - The half accepted alone executes as an ordinary store of its port and
       is written into one STB1 (see Replicated pairs).
   * - Fill, probe or store replay of a variant B pair while one of its
       banks has its slot taken
     - Both banks wait and take it together in a later slot. Issue readiness
       of both ports is withheld from the next cycle until they do.
   * - Two issued µops for one bank in one cycle
     - The µop on the bank's own port takes the E2 slot. The others wait in
       the bank's reroute queue, in an order that is free.
   * - Bank slot claimed by several sources
     - Slot priorities on the Design page decide. An accepted µop is never
       preempted.
   * - Replay and a steady stream of reroutes or issues to one bank
     - The replay takes a slot after at most four slots lost to them, as the
       replay bound on the Design page states.
   * - Aged LQ replays queued for one bank and an aged STB2 replay
     - The two ports take turns, so the store replay can take the slot after
       each aged LQ grant. The replay bound on the Design page counts that
       slot for the loads that wait behind it.
   * - Store replays queued for one bank
     - They are granted one at a time, and each can lose up to four slots
       before its grant, which the store bound on the Design page adds.
   * - Load issued with ``skip_stb1`` and an older store to the same byte
       that is not yet visible
     - The load never fails its check. It waits until the store is visible,
       then replays and returns the store's byte.
   * - Flush and issue in one cycle
     - A µop of a removed entry is discarded. Others proceed.
   * - Flush and completion, load data or redispatch in one cycle
     - Outputs naming removed µops are void in that cycle and absent after.
   * - Flush and commit in one cycle
     - Both apply. Committed stores are never removed.
   * - Redispatch causes for several loads in one cycle
     - The oldest is requested. Causes for loads removed by the flush are
       dropped.
   * - Store execution and flush of its entry in one cycle
     - The store is removed and its search result dropped.
   * - SFENCE.VMA and lookup in the same cycle
     - The lookup may use the removed entry. The order is free.
   * - Store merging into a drain entry that is being written
     - The store does not merge and opens a new entry, written after it.
   * - MODE write and dispatch in one cycle
     - The µops dispatched in that cycle are older than the switch.
   * - MODE write while a switch is pending
     - The switch restarts at the new point. Every value written since the
       last completed switch applies until it completes.
   * - MODE write and flush in one cycle
     - The flush applies first. The point lies after the surviving µops.
   * - Probe while a switch to TSO is pending
     - TSO applies to every load in the LQ, so the TSO rule decides the
       squash.
   * - Probe and a performed load of its line in the same bank slot
     - They never share a slot. A load in the slot before the probe is
       examined, a load in the slot after it misses.
   * - Probe and completion of an older load in one cycle
     - The older load counts as open unless its check passed in cycle *a* - 2
       or earlier. The squash may then be requested although the older load
       completes.
   * - SC decision and the acknowledgement of a PROBE of its line in one
       cycle
     - The SC fails.
   * - PROBE of the line of a successful SC before its WRITE is accepted
     - The acknowledgement waits until the WRITE is accepted, so the remote
       write follows the SC.
   * - LR read and a PROBE of its line before ``go``
     - The LSU asks for a redispatch from the LR, which then reads again and
       returns the later value.
   * - Two LRs
     - The later one in program order holds the reservation.
   * - AMO and an outstanding READ of its line
     - The AMO waits for the FILL and then invalidates the line.
   * - AMO and a younger load of its line
     - The load returns the value after the AMO, either by missing and
       waiting for the AMO_RESP or by being squashed.
   * - SC and a younger load of its bytes
     - The load waits until the SC leaves STB2, then returns the SC's bytes
       if it succeeded and the older value if it failed.
   * - ``go`` before the µop is issued
     - The µop executes once its address is known.
   * - FENCE and stores committed before its ``go``
     - Every such store is in front of the barrier.
   * - Counter event and counter read in one cycle
     - The read returns the value with or without the event. The order is
       free.
   * - Counter event and COUNTER_CTRL clear in one cycle
     - The event may or may not be counted. The order is free.
   * - WRITE_ACK error and a write of 1 to ERROR in one cycle
     - WRITE_ERROR stays set.

Reset
-----

While ``rst_ni`` is low, every ready output and every valid output is low,
``probe_ack_o`` and ``link_active_o`` are low, ``predict_o`` and
``complete_o`` are zero, and no port accepts a transfer. Inputs are ignored.

Reset discards every µop and store in flight, including committed stores
that the L2 has not accepted, and clears the DTLB, the cache valid bits, the
MSHRs, the write buffers and the drain. Registers return to their reset
values, ERROR to 0 and every counter to 0. Array contents are not reset.

``dispatch_ready_o``, every ``issue_ready_o``, ``sfence_ready_o`` and
``reg_req_ready_o`` are asserted no later than the fourth cycle after
``rst_ni`` rises, so a transfer offered in the first cycle after reset is
held until then and accepted. The first LQ, SQ and atomics record ids
after reset are 0. The L2 link comes up by the steps under Link, and misses and stores
wait for it.

The core and the walker must be reset with the LSU. The L2 need not be, and
learns of the reset through the link.
