Design
======

Cassiar-LSU is built as four memory slices around a central store buffer and
load queue. Each slice has an address-generation stage, a single-ported
16 KiB cache bank and a 16-entry first-level store buffer (STB1). A slice accepts one µop a cycle, so up to four loads are served per
cycle. The second-level store buffer (STB2) holds 112 stores in program order
and checks every load against the older stores. The load queue (LQ) holds 160
loads until they retire and keeps the memory model. Committed stores are
written into the bank of their line and, through the drain, to the private
L2. The central mechanism follows "Store Buffer Design in First-Level
Multibanked Data Caches" (Torres, Ibañez, Viñals, Llabería), sections 2.3
and 5.

The port behaviour is specified on the Interface page and the signal-level
contract between the units on the Unit boundaries page. This page explains
how the units meet it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 10 55 20

   * - Unit
     - Instances
     - Job
     - This release
   * - ``csl_agu``
     - 1
     - Address add, bank check beside the add, reroute, split of accesses
       that cross an 8-byte granule, issue readiness
     - yes
   * - ``csl_dtlb``
     - 1
     - 64-entry Sv48 DTLB with four lookups a cycle, walks, SFENCE.VMA
     - yes
   * - ``csl_dbank``
     - 4
     - Tag and data arrays, pseudo-LRU, slot arbiter, fills, probes, write
       buffer, load data path
     - yes
   * - ``csl_stb2``
     - 1
     - 112 stores, load checks, commit into the write buffers and the drain
     - yes
   * - ``csl_lq``
     - 1
     - 160 loads, ordering search, probe squash, replay, completion,
       redispatch
     - yes
   * - ``csl_mshr``
     - 1
     - 16 MSHRs, merge, READ ordering against the drain, fill staging, wake
     - yes
   * - ``csl_drain``
     - 1
     - 8 line entries gathering committed stores toward the L2
     - yes
   * - ``csl_l2_port``
     - 1
     - L2 channels, probe acknowledgements, link handshake
     - yes
   * - ``csl_ctl``
     - 1
     - Register bus, status, counters, ordering-mode and SSBD switch,
       bank fence sequence and the bank map
     - yes
   * - ``csl_stb1``
     - 4
     - Speculative forwarding from the 16 most recent stores of a bank
     - yes
   * - ``csl_pred``
     - 1
     - Bank, store-set and non-forwarding store predictors
     - yes
   * - ``csl_amo``
     - 1
     - LR/SC, AMOs at the L2, fences
     - yes

The bank arrays are the only RAMs. Each bank uses nine 64 × 256-bit macros
behind the single-port wrapper ``csl_ram_sp``. Eight hold the data (one per
way and half line) and one holds the tag row of four ways. Every other
structure is a flop array, because it needs more than one port a cycle.

Bank map
--------

Every bank has 64 sets of four 64-byte ways. The cache is virtually indexed
and physically tagged, and the tags hold PA[55:12], so a line can be found
under any alias.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Map
     - Bank
     - Set
     - Alias
   * - Four banks (variant A)
     - VA[7:6]
     - VA[13:8]
     - VA[13:12]
   * - Two replicated pairs (variant B)
     - pair VA[6], either bank of the pair
     - VA[12:7]
     - VA[12]
   * - Two pairs fenced to banks 0 and 2 (variant B after a bank fence)
     - pair VA[6], the lower bank of the pair
     - VA[12:7]
     - VA[12]
   * - Two banks, 0 and 1 (variant A after a bank fence)
     - VA[6]
     - VA[12:7]
     - VA[12]

Slice pipeline
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Stage
     - Cycle
     - Work
   * - I
     - 0
     - The issue port accepts the µop into the slice's E1 register. The page
       offsets of both parts are added on the way in (see below), and the
       predicted bank is checked beside them with the carry-free A+B=K test,
       using a short carry chain from bits [5:0] for the carry into bit 6.
   * - E1
     - 1
     - The page of each part is selected, the access is split at the 8-byte
       granule boundary and the canonical-address check is made while
       translation is on. Parts for
       another bank go to that bank's reroute queue. Each bank arbitrates its
       slot for E2.
   * - E2
     - 2
     - Bank slot. DTLB lookup, tag row and the addressed half line of all
       four ways read, write-buffer lookup, STB1 search by VA. A store is
       written into STB1 at the end of the stage.
   * - E3
     - 3
     - Tag and write-buffer compare by PA, way select, byte merge of STB1
       over the write buffer over the array, alignment and extension. STB2 writes
       stores and runs the first check stage on loads. A miss goes to the
       MSHRs. The LQ records the PA.
   * - E4
     - 4
     - Load data leaves on the slice's port, with ``cancel`` unless the load
       hit, is not split and was released by the first check stage (see
       Data release). The check runs on until cycle 6 (see Load check).

A load accepted in cycle 0 that hits its predicted bank returns its data in
cycle 4. Stores use the same stages for translation and complete one cycle
after E3.

The VA is not added in one piece. The low 12 bits of each part are added at
issue (base and offset for the first part, base and offset plus 8 for the
second) and registered with the carry out and the sign of the part's offset.
A carry with a non-negative offset takes the page above the base page, no
carry with a negative offset the page below, and any other case the base
page. The step up or down is made in E1 byte by byte, with the carry into
each byte taken from flags registered at issue (each byte of the base page
all ones, or all zeros), so no carry runs through the whole page number in
either cycle.

Bank slots
----------

Each bank takes one operation a cycle into E2. The arbiter serves these
sources, highest first:

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Rank
     - Source
     - Slots
   * - 1
     - Fill
     - Two back-to-back, reserved a cycle ahead
   * - 2
     - Load woken by a fill
     - One
   * - 3
     - Probe
     - One
   * - 4
     - Write-buffer update, when ``wb_force_level`` (6) or more entries wait
     - Two back-to-back, reserved a cycle ahead
   * - 5
     - Aged LQ or STB2 replay, in turns
     - One
   * - 6
     - Rerouted µop
     - One
   * - 7
     - LQ replay
     - One
   * - 8
     - STB2 replay
     - One
   * - 9
     - Issued µop
     - One
   * - idle
     - Write-buffer update
     - Two back-to-back, reserved a cycle ahead

A replay is aged once its source (the LQ or STB2 replay port of the bank) has
been offering for two cycles in a row. Aging keeps a steady stream of
reroutes from holding a replay back without bound. The LQ port stays aged
through its grants for as long as it keeps offering, so the replays queued
behind an aged one go out one a slot, and it starts its count again after a
cycle without an offer. A granted STB2 replay starts its count again at
once, and the STB2 port must offer two cycles without a grant to age. When
both sources are aged, the one that did not take the last aged grant goes
first. A run of aged LQ replays holds reroutes back, and the reroute bound
counts those slots in *h*.

An aged STB2 replay also takes its turn inside a run of LQ replays. The
bank cannot see how long a run will last, so a store replay held until the
run ended would have no bound of its own. The replay bound counts the slots
of store replays instead, which costs a load one slot for each store replay
that takes its turn and leaves throughput and the issue latency unchanged.

Each bank keeps its own copy of the bank map in a register, loaded at the
end of the clear cycle of a fence from the registered BANKS request that
``csl_ctl`` sends (``bank_map_request``), at the same edge as the map in
force (see Bank fences). The arbiter, the set and alias of E2 and the write
buffer read only this copy, so the map enters the slot path from a flop of
the bank. Each slot source is compared with the flush beside the arbiter,
and the grant only selects the result of the source it picks. A µop that
the flush of its slot cycle removes therefore still takes the slot and
enters E2 as an idle slot.

A fill reads the tag row in its first slot and writes the tag row and the
whole victim line in its second. A write-buffer update reads in its first
slot and writes the merged data in its second, because the macros have no
write mask. The reservation keeps every other access away from the set
between the read and the write. While a reroute waits, a forced
write-buffer update gives way after one read-modify-write.

A slice computes its issue readiness one cycle ahead from registered state.
It withholds readiness when another source will take the next slot, or when
a reroute queue could overflow, and it never takes back a slot it has
promised to a µop it has accepted. It also withholds readiness while a load
woken by a fill is offered, even when that load takes the slot, and in the
cycle in which an aged LQ replay is granted, because the LQ replay port can
hold another replay behind either. The reroute queues add their own
condition (see Reroute).

Reroute
-------

The bank check compares the predicted bank with the bank of the address. On
a mismatch the µop part is written into the reroute queue of the right bank
at the end of E1, and that bank takes it at its next free slot. A queue
holds ``reroute_depth`` parts, 6 in variant A and 3 in variant B. The check
and the split decode are made from the low address bits in the issue cycle
and registered with the µop, so E1 takes its queue choice from registers.
The second part of a split access is formed in the first part's E1 cycle
(see Slice pipeline) and registered. It leaves from that register in the
next cycle, to its bank or its reroute queue. The core is not involved. A
store with ``nfs`` set stays on the slice where it was issued, because it
needs only the DTLB in E2.

Issue readiness
~~~~~~~~~~~~~~~

The readiness of a slice for the next cycle (``ready_q``) is computed from
registers only. The issue port, the pops of the current cycle and
``slot_allow_i`` do not feed it, so it cannot see the bank of a µop that is
accepted in the current cycle. Instead it bounds each queue with these
terms:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Counts
   * - Entries
     - Parts in the queue, marked ones included, after the pops of the
       cycle before. Pops of the current cycle come late from the bank
       arbiter and are left out.
   * - Pushes
     - Parts that E1 writes into the queue at the end of the cycle
   * - Asks
     - Second parts that ask for room in the cycle, granted or not
   * - Open slices
     - One entry for each slice that is open in the cycle (ready, with E1
       free for the next cycle) and can reroute into the queue. The first
       part of a µop it accepts is written at the end of the next cycle.

A slice is made ready, in rotating order, only if every queue that it can
reach has room for one more entry after these terms and the slices made
ready before it. That entry is for the µop it may accept in the next cycle,
which is written at the end of the cycle after. A second part gets room only
out of the depth less the entries, the pushes and the open slices, and parts
that already wait go ahead of new ones. With the two rules the entries and
pushes of a queue never exceed its depth at the end of a cycle, even if no
pop comes at all, and a waiting second part is granted before the next
slice that reaches its queue is made ready.

Under the four-bank map of variant A each queue is reached by the three
other slices, so an empty queue must set aside 3 + 3 entries to keep all
four slices ready in every cycle, which sets the depth of 6. In variant B a
reroute keeps the low bit of its port, so slice *s* reaches only the queue
of bank *s* XOR 2 (slice 0 reaches bank 2), and 2 entries are set aside.
Under the fenced map of variant B three slices reach each active queue, and
readiness opens every other cycle, which is what two banks can take.

A port is ready (``issue_ready_o``) when its slice is ready, E1 will be free
in the next cycle, ``slot_allow_i`` is high and issue is not held. E1 is not
free while it holds the first part of a split access or a second part that
has neither its slot nor its queue room. The split of a µop accepted in the
cycle before is known from its decode, which was registered at issue. The E1
data registers load whenever the slice is ready and E1 will be free, without
waiting for the handshake, and only ``e1_valid_q`` records that a µop was
accepted.

Queue room is planned with a registered copy of the bank map, which keeps
the map input off the room count. In the first cycle under a new map the
copy still holds the old one, so no slice is made ready for the cycle after.

Flushes and the reroute bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flush marks the queue entries that it removes. The flush compare then
sets only the mark. A marked entry is never shown to its bank. It stays in
the queue and takes room until it reaches the head, and it leaves from there
in the next cycle.

The reroute bound is stated from issue. A µop rerouted after issue in cycle
0 reaches E2 of its bank no later than cycle 4 + *q* + *h*, where *q* is the
number of parts ahead of it in the queue, marked ones included, and *h* the
number of slots of that bank taken in between by fills, woken loads, probes,
forced write-buffer updates and aged replays. *q* is at most
``reroute_depth`` − 1, 5 in variant A and 2 in variant B. A second part that
waits for room counts in *q* the parts that enter the queue before it.

When three ports issue for one bank at full rate and the bank takes its
queue head in every slot, the queue of variant A fills to 6 and settles at
3, with one push and one pop a cycle, and the bank takes a part in every
cycle. The address unit testbench checks this case (``dv/unit/agu``).

Predictors
----------

``csl_pred`` registers the table keys, kinds and identifiers of every slot
of an accepted group, looks up three predictors in the next cycle and drives
``predict_o`` from that lookup. The store-set id of each slot is the one
exception, because it is read in the dispatch cycle and registered. It keeps
a record for every LQ and SQ id, filled at dispatch and while the µop
executes, and trains the predictors from that record when the µop retires.
The votes of a record are written with the lookup, one cycle after the rest.
Every table is a flop array that is reset, so a given µop stream always gets
the same predictions. The predictions are hints, and nothing else in the LSU
reads them.

With ``CslCfgA`` the tables and records hold about 36,000 flops, most of
them in the bank counters (12,288) and the SSIT (8,192). Each update port
reads the counter it writes, so an update is a read-modify-write within one
cycle.

All three predictors are indexed from one PC key. With *K* the largest of
the three index widths (10 for ``CslCfgA`` and ``CslCfgB``), the key is
PC[*K*:1] XOR PC[2\ *K*:\ *K* + 1]. A table of 2\ :sup:`n` entries uses the
low *n* bits of the key or of a value formed from it. Table sizes must be
powers of two.

.. list-table:: Predictor tables
   :header-rows: 1
   :widths: 25 20 20 35

   * - Table
     - Entries
     - Entry
     - Ports
   * - Bank counters, three per predicted bit
     - ``bank_pred_entries``
     - 2-bit counter, reset to 1
     - 4 reads, 6 updates
   * - Non-forwarding store counters
     - ``nfs_entries``
     - 3-bit counter, reset to 0
     - 4 reads, 2 updates
   * - Store-set id table (SSIT)
     - ``store_set_entries``
     - valid and set id, reset invalid
     - 8 reads, 4 writes
   * - Last fetched store table (LFST)
     - ``store_set_entries`` / 8
     - valid and SQ id, reset invalid
     - 4 reads, 4 writes, clears by compare

Bank predictor
~~~~~~~~~~~~~~

Each predicted address bit has its own skewed predictor, after the
enhanced skewed predictor that the reference paper uses for bank prediction.
Variant A predicts VA[6] and VA[7], and ``bank`` is {VA[7], VA[6]}. Variant B
predicts VA[6] (the pair) and ``bank`` is {VA[6], 0}. A build with two banks
predicts VA[6] and ``bank`` is {0, VA[6]}.

The predictors share a path history *h* of *n* bits (*n* = log2
``bank_pred_entries``). Every dispatched ``MEM_LOAD`` and ``MEM_STORE``
shifts the parity of its PC bits 9:2 into *h* at bit 0, in program order, and
each slot of a group sees *h* with the bits of the older slots of its group
already shifted in. A flush does not repair *h*. The history holds PC bits
rather than bank bits because retired bank bits reach the history a varying
number of µops after the prediction, and predicted bank bits feed back into
the index, so in both cases T1 and T2 seldom meet the same index twice.

The predictor of bit *j* has three tables T0, T1 and T2, indexed with the key
*k* (its low *n* bits) and the history *h* of the µop's slot as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Table
     - Index
   * - T0
     - *k*
   * - T1
     - *k* XOR *h*
   * - T2
     - (*k* rotated left by one bit) XOR (*h* with its bit order reversed)

Each table votes with the top bit of its counter, and the prediction is the
majority of the three votes. All slots of a group use the tables as they
were at the start of the dispatch cycle. The record of the µop keeps the key,
its history and the three votes of each bit.

The actual bank bits of a µop are taken from the VA of its first part when
that part is in E3, on any slice and in any pass. At retire, for each bit,
the counters move one step toward the actual bit value, saturating at 0 and
3. If the recorded majority was right, only the tables whose recorded vote
was right are moved. If it was wrong, all three are moved. The indices are
those recorded at dispatch. The retiring µops of a cycle are taken in order: loads oldest first, then
stores oldest first. When several of them move one counter, the last of
them in that order sets the direction and the counter moves one step. Only
``MEM_LOAD`` and ``MEM_STORE`` train, and a µop whose first part never
reached E3 does not train.

Non-forwarding store predictor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A store is predicted not to forward when its counter is 7. A store is marked
as needed when, between its dispatch and the cycle before its commit, either
of these names its SQ id:

* a load in E3 that took a byte from STB1 (``e3.fwd``);
* a load check that waits for the store (``wait_store`` and ``wait_sq_id``).

At commit a needed store clears its counter, and any other store counts it
up, saturating at 7. The counter therefore needs seven commits without a
forward in a row, so that few forwarding stores are sent past STB1. When
both stores of a cycle update one counter, the younger one decides.

Store-set predictor
~~~~~~~~~~~~~~~~~~~

The SSIT maps a load or store key to a store set, and the LFST holds the SQ
id of the youngest dispatched store of each set that has not yet committed.

At dispatch, a store whose key has a valid set becomes the last fetched
store of that set. A load whose key has a valid set waits for the youngest
store of the same set in an older slot of its group, or else for the LFST
entry of the set if it is valid. Stores never get a wait. An LFST entry is
cleared in the cycle its store commits, and by a flush that removes its
store. A store of the group that writes the entry in the same cycle takes
precedence over the clear.

The ordering search of the LQ reports, for each slice, a store that found a
younger performed load and one such load (``order_valid``, ``order_lq_id``,
``order_sq_id``). The report of a store that executes in E3 in cycle *c*
leaves the LQ in cycle *c* + 2, one cycle after its search (see Ordering),
and names the found load of lowest LQ index that the flush of cycle *c* + 1
did not remove. The store's record keeps the key of that load, the last
report winning and the highest slice winning within a cycle. When the store
commits with such a report, its key and the load's key are merged:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - SSIT entries of load and store
     - Both are written with
   * - Neither valid
     - The low bits of the store's key as the new set
   * - One valid
     - Its set
   * - Both valid
     - The smaller of the two sets

Two stores committed in one cycle are merged from the tables as they were
at the start of the cycle, and where they write one entry the younger one
wins. The tables are never cleared except by reset.

Retire timing
~~~~~~~~~~~~~

The records of the µops that ``commit_i`` retires in cycle *c* are read in
cycle *c* and registered. The counters, histories and the SSIT behave as if
they were updated at the end of cycle *c* + 1, so a group dispatched in
cycle *c* + 2 or later sees them. The LFST clears by commit and flush behave
as if they happened at the end of cycle *c*.

The merge of a store that commits in cycle *c* reads the SSIT as it stands
at the start of cycle *c* + 1, so it sees the merges of the stores committed
up to cycle *c* − 1.

The bank counters, the non-forwarding counters and the LFST are read one
cycle after dispatch, so their updates land one cycle later than stated
above: the training ports at the end of cycle *c* + 2, the LFST writes of a
group at the end of the cycle after its dispatch, and the LFST clears at the
end of cycle *c* + 1. This keeps their index and read off the dispatch port.
The SSIT is read in the dispatch cycle and registered, because its set then
selects the LFST entry, and a second table read after it would not fit
before ``predict_o``. Its merges therefore land at the end of cycle *c* + 1,
as stated. The lookup for a group dispatched in cycle *t* sees every table
exactly as it stood at the start of cycle *t*. The path history is not a
table and is still shifted at dispatch. A µop that retires in the cycle
after its dispatch, which the core never does, takes its votes straight from
the lookup.

The ordering reports are registered before they mark the store records, so
that the LQ search does not run into the record write. A store that commits
in the cycle after its report takes the report from that register, so a
report counts for a commit in any later cycle.

A flush needs no rollback in the records, because every record is written
again when its id is dispatched, and retire never reaches a removed id
before then. The histories hold retired µops only, so they need no repair
either. The LFST drops the flushed stores as stated above.

Stores
------

A store gets its SQ id at dispatch, and STB2 writes its entry in the next
cycle from registered dispatch slots, so that the entry decode does not
follow the dispatch port. A flush in that cycle drops the allocations it
removes by leaving their valid bits clear. Their part states are set idle
all the same, because every reader checks the valid bit, and the flush then
stays off the part states. A flush that removes a valid entry leaves its part
states as they are for the same reason. When the store executes, E3 writes its PA, byte mask and data into
STB2 and the store completes three cycles later. A store
that misses the DTLB waits in STB2 for its walk and replays from there. A
split store writes both parts into its entry and completes when both are
translated.

The core commits up to two stores a cycle. Committed stores leave STB2 in
program order, at most two a cycle, into the drain and into a write-out
stage of two registers, and the write buffer of their bank takes them from
the stage in the next cycle. The stage keeps the entry read and the merge in
the write buffer in separate cycles.

STB2 reads the four parts from its head on in the cycle before they can be
offered, and the two that follow the parts leaving in that cycle are
registered as the offer. The drain and the stage are then fed from
registers, and the entry read lies in the cycle before. A part in the offer
is ready when its store had committed by the end of the cycle in which it
was read. The payload of a committed store no longer changes, and a store
can leave in the cycle after its commit.

A store leaves only when the drain can take it and every bank it targets
has write-buffer credit. The credit is a free-entry count that the write
buffer registers each cycle, and a bank has room when the count is larger
than the number of stores the stage writes into it in the same cycle. The
credit never looks at line matches, because a store in the stage must never
be refused. A refused store would be in neither STB2 nor the bank, and a
younger load would read the old bytes and pass its check.

A store that left STB2 in cycle *c* is in the stage in cycle *c* + 1 and in
the write buffer from cycle *c* + 2, so loads whose E2 access is in cycle
*c* + 2 or later see it there. It stays in the written-store window until
every load that was in E2 in cycle *c* + 1 or earlier has made its address
compare, and to those loads it counts as a store the cache cannot show. The
compare is made in the first check stage, the cycle after E2, so the window
holds the two stores in the stage and the two that the write buffers took
in the previous cycle. STB1 drops a store when its write buffer takes it.
The window is kept beside the 112 entries, so it never reduces the stores
that dispatch can hold. ``visible_sq_id`` names the oldest store in the
stage while the stage is not empty, and the STB2 head otherwise.

Dispatch readiness is registered from the current head and the tail after
the accepted group or the flush. Entries that the write-out frees in a cycle
therefore count from the next cycle on, and the write-out stays off the
ready path. The SQ ids of a group are picked from registered copies of the
tail and the three ids after it, by the number of stores ahead of each
slot.

First-level store buffer
------------------------

Every bank has its own STB1 of ``stb1_entries`` (16) entries, which forwards
the bytes of recently executed stores to loads of the same bank in cycle 4,
at the latency of a hit. STB1 is speculative. It compares no program ages,
and the STB2 check decides whether a forwarded byte may stand (see Load
check).

.. list-table:: STB1 entry
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Content
   * - valid
     - 1
     - The entry holds a store part
   * - VA granule
     - 61
     - VA[63:3] of the part, the search key
   * - PA granule
     - 53
     - PA[55:3] of the part, written in E3
   * - translated
     - 1
     - The PA granule is known
   * - mask
     - 8
     - Bytes of the granule written by the part
   * - data
     - 64
     - Store bytes, byte *i* of the granule in byte lane *i*
   * - SQ id
     - 8
     - STB2 entry of the store

The entries and the recency matrix are flop arrays with one write port
(allocation), one search port and a PA write port.

Allocation
~~~~~~~~~~

A store part allocates an entry when it is in E2 of its bank, replays from
STB2 included. A store with ``nfs`` set never allocates, and neither does a
part that a flush of the same cycle removes. The part takes the
lowest-numbered free entry if there is one. When all entries are valid it
replaces the least recently allocated entry, whatever its state in STB2.
A 16 × 16 recency matrix keeps the allocation order of all entries. An
allocation marks its entry newer than every other entry. It also
invalidates a valid entry of the same store part, which has the same SQ id
and the same granule of the line, because the two parts of a store that lie
in one bank lie in one line. A part that reaches E2 again while STB2 holds
it (a pair copy that arrives after the replay of its part, for example)
therefore holds one entry.

The entry is written at the end of E2. In E3 the part's translation writes
the PA granule and sets translated. A part that does not translate in E3
(DTLB miss, fault, or a non-canonical address under Sv48) invalidates its
entry instead, and allocates again when it replays from STB2. The two parts
of a split store each allocate in the STB1 of their own bank.

Search and merge
~~~~~~~~~~~~~~~~

A load part in E2 compares its VA granule with every valid entry. For each
byte of the granule, the most recently allocated valid entry whose mask
covers the byte supplies it, with that entry's SQ id. The result is
registered into E3. A load with ``skip_stb1`` set, and a ``UOP_RETURN``
slot, take no byte from STB1.

In E3 a byte is kept only if its entry is translated and its PA granule
equals the PA granule of the load. Otherwise the byte is taken from the
write buffer or the array, as if STB1 had not matched it. This keeps a VA
that now maps to another page (after an SFENCE.VMA or an ASID change) from
forwarding across translations. Entries that were hidden by the rejected
entry are not searched again.

The merge takes each byte of the load from STB1 first, then from the write
buffer, then from the array, and aligns and extends the result as for a hit.
A load that translated is a hit when its line hits in its set or when every
byte of its mask comes from STB1. Write-buffer bytes count only with the
line present (see Write buffer). A load that takes some bytes from STB1 and
misses its line is a miss. It waits for the fill like any other miss and
replays, and the replay searches STB1 again, so the STB1 bytes and the
fill serve it together.

``e3_o.fwd`` gives, for each byte of the granule, whether it came from STB1
and the SQ id of its entry. STB2 and the LQ read it with the rest of the E3
record. The flags are valid only for a load that translated.

Invalidation
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Entries invalidated at the end of the cycle
   * - A committed store part enters the bank write buffer (``wb_valid_i``
       and ``wb_ready_o``)
     - The entry of that part. The parts of a split store that lie in one
       bank leave one at a time, lower granule first, and each entry goes
       with its own part (see below)
   * - A flush
     - Every entry whose SQ id is not older than ``flush_i.sq_id``
       (``sq_entry_older``). An entry with the point's index and the other
       wrap bit is the head of a full STB2 and stays
   * - Purge of the whole STB1 (clear cycle of a bank fence)
     - Every entry, including one allocated in the same cycle
   * - The allocating part fails to translate in E3
     - Its own entry

With the rules for pair copies (see Variant B), a valid entry therefore
always holds a part that is still in STB2, which keeps its SQ id unique
among the valid entries of all banks except for the two parts of a split
store and the upper half of a pair-issued store.

The write-buffer port carries only the SQ id, so STB1 must tell the two
parts of a split store in one bank apart. Both lie in one line, and STB2
writes the lower granule out first. The bank marks the second part of a
split store as the upper part when it allocates, unless it starts a line,
in which case its first part lies in another bank. An upper part survives the
first write-out of its SQ id and goes with the second, also when the lower
part's entry was replaced before the upper part allocated.

Issue distance
~~~~~~~~~~~~~~

A load sees every store part that took an E2 slot of its bank in an earlier
cycle. For a store and a load of one bank issued on that bank's port, the
load is served from STB1 when it is issued one cycle or more after the store
(issue distance 1, back-to-back issue). The store's PA is written at the
end of its E3, which is the load's E2, in time for the PA compare in the
load's E3. A rerouted µop counts from its E2 slot, not from its issue.

Load check
----------

STB2 checks every load access that translated without a fault, replays
included. For each byte of the load it finds the youngest older store that
covers the byte, among the stores with a known address in STB2 and in the
written-store window. Every store found there is one that the cache cannot
show to the load. A byte passes when:

* the bank took it from STB1 (``fwd.stb1``) and the STB1 entry carried
  exactly the SQ id of that youngest older store (``fwd.sq_id``), or
* the bank took it from the cache or the write buffer and no such store
  exists.

Any other byte fails, and so does a byte that STB1 supplied when no older
store covers it. A load passes when all its bytes pass. A load that fails
and was not issued with ``skip_stb1`` is not completed. The LQ asks the core
to redispatch from it with ``skip_stb1`` set.
A fault of the load that reaches the LQ in the cycle of the failed answer
(from a walk, a FILL with ``error``, E3 or the held fault of part 1) is not
taken, and the load meets it again after the redispatch. A fault taken in an
earlier cycle halts the load, which completes with it, and the answer is
dropped.

An access that missed the cache is checked as well. When its check fails,
the LQ halts the load in cycle 6 and the request comes in cycle 7, as for
an access that hit. The part stays in its wait for the fill, a free MSHR or
its replay, and a halted load neither replays nor takes a result, so a fill
that arrives before or with the answer cannot complete it. A pass or a wait
of a missed access is dropped. The part replays when its wait ends, and
that access is checked again.

A load issued with ``skip_stb1`` takes no byte from STB1 and never fails.
When its check finds older stores that cover its bytes, it waits in the LQ on
the youngest of them (``wait_sq_id``) and replays once ``visible_sq_id``
has passed that store. By then that store and every older one are in the
write buffer, so a later check can only wait on a younger store. The load
therefore completes after at most one check more than it has older stores,
and each of its replays follows the replay bound. An older store whose address
is not yet known does not hold a load. The store's own search catches the
load later (see Ordering).

The check is a pipeline of four stages behind the bank access, one load per
slice and cycle in each stage:

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Stage
     - Cycle
     - Work
   * - C1
     - 3 (E3)
     - 4 × 112 compares of the load granule and byte mask with every older
       store part that has a known address, and with the window. The
       release decision for the data slot is made here.
   * - C2
     - 4
     - Per-byte youngest-older selection within groups of entries.
   * - C3
     - 5
     - Per-byte selection across the groups, and the youngest older store
       that the load must wait on.
   * - C4
     - 6
     - Pass decision. A whole load that read the cache and passes
       completes in this cycle. The LQ
       loads the request of a load that fails into its redispatch
       register, which presents it in cycle 7 (see Ordering). While the
       register holds an unaccepted request for a younger load, the
       failing load is requested once that request has been accepted.

The compares in C1 see STB2 as it stood when the load was in E2, so stores
that leave, commit or are flushed while the load is in C2 to C4 do not
change its result. A flush kills the check of every load it removes, in every
stage.

Data release
~~~~~~~~~~~~

C1 decides whether the load data leaves with ``cancel`` = 0 in cycle 4. A
load that hit, is not split and either has no older store covering any of
its bytes, or took at least one byte from STB1, is released. A load that
took no byte from STB1 and has a covering older store cannot pass, so its
data is cancelled. A released load that then fails never completes, so no
forwarded value retires unchecked.

While speculative store bypass is disabled (SSBD, an input from
``csl_ctl``), a load is released only when every older store in STB2 has its
address and no older store that the cache cannot show covers any of its
bytes. This is decided in C1, so the common case keeps the cycle-4 data slot.
Any other load that passes the byte rule waits instead, on the youngest
older store that has an unknown address or covers a byte, and replays once
that store is visible. STB1 bytes are never released under SSBD.

Write buffer
------------

Each bank has an 8-entry coalescing write buffer of lines with byte masks.
Committed stores to one line merge into one entry. An entry updates the
array by read-modify-write in idle slots, or with priority once six entries
wait. On its read it confirms the tag, and it drops itself when the line has
gone.

The write buffer picks its next update at the end of each cycle, from its
registered state and the entries that E2 and E3 hold, and offers it to the
arbiter from a register in the next cycle. The busy entries and the
round-robin pick therefore stay off the slot grant. When the offered update
is granted, the register takes the pick made without that entry instead,
so updates still follow one another without a gap. A pick whose entry loses
its bytes to a READ in the same cycle is not offered. An update that is
granted in the cycle in which a READ drops the bytes of its entry is marked
stale, and its write and lookup then do nothing. An entry can therefore be
updated from the cycle after it becomes ready for an update.

Loads merge write-buffer bytes over the array, and the write buffer is
searched by PA. A load that hits its line under any alias therefore sees
every committed store to the line that is still in the write buffer. A load
whose line misses in its set misses, even when the write buffer holds all its
bytes, so that a line refilled after a remote write is never shadowed by old
write-buffer bytes.

A write-buffer update that does not find its line in its own set searches
the other alias sets of its bank and invalidates a copy of the line found
there. This keeps a line written through one virtual alias from staying
stale under another.

When the L2 accepts the READ of an MSHR, the bank drops the bytes of the
write-buffer entry of that line, because the READ waited for the drain and
the L2 already holds its stores. The entry stays, without bytes, until it has
searched the alias sets other than the READ's and invalidated a copy of the
line found there, which the dropped bytes can no longer update. These
lookups take priority as forced updates. Until they are done, a load that
finds the line under an alias other than the READ's misses and waits for the
fill. Stores to the line accepted in or after that cycle wait for the fill
and apply over it. A fill with the error flag writes nothing, but it releases
the waiting stores all the same.

Misses and fills
----------------

A load that translates and misses in E3 asks the MSHRs. In cycle 4 it is
allocated a free MSHR, merged into the MSHR already open for its line,
refused because all 16 are busy (it waits for one to free), or told to
replay at once because its line is being written into the bank.

The new misses of a cycle take the lowest free entries in slot order. Each
free entry counts the free entries below it, so the entry for every slot is
found at once rather than one search after another.

Before an MSHR sends its READ, it asks the drain whether it holds stores to
the line that the L2 has not accepted. The drain then writes them first, and
the READ waits. The FILL therefore carries every committed store to the
line.

A fill takes two slots of its bank and writes the victim way chosen by
pseudo-LRU. The loads of the MSHR then replay in the next slots of that bank,
ahead of any probe to the same line, so a stream of remote writes cannot
starve them. The slot arbiter holds a probe of the filled line from the
write slot through the fourth cycle after it. The first woken load reaches
the arbiter in that fourth cycle, one of the four spent in the LQ pick
stage, so the hold overlaps its arrival by one cycle. From then on the woken
load outranks the probe, and the LQ offers the woken loads of a bank back to
back until the last is granted. The arbiter asserts that a probe of the
filled line is never granted before the first woken load of the fill. The
clear cycle of a bank fence ends this check, because it invalidates the line.
Woken loads that arrive after it replay under the new map and miss, which in
variant B can bring them to a bank of the pair that saw none of them before. A
FILL with ``error`` set is not written, and its loads complete with a load
access fault.

Replay
------

A load that cannot finish in its first access waits in its LQ entry for an
event and then replays. The events are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Load waits for
     - Event
   * - Its MSHR
     - The fill of the line is written (``wake``)
   * - A free MSHR
     - An MSHR frees (``mshr_freed``)
   * - An older store it cannot see
     - ``visible_sq_id`` passes the store
   * - A DTLB walk
     - The walk ends (``walk_done``), or a retry after a stale walk
   * - Its other part (split load)
     - Both parts have passed their check

The replay picker of the LQ sends at most one load a bank a cycle, oldest
first. Loads woken by a fill use rank 2 of the slot table and other replays
rank 7, or rank 5 once aged.

The pick takes a cycle of its own, because a search of 160 entries followed
by the bank arbitration and the write of the granted entry does not fit one
cycle. In each cycle the picker of a bank ranks the parts that wait for that
bank: woken by a fill first, then the oldest, then part 0 ahead of part 1 of
one load, and a split load's return with the other loads. It leaves out the
part on offer and loads its winner into the bank's offer register when the
offer is granted, when the offered part no longer waits for the bank, or
when the winner ranks above the offered part. The part on offer in cycle *t*
is therefore the part that ranked first in cycle *t* - 1, leaving out one
granted in cycle *t* - 1. It is withdrawn in cycle *t* when its load has
halted or has been removed. A part stays in its waiting state until its
grant, so a withdrawn part is simply picked again later. A split load
returns its assembled data through one more replay slot (``UOP_RETURN``), on
the port of the bank that gives the slot.

To keep the search short, nothing is read from the entries behind it. Each
entry registers the replay bank of each part, with the entry's parity
already applied for a replicated pair, and the length of the carry from its
first granule into its second, which the E3 result of either part gives. The
woken parts and the others are searched side by side. Whether the winner
ranks above the offered part is found from the requests and from the ages
of the entries against the head and the offered entry, beside the search.
The LQ keeps the entries at and above its head index as a registered mask,
which the replay pickers, the redispatch pick and the probe search take in
place of a compare with the head. The mask for each number of retiring
loads is formed from the held mask, and ``commit_i.loads`` only chooses
one.
The offer register holds only the one-hot entry, the part and the return
and wake bits. The µop is read from the offered entry in the offer cycle,
and the second part's address is formed there by flipping the bits of the
carry. An offer that the flush of its own cycle removes is not withdrawn.
The bank turns its grant into an idle slot, and the removal of the entry
wins over the grant. The grant reaches the entries late, because the bank
arbiter sees the issued µop, which the flush of the same cycle can kill. An
entry therefore applies a grant as the last term of the next state of the
granted part, after the wake-ups, the E3 results and the check answers. A
granted part is ready, so none of these names it in the same cycle. Stores that missed the DTLB replay from STB2 through rank 8, or rank 5
once aged.

The STB2 replay picker of a bank takes two cycles, because a search of 224
parts followed by the offer and the write of the part states does not fit
one. The parts are split into 14 groups of 16 (eight entries). In the first
cycle each group finds its two oldest parts that wait for the bank, under
each of the two bank maps, and the map in force chooses which picks are
registered, so the map does not lie on the search. Oldest means at or above
the head first, then the lowest index. The search starts from flops, because
STB2 keeps the parts that wait for a replay in a register of their own
(``replay_due_q``) beside the part states.

.. list-table:: Group pick registers, for each bank and group
   :header-rows: 1
   :widths: 25 15 60

   * - Register
     - Bits
     - Content
   * - ``first_q``, ``second_q``
     - 16 each
     - The oldest and the next oldest waiting part, one-hot, or none
   * - ``first_above_q``, ``second_above_q``
     - 1 each
     - The pick lies at or above the head
   * - ``first_pair_q``, ``second_pair_q``
     - 1 each
     - The pick is a store of a replicated pair (no ``nfs``)
   * - ``pick_map_q``
     - 1, one for all banks
     - The bank map that the picks were made under

In the second cycle the candidate of a group is its first pick if that part
still waits, and otherwise its second pick if that one still waits. The bank
takes the oldest candidate over the groups and loads it into its offer
register when the port is free, and the part state moves to sent at the end
of that cycle. A part sent in one cycle was still waiting when its group
picked in that cycle, so the second pick stands in for it and the group
offers its next part without a gap. A flush removes the youngest stores, so
a removed first pick comes with a removed second pick and no older waiting
part is hidden. The head never passes a waiting part, because its store has
not completed, so the head flags of the first cycle still order the
candidates in the second. No offer is loaded while ``pick_map_q`` differs
from the map in force, which is the cycle after the clear cycle of a fence,
so no part goes to a bank of the old map.

The offer register of a bank holds the pick, and the part is read from its
entry while it is offered. The entry cannot change while its part waits for
the bank, and the read then follows a register instead of the search. STB2
keeps the entries at and above its head index as a registered mask, which
the oldest-first searches of the replay and completion pickers take in place
of a compare with the head.

The replay bound is stated from the event that the load waits for. A load
whose event occurs in cycle *e* reaches E2 of its bank no later than cycle
*e* + 7 + *n*, where *n* is the number of slots of that bank in cycles
*e* + 1 onward given to fills, woken loads, probes and forced write-buffer
updates, to older loads replaying through the same bank, or to store
replays from STB2 through that bank. Issued µops and reroutes never count
toward *n*. From E2 on it behaves as an issued load. Its
data leaves two cycles later, and it completes four cycles after E2 when it
passes. A split load's return slot follows the same bound from the cycle in
which its last part passed.

A store replay whose walk ended in cycle *e* reaches E2 of its bank no
later than cycle *e* + 8 + *n* + 4\ *j*, where *j* is the number of other
store replays granted through that bank from cycle *e* + 1 until its own
grant. They are counted in *n* as well, and each adds up to four cycles
more because the STB2 port starts its aging again after every grant. A
store replay of a variant B pair reaches E2 of both banks by cycle
*e* + 9 + *n* + 5\ *j*, where *n* and *j* count the slots and store replays
of either bank. A store replay on offer that a flush removes adds up to
five cycles (six for a pair), which are the slots it lost and one cycle in
which the port is idle before the next offer. The cycles of a bank fence, from the BANKS write to
the end of the fence, are added to every bound, because replays are held for
the whole fence. So is the cycle after the end of the fence, in which the
LQ hides its offers. The entries register their replay banks from the map
input, so that no map logic lies on the pick, and the banks follow a change
one cycle late. The offers of the cycle after a change were picked under the
old map and are hidden, and an offer picked in that cycle is checked against
the new banks in the next. STB2 loads no replay offer in the cycle after a
change either, because its group picks were made under the old map.

The bound has two parts. At the LQ port, a run of offers (the cycles from
the first offer to the first cycle without one) loses at most four slots of
its bank to sources other than those counted in *n*, however many replays
the run grants. The slots lost before the port ages, which include the
write half of an idle write-buffer update and the slots promised to issued
µops before its first aged grant, come to at most two. At the STB2 port, an
offered replay loses at most four slots: two before it ages, which also
cover the slots promised to issued µops before the replay arrived, one to
the aged LQ replay and one to the write half of an idle write-buffer
update. A run of STB2 offers therefore loses at most four slots for each
offer in it. The bank arbiter asserts the limit of each offer. A store replay of
a pair can lose one slot more, because each bank can give one slot to its
own aged LQ replay while the other bank waits, and ``csl_lsu`` asserts that
limit of five over both banks. The rest is the pipeline from the event to
the offer, which includes the pick stage (two for a store replay), and from
the grant to E2.

An older load on offer that halts before its grant (a fault, a failed check
of its other part, or a failed check of the offered part's own access that
missed the cache) is withdrawn. The port is then idle for a cycle and
the next offer starts its aging again, so each such load adds at most five
cycles to the bound of the loads behind it. The LQ's replay bound assertion
allows for this.

Completion
----------

The LQ completes a load when its check has passed and no part is
outstanding, so no forwarded or unchecked value retires. A load that is not
split completes in C4, on the completion slot of its slice. Its check
follower reads the LQ entry in C3 and registers whether a pass in C4 will
complete the load, together with the load's ROB id. The load is armed when
its entry is valid under the load's identifier, is not halted, holds the
part in its check and is not split, and when the flush of C3 does not remove
it. In C4 the completion is the armed bit and the pass bit, so no entry read
lies in front of ``complete_o``. The entry cannot change in between, because
an entry whose part is in its check has not completed and cannot retire, a
whole load has no other part that could halt it, and the ROB id is written
only at allocation.

Split loads and faults complete from their LQ entry. ``tval`` is the first
byte of the faulted part: the load's own address for part 0, and for part 1
the start of the next 8-byte granule, which the entry forms from its address
and carry run. When both parts of a split load fault, part 0 is reported.
Part 0 wins within one cycle, and a fault of part 1 is held for at least
one cycle, and until part 0 has read the bank (its check is then the only
thing left) or has faulted itself. While the fault is held, part 1 is parked idle and the
entry counts as faulted for probes, and part 0 replays as usual.

The entries that complete from their entry form four
groups (entry *i* in group *i* mod 4), and each group picks its lowest
pending entry a cycle ahead and registers the pick with the entry's
completion. The pick leaves out the entry that the register sends in the
same cycle, and it is dropped when the flush of that cycle removes its
entry. An entry therefore completes one cycle after it becomes pending at
the earliest. The registered picks go on the slots that no armed load
holds. A slot is held for every armed load whether its check passes or not,
so that the check result stays off the placement. When the check fails or
waits, the slot stays empty in that cycle and the entry completion goes in
a later one.

The slots do not look at the flush of their own cycle. A completion that
this flush removes still shows on ``complete_o``, where the Interface page
makes it void, and its entry leaves at the end of the cycle, so no later
completion names it. This keeps ``flush_i`` off ``complete_o`` and off the
atomics unit, which takes the LQ slots.

STB2 completes a store three cycles after its last part was
translated. It reads the entry in the first of those cycles, compares the
flush with the registered SQ id in each of them, and drives ``complete_o``
from a register. Faults complete the µop at once with the
cause of its kind.

A store whose last part is resolved by a failed walk has no E3 slot to carry
its completion. It is marked pending, and in the next cycle an oldest-first
pick over the pending entries, taken from the registered head mask, sends one
of them through a slot that no E3 completion holds. It then follows the same
three registers, so it shows on ``complete_o`` four cycles after the walk
ended at the earliest. The flush of the pick cycle is applied through a bit of each entry
that compares the entry with the flush point under the entry's own wrap bit,
and the one-hot pick selects that bit and the wrap bit. No encoded index or
identifier compare then lies between the pick and the slot register.

The LQ applies a flush in its own cycle, as every other unit does, because
the core may dispatch the flushed load again in the next cycle and needs the
flush point as its LQ id. To keep the flush short, each entry holds its
distance from the head in a register, set a cycle ahead from the head and
the retire count, and the LQ computes the distance of ``flush_i.lq_id`` from
the head once. An entry is removed when its distance is not below the
flush's. The redispatch pick and the probe search take this flag of each
entry, so no entry identifier or wrap bit lies between the flush and them. A load's E3 result may still be written into an entry
that the flush of the same cycle removes, because allocation sets every
state bit of the entry again. Each entry decides by itself whether the E3
result of a slice is its own. The LQ registers a one-hot of the result's LQ
index beside the E3 record, and the entry combines its bit with its own
valid, wrap and halted bits, so the result reaches the entry state without
a read of the other entries. The release, the check and the ordering search
still read the named entry. The probe search matches the results in the
same way.

``csl_lq`` holds the tail and the next three ids in registers. The id of a
slot is chosen from these four by the number of LQ operations ahead of it
in the group, so ``dispatch_rsp_o`` stays combinational and short.
``dispatch_ready_o`` comes from a register loaded with the count from the
current head to the next tail, which already holds the accepted group and
the flush, so entries retired in cycle *t* count as free from cycle *t* + 2.

Drain
-----

The drain holds 8 line entries of committed stores with byte masks. Every
entry becomes one WRITE. The drain writes its oldest entry when it is full
or a committed store waits for a free entry, when a barrier has been placed
after it, when an MSHR needs its line, and after ``drain_timeout`` (64) idle
cycles. Two entries of one line are always written in allocation order, and
an entry that is being written takes no more stores.

The two parts of a split store that share a bank leave STB2 in different
cycles, because a bank write buffer takes one store a cycle. When the first
part lies inside its line (its granule is not the last one), the drain
keeps the entry that took it from the L2 while ``visible_sq_id`` still
names the store, since the STB2 head moves on only when the last part has
left. The second part then always joins that entry, even when a barrier has
been placed in between, so the store leaves in one WRITE in both modes. A
younger store of the same line in the other slot of that cycle follows the
part into the entry, but under TSO only when the entry is the youngest. The
first part may have merged under RVWMO into an entry ahead of an entry that
holds an older store of another line, and the younger store then opens a
new entry to avoid passing that store. A first part in the last granule of
its line has its second part in the next line. That part never joins, and
the store is written in two WRITEs in any case, so the entry of the first
part is written under the ordinary rules without waiting for it. The second
part follows the ordinary rules for its own line. Barriers from the atomics
unit come only after the whole store has left STB2, but a mode switch whose
point lies before the store can place its barrier between the parts. The
barrier then closes the entry of the first part, and no younger store
merges into it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Merge and write order
   * - RVWMO
     - A store merges only into the youngest unsent entry of its line, and
       only when no barrier has been placed after that entry. Otherwise it
       opens a new entry. Entries are written oldest first.
   * - TSO
     - A store merges only into the youngest entry of the drain, when it
       holds the same line. Entries are written strictly in allocation
       order, so no store becomes visible before an older one.

In both modes the head entry takes no new store once a WRITE of it is due
(the drain is full or at the pressure level, a barrier or a line query
calls for it, the timeout has run out, or the WRITE is on offer and not yet
taken). This holds even while 255 WRITEs are unacknowledged and the WRITE
cannot be offered. The only stores that still enter the head then are the
second part it waits for and a store of its line that follows that part.

The drain takes committed stores only while at most ``drain_entries`` - 2
entries are held, because both slots may open an entry in one cycle. This
sets its minimum size of five entries, and ``csl_drain`` refuses a smaller
``drain_entries`` at elaboration. A waiting head always leaves room for the
part it waits for, and ``csl_drain`` asserts this. A first part merges into
the head entry only while no WRITE of the head is due, so below the
pressure level, and at most one older store in the other slot opens an
entry in that cycle. From five entries on, the pressure level (three
quarters of the entries, rounded down) is at most ``drain_entries`` - 2, so
the second part is taken. A first part that merged into an entry behind the
head found at most ``drain_entries`` - 2 entries held and added at most
one, and one that opened an entry is the youngest. No other store enters
while the part is owed, so once the older entries have been written and its
entry is the head, at most ``drain_entries`` - 2 entries are held. With
three or four entries the drain can instead hold ``drain_entries`` - 1
entries behind a waiting head, and with two a lone first part fills the
drain.

A barrier is placed by a FENCE, a release, an AMO or a mode switch. A store
commit can carry one, and the atomics unit and the switch sequence place one
without a store. A barrier closes every entry held so far and is kept on the
youngest of them, so that entry and every older one are written before any
store that follows. No store merges into a held entry in the cycle the
barrier is placed.

For a mode switch the drain also marks the entries that hold stores older
than the switch point, and counts the WRITEs of marked entries that are
outstanding. Marked entries are always the oldest, and WRITE_ACKs come in
order, so the count falls with each acknowledgement. The drain reports the
switch acknowledged when no marked entry or WRITE is left. Younger stores
that reach the drain in the same cycle as the last older one are not
marked, so a stalled L2 cannot hold the switch on their account.

Ordering
--------

A store that executes in E3 in cycle *c* searches the LQ in cycle *c* + 1 for
younger loads that have performed and overlap it, and asks for a redispatch
from the oldest. A load performs when it reads its data from the bank. The
search runs a cycle after E3 so that a load and a store in E3 in the same
cycle are caught by it. A violation sets the redispatch cause of the load
at the end of cycle *c* + 1, and the cause joins the redispatch pick in cycle
*c* + 2. The request is therefore on the port in cycle *c* + 3, when the
store completes, and the search stays off the pick. The choice of the one load that the predictor's
report names is split over two cycles, because a priority pick over 160
entries does not fit behind the search. Each group of 16 entries registers
its lowest hit, and the lowest group is taken in cycle *c* + 2. Hits of
loads that the flush of cycle *c* + 1 removes are left out. The search
forms this removal mark itself from ``flush_i.lq_id``, the entry's wrap bit
and its index, which is a constant for each entry, because the LQ's
distance compare from the head is too long to sit in front of the pick.

An L2 probe takes a bank slot, invalidates the line in the set of its alias
and searches the LQ for loads of the line. The search covers every load that
read the bank in an earlier slot, and squashes performed loads by the rules
under Probes and squashes on the Interface page. The probe is acknowledged
after the search. Because lines are evicted silently and the L2 probes
before every remote write, a performed load stays covered even after its
line has left the L1.

A fill waits at its bank while a probe of the same line under another alias
waits there. The L2 sent that probe ahead of the fill, and a write-buffer
entry released by the fill must not find the old copy still valid, because
its update would then go to the old copy and leave the new one stale.

A probe of the line under another alias can still reach the bank after the
fill was granted and meet it in its write slot. Such a probe came behind the
FILL on the response channel, so it is the probe of a remote write and not
the one that the alias rule sends ahead of a FILL. The L2 then holds no
record of a copy under that alias, and the bank holds none either. A
write-buffer entry released by the fill updates the new copy, or, when its
own alias set misses, finds the new copy in its alias lookups and
invalidates it, so the store is never lost from the cache. The bank asserts
that a fill is written only while no other alias set holds its line.

Several redispatch causes may arise in one cycle. The LQ sends the oldest to
the core. The redispatch pick searches the entries for the oldest cause they
hold, the probe squashes of the cycle included. Checks that fail in cycle 6
are not in this search, because their answer arrives from STB2 too late for
a search over 160 entries. They join after the pick instead. Each check
follower names its load from registers, and the LQ finds for each slice,
also from registers, whether an older cause is held and which other slices
carry older loads. A failing load that is not older than the last
request is left out, as the entries leave out their own causes. The answer
then only chooses between the pick and the oldest failing load. When both
parts of a split load fail in one cycle, the lower slice names it. A failing
load also sets its own cause, so a failure that loses is picked in a later
cycle.

A load that ``commit_i.loads`` retires in the same cycle is never
requested. Only the four entries from the head can retire, so the pick
searches the other entries alone, and the older causes of each failing
load are counted apart for those four. The retire count then chooses
among these few results at the end, and it never reaches the search over
the whole queue.

Neither the pick nor the take looks at the flush of the same cycle. When
that flush removes the request just taken, it also removes every younger
cause, and no older one exists. The LQ keeps the flush point in a register
and voids the request in the next cycle, so ``redispatch_valid_o`` stays low
and the register is free again. The entry grant of a voided take has no
effect, because the flush removes the entry.

The probe search runs in two steps in ``csl_lq_snoop``. The probe's slot is
cycle *p*, and the bank signals the probe done in cycle *p* + 2. A load in
E2 in cycle *p* - 1 or earlier has its result written into its LQ entry by
the end of cycle *p* + 1, so the entry state read in cycle *p* + 2 holds
every load that read the bank before the probe and no load that read it
after. In that cycle each entry is compared with the probe's line. A part
is open until its check has passed, and its line is known once a translated
result has been written for it. A prefix OR from the LQ head then gives,
for each entry, whether an older load has an open part, and whether an
older load has an open part whose line is the probe's or is not known.
These two vectors are registered with the entries that have a performed
part on the line. The fence hold and the ordering mode are also taken in
cycle *p* + 2, which the Interface page allows because the remote write
follows the acknowledgement. In cycle *p* + 3 the squash is formed from the
registered vectors and joins the store ordering causes at the entries, so
the prefix OR stays off the redispatch pick. The probe is acknowledged in
the same cycle.

The search registers load in every cycle, and only a one-bit search flag
follows the search valid. The squash is formed only while that flag is set.
The valid of an SC search follows the L2 ready input late in the cycle, so
it reaches only the flag. For the same reason the LQ takes the line of the
atomics unit whenever neither a probe nor a waiting SC search supplies one,
whether or not that valid is asserted.

The squash must be on the redispatch port by cycle *p* + 4 because an older
load that performs in cycle *p* can complete in cycle *p* + 3 and be
committed in cycle *p* + 4, together with the squashed load. The core may
not commit while a request is presented, so the load cannot retire.

Each LQ entry records in ``csl_lq_snoop`` whether TSO applied when it was
dispatched, and the search uses TSO for an entry when that bit or the
current mode says so. A switch from TSO to RVWMO therefore cannot remove
protection from loads dispatched before it.

A hold from the atomics unit gives the load boundary of the oldest FENCE,
AMO or acquire that has not completed, and the search squashes performed
loads of the probed line that are younger than it. An AMO's own L1
invalidation and a successful SC search the LQ in the same way (see Atomics
and fences).

Mode switches
-------------

``csl_ctl`` holds the mode in force, the value last written to MODE and the
OR of every value written since the last completed switch. A MODE write
sets the switch pending. In the next cycle ``csl_ctl`` records the STB2
tail as the switch point and waits until the STB2 head is no longer older
than it, which means that every older store has left STB2 for the drain or
has been removed by a flush. A flush that reaches below the point lowers
the point to the flush's SQ id. In the cycle it records the point,
``csl_ctl`` arms the drain, which marks every entry and WRITE it holds, and
while it waits it gives the drain the point, so that the drain also marks
the entries of older stores that arrive. Once the head has passed the
point, ``csl_ctl`` asks the drain to place the barrier and waits until the
drain reports the marked entries acknowledged. The written value is then
put in force and the switch ends, two cycles after the last WRITE_ACK. Between the write and the end of
the switch, the TSO and SSBD outputs give the OR of the mode in force and
every value written since, which is the stronger of the old and new rules.

The TSO output drives the drain, the LQ search and the mode recorded at
dispatch. The SSBD output is given to STB2 and the LQ as ``ssbd``.

Bank fences
-----------

``csl_ctl`` holds the bank map in force (``bank_map``, a ``csl_bank_map_e``)
in a register and sends a copy of it to every unit that maps an address to a
bank, a set or an alias: the address unit, the MSHRs, the LQ entries, STB2
and its replay picker, the atomics unit, the L2 port and the predictors. Each
bank keeps its own copy instead, loaded from the registered BANKS request
(``bank_map_request_o``) in the clear cycle. Each copy is a register of its
own, loaded at the same edge as the master, so that the fan-out of one
register does not lie on the replay pick or the slot path. A copy taken from
the master would be a cycle late when issue reopens, and the address unit
would then plan reroute-queue room under the old map. ``csl_ctl`` asserts
that every copy it sends equals the master outside a fence, and ``csl_lsu``
asserts the same of every bank's copy in every cycle. ``map_banks`` in ``csl_pkg`` turns
the map into the bank count that ``bank_of``, ``set_of``, ``set_of_line`` and
``alias_of`` take. The map changes only in the clear cycle of a fence,
when nothing that was computed under the old map is in flight.

A BANKS write that changes FENCED starts the sequence below. Each step is
one state of ``csl_ctl``.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Step
     - Held
     - Leaves when
   * - Quiesce
     - Every issue port (``issue_ready_o`` low), LQ replays at the bank
       inputs, and new STB2 replay offers
     - The address unit holds no µop in E1 or its reroute queues, no bank
       has a µop or fill in E2 or E3, every MSHR and fill stage is free, and
       no STB2 replay is offered (``fence_quiet``)
   * - Freeze
     - As above, and also probes into the banks, write-buffer updates and
       the STB2 write-out into the drain and the write buffers
     - Every bank has E2 and E3 empty (``fence_idle``)
   * - Clear
     - As above, for one cycle
     - Always. The write buffers drop every entry, the valid bits of every
       line of every bank are cleared at once, every STB1 is purged, and
       the new map is registered

Issue reopens and STATUS.FENCING clears in the cycle after the clear. µops
accepted before the write, fills and probes in flight finish during the
quiesce step under the old map. A probe that waits for its slot during the
freeze goes, after the clear, to the bank of its line under the new map,
where it finds no valid line and searches the LQ as usual. Misses cannot start during it, because only
issue, replays and reroutes bring loads to E3, so the MSHRs empty for good.

Committed stores go on leaving STB2 during the quiesce step, into the drain
and the write buffer of their bank under the old map. Their write-buffer
entries are dropped in the clear cycle, which is safe because every line is
invalidated in the same cycle and a later miss waits for the drain before
its READ. From the freeze on, no store leaves STB2, because the write-buffer
credit reads zero. The write-out stage hands its stores to the write buffers
in the first freeze cycle, so it is empty before the clear, and no store can
enter a write buffer under the old map after the entries are dropped. Stores that
commit during the freeze stay in STB2 and leave after the clear, into the
drain once and into the write buffer of their bank under the new map. STB2,
the LQ and the drain keep their contents, and dispatch and commit go on
through the whole fence.

Loads that wait in the LQ keep their state. Their replay bank is computed
from their address under the map in force, so they replay under the new map
and miss, because no line is valid. Stores waiting for a walk replay under
the new map too. A bank outside the new map (banks 2 and 3 of variant A)
still runs its slice for stores issued there with ``nfs`` set, which need
only the DTLB, and the address unit reroutes every other µop issued on its
port.

The cycle budget is set by the quiesce step. With all 16 MSHRs busy, each
READ waits for the drain to write the stores of its line, the MSHRs send
their READs one at a time, the L2 answers each after 20 cycles, and each
fill takes two slots of its bank. With an L2 that accepts a request every
cycle this comes to about two hundred cycles by estimate, and the freeze
adds at most two cycles for a write-buffer update or probe already in E2.
The specification's bound of 3,000 cycles leaves the rest for a slow L2
channel. ``csl_ctl`` asserts the bound in every simulation.

Atomics and fences
------------------

The atomics unit (``csl_amo``) keeps a record of every LR, SC, AMO, FENCE and
FENCE.TSO in flight, eight at most, in program order. A record is written at
dispatch with the µop's ROB id, identifiers, ordering bits and fence sets.
The records form a ring with a head and a tail pointer of four bits, whose
value is the record id, so the id of each slot of a dispatch group is the
tail plus the atomics ahead of it in the group.
While the µop travels through a slice, the unit takes its address, data and
faults from E3, and the value of an LR from the first return that is not
cancelled. The completions that the LQ and STB2 make for an LR or an SC are
taken over by the unit, which completes the µop itself on
``complete_o.other``. An exception completes at once, from any record.

Only the oldest record executes, and only after ``go`` names it. The
execution steps are the barrier, the wait for older stores and then the
action of the kind (see Atomics and fences on the Interface page). A µop
waits for older stores by comparing its store boundary with
``visible_sq_id`` and by the drain's acknowledged flag. The WRITE_ACK of an
SC is claimed by the unit, because the drain does not know that WRITE. That
works because the SC's WRITE is the only one outstanding when it is sent and
no younger store can commit before the SC completes.

An LR reads through the load path like any load, before or after ``go``. The
unit remembers whether a probe of the line was acknowledged after that read.
If so, the LR is redispatched when it reaches the head, because its value
might be older than the reservation. The LR redispatches instead of
completing if a probe of the line is acknowledged before the completion
leaves. The unit sets the reservation in the cycle the completion leaves,
unless a probe of the line is acknowledged in that cycle. A new reservation
replaces the old one even when the old line is probed or its set filled in
the same cycle. The reservation is cleared by an acknowledged probe of the
line, by a fill into its set, and by any SC. The unit keeps VA[13:6] of the
line and finds the bank and set under the map in force, and in variant B a
fill into the set in either bank of the pair clears it.

Only the head record executes. Its barrier waits until its address is known,
and a record whose exception is known neither starts nor places a barrier.
The head's completion takes the ``complete_o.other`` slot ahead of the
exception completions of younger records. Both leave from registers. The
head's completion is formed as the head enters its done state, so it is
offered in the first cycle of that state. An exception found in the record
queue in cycle *x* is offered from cycle *x* + 1, and the queue marks it sent
at the end of the cycle in which the port takes it, so the next exception
is offered two cycles later at the earliest. An SC decides in one cycle, which also clears
the reservation, and a successful SC holds the probe acknowledgements of its
line from the next cycle until its WRITE is accepted.

An AMO first waits until no MSHR is open for its line. From then on it blocks
READs of the line until the AMO_RESP arrives, invalidates the line in every
alias set of its bank through the probe path, which also searches the LQ,
and then sends the AMO request.

An AMO travels through the slices as a store whose SQ id is its store
boundary, so a flush of a younger load with the same boundary discards it in
the slices although its record stays. The unit marks each AMO record from its
accepted issue until its first part reaches E3. A flush that keeps a marked
record flags the AMO for redispatch, as a DTLB miss does, and the
AMO asks for it once it is at the head with ``go``. A miss flags it when its
walk ends without a fault, which may be in the cycle of the miss itself. A
walk that ends with ``page_fault`` or ``access_fault`` installs nothing, so
the AMO would miss again, and the unit completes it with a store page fault
or access fault instead. Its barrier waits until
the AMO is translated, so an AMO that is redispatched or faults leaves none.

The unit watches every redispatch request that the core takes. When one
removes the head, the head does not start again, although the core may hold
its ``go``, and the flush that follows may remove it at any step.

A flush sets the tail to ``flush_i.amo_id``, which removes every record from
that id on. The LQ and STB2 identifiers cannot place a fence, because a fence
carries the same boundaries as the µop that follows it, and a fence at the
tail of a full LQ or STB2 carries the head's index with the other wrap bit.
The record id is exact in both cases. A record leaves the ring when its µop
completes after ``go``. An AMO whose AMO_RESP carries an error is marked as
sent instead and waits for the flush of its trap, so every flush point lies
between the head and the tail.

A µop dispatched into a full STB2 has a store boundary with the head's index
and the other wrap bit. The unit therefore compares ``visible_sq_id`` with the
boundary as a live entry, and an equal index with the other wrap bit counts as
a full STB2 of older stores.

Paths through the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top level connects the unit to the rest of the LSU as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Path
     - How it is made
   * - Issue
     - An issued store whose two identifiers match an SC or AMO record is
       passed to the address unit with ``nfs`` set, so it stays on its slice
       and never enters STB1. This keeps SC data from being forwarded before
       the SC decides, and keeps the AMO operand out of every buffer.
   * - E3
     - An AMO in E3 is hidden from STB2, the LQ and the predictors, which hold
       no entry under its identifiers. Only the atomics unit reads it.
   * - L2 requests
     - ``csl_l2_port`` takes the AMO or the SC's WRITE ahead of READs and
       WRITEs into its one request register. The unit is told of the
       acceptance only when the L2 takes the request from the register,
       because the probe hold of an SC must last until then.
   * - AMO_RESP
     - The port passes the response to the unit and takes it at once.
   * - Own invalidation
     - The port's probe sequencer runs the unit's invalidation of each alias
       set as a probe without an acknowledgement. It takes the bank slot and
       starts the LQ search like a PROBE, so the hold of the incomplete AMO
       squashes every younger performed load of the line.
   * - Probe hold
     - While a successful SC waits for the L2 to take its WRITE, the probe
       sequencer keeps a probe of the SC's line in its acknowledge state and
       takes no further PROBE. The held acknowledgement is sent in the cycle
       the L2 takes the WRITE, as the models' rule M4 asks.
   * - MSHR query and READ block
     - ``csl_mshr`` reports whether an MSHR is open for the AMO's line,
       counting a miss in E3 of the same cycle. From the invalidation until
       the AMO_RESP, the MSHRs' READ selection passes over the entries of the
       line, so only READs of that line wait and the others are sent.
   * - SC outcome
     - STB2 marks SC entries at dispatch and records the decision. A committed
       SC leaves STB2 alone, never into the drain, and a failed one enters no
       write buffer.
   * - SC search
     - A successful SC searches the LQ in the cycle its WRITE is accepted. When a
       probe search takes the LQ in that cycle, the SC's search follows one
       cycle later. Probe searches are at least three cycles apart, and the
       SC holds younger loads until it completes, so no load escapes.
   * - Redispatch
     - A request of the unit names the µop at the head, which is older than
       any load the LQ could name, so it is presented first. When the LQ names
       the same LR, the LQ's request is presented for its ``skip_stb1`` bit.
   * - Completion
     - The unit's completion, with the value of an LR or AMO or the result of
       an SC, takes the first ``complete_o.other`` slot that STB2 leaves free.

Translation
-----------

The DTLB answers four lookups a cycle in E2. A miss parks the µop and sends
one walk per missing page, and later misses to the same page merge into it.
Permission and walker faults, and under Sv48 a non-canonical address,
complete the µop with a page fault or access fault.

An SFENCE.VMA marks every outstanding walk that it covers as stale. No later
miss merges into a stale walk, its response is not installed, and the µops
waiting on it look up the DTLB again and start a new walk. Without this, a
walk that read the old page table before the SFENCE.VMA would install the old
translation after it.

Variant B
---------

Variant B pairs banks 0 with 1 and 2 with 3, and both banks of a pair hold
the same lines, for 32 KiB effective. A load can use either bank of its
pair, so two loads a pair, four in all, are served per cycle. The address
unit checks the pair bit VA[6] with the A+B=K test and keeps the low bit of
the slice on a reroute. ``home_bank`` in ``csl_pkg`` names the lower bank of
the pair, which takes the fills of the MSHRs and the probes of the L2 port.
``csl_lsu`` hands each fill and probe of a lower bank to its upper bank as
well. LQ replays and split-load returns go to the lower bank for an even LQ
entry and to the upper bank for an odd one, and STB2 replays of stores with
``nfs`` set do the same by SQ index, so both banks of a pair share the
replays. A store without ``nfs`` replays through both banks at once.

The two banks keep one replacement state by exchanging their events
(``csl_pair_t``) every cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Rule
   * - Fill
     - Granted in both banks in the same slot. Each arbiter offers the fill
       slot (``fill_ok``) and grants it only when the partner offers it too.
       The lower bank's victim is written in both banks.
   * - Probe
     - Granted in both banks in the same slot in the same way
       (``probe_ok``), so no load of the pair reads the line in the probe's
       slot. Only the lower bank reports it done, and it is acknowledged
       once.
   * - Load hit
     - Both banks apply every pseudo-LRU touch of the pair, the lower bank's
       first.
   * - Invalidation by a probe or a write-buffer alias lookup
     - Both banks clear the valid bit of the way in the same cycle.
   * - Store replay without ``nfs``
     - Granted in both banks in the same slot (``sq_ok``). STB2 offers the
       store on the lower bank's port and a copy marked ``pair_copy`` on the
       upper bank's port in the same cycle, and holds the upper port's own
       replays back while a pair part waits for it. A bank offers the slot
       only when no fill or probe of the pair is waiting, so ``sq_ok``
       depends on no signal of the partner.

While a fill or probe waits for the partner, the bank starts no two-slot
write-buffer update, so that the two write halves cannot keep the banks out
of step. While a store replay of the pair is offered, the bank starts no
idle two-slot update either. Otherwise each bank could take a read in the
slot in which the other is free, and the two write halves could keep the
replay out for good. Assertions in ``csl_lsu`` check that the two banks of a
pair take each fill and probe in one slot, write the same tag into the same
way, and always hold the same valid bits and pseudo-LRU state.

Committed stores leave STB2 only when both write buffers of the pair accept
them, so each bank applies every store to its own array. A store that may
forward is issued on both ports of its pair in one cycle and allocates an
entry in both STB1s. The address unit marks the upper half
(``pair_copy``) when both halves are accepted together with one SQ id.
The upper half translates in its bank to write the PA of its STB1 entry,
and ``csl_lsu`` hides it from STB2, the LQ, the predictors and the atomics
unit, so the store executes once. Both STB1 entries are invalidated when the
store enters the write buffers. A store that misses the DTLB loses both
entries, because the STB1 drops an entry whose translation failed. Its
replay from STB2 takes one slot in both banks, with the upper half again
marked ``pair_copy``, so it writes both STB1s as the issue did.

The upper half can reach its bank long after the lower half, because its
second part waits for its own slot and its rerouted parts wait in the queue
of another bank. By then the lower half may have completed the store, and
the core may have committed it. Two rules keep such a copy from leaving an
entry behind its store:

* The upper bank writes a copy into STB1 only while STB2 holds its store
  uncommitted under the copy's SQ id and wrap bit. ``csl_lsu`` looks the
  SQ id of the copy in E2 up in STB2's registered valid, committed and wrap
  bits (``copy_live_i``). A store enters the write buffers two cycles after
  its commit at the earliest, so its write-out removes every entry written
  up to the cycle of the commit.
* A copy part that is still in its slice or in a reroute queue 32 cycles
  after its issue is discarded, so every copy reaches E2 by cycle 33. The
  SQ id with the same wrap bit is given out again either after the store
  and the 112 stores behind it have left STB2, two a cycle, which is cycle
  57 at the earliest, or after a flush has removed the store. The flush
  also kills the copy in its slice, its reroute queue and E2, so the lookup
  never finds a younger store under the copy's SQ id.

A copy that writes STB1 after its part was replayed replaces the entry of
the replay, as any repeated allocation does. The replacement takes place
before the copy translates, so a copy that then misses the DTLB (after an
SFENCE.VMA or a DTLB replacement between the replay and the copy) leaves
the upper bank without an entry of that part, which costs time only.
Assertions in ``csl_lsu`` check that every STB1 allocation names a store
that STB2 holds uncommitted under the same SQ id and wrap bit.

The fenced map of variant B keeps banks 0 and 2 and stops the replication
(``pairs_replicated`` is false). A store can still be accepted there as a
pair when the core offered it before the BANKS write. The address unit then
discards the upper half, so the store executes once through its lower port.

Reset and errors
----------------

Every control flop is reset, and array contents are not, because valid bits
keep them out of use. Reset drops every µop and store in flight and takes
the L2 link down (see Link on the Interface page). A WRITE_ACK with the
error flag sets a sticky bit in the ERROR register.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Target
     - Figure
     - Measured by
   * - Load-to-use latency of an L1 hit, from issue
     - 4 cycles
     - ``make test`` (``load_to_use_latency``)
   * - Loads per cycle in variant A on a conflict-free stream
     - 4
     - ``make test`` (``sustained_loads``)
   * - Loads per cycle in variant B on a conflict-free stream, two a pair
     - 4
     - ``make test`` (``pair_sustained_loads``)
   * - STB2 check after the bank access
     - within 4 cycles
     - ``make test`` (``check_latency``)
   * - Load-to-use latency of an STB1 forward, from issue
     - 4 cycles
     - ``make test`` (``forward_latency``)
   * - Loads needing forwarding that STB1 serves, reuse distance up to 24
       cycles
     - at least 98%
     - ``make test`` (``stb1_coverage``)
   * - Ordering-mode or bypass switch after older stores drain
     - within 32 cycles
     - ``make test`` (``tso_switch_invalidation``, ``switch_time`` and
       ``dv/unit/ctl``)
   * - Bank fence with all 16 MSHRs busy and a 20-cycle L2
     - within 3,000 cycles
     - ``make test`` (``fence_time``)

The measured figures are reported in the README with the run that produced
them.
