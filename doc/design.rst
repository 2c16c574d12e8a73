Design
======

Cassiar-LSU is built as four memory slices around a central store buffer and
load queue. Each slice has an address-generation stage, a single-ported
16 KiB cache bank and, in later releases, a 16-entry first-level store buffer
(STB1). A slice accepts one µop a cycle, so up to four loads are served per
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
     - Register bus, status, counters
     - yes
   * - ``csl_stb1``
     - 4
     - Speculative forwarding from the 16 most recent stores of a bank
     - no
   * - ``csl_pred``
     - 1
     - Bank, store-set and non-forwarding store predictors
     - no
   * - ``csl_amo``
     - 1
     - LR/SC, AMOs at the L2, fences
     - fences only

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
   * - Four banks (variants A and B in this release)
     - VA[7:6]
     - VA[13:8]
     - VA[13:12]
   * - Two banks, 0 and 1 (after a bank fence, not in this release)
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
     - The issue port accepts the µop into the slice's E1 register.
   * - E1
     - 1
     - 64-bit add of base and offset. The predicted bank is checked beside
       the add with the carry-free A+B=K test, using a short carry chain from
       bits [5:0] for the carry into bit 6. The access is split at the 8-byte
       granule boundary and the canonical-address check is made. Parts for
       another bank go to that bank's reroute queue. Each bank arbitrates its
       slot for E2.
   * - E2
     - 2
     - Bank slot. DTLB lookup, tag row and the addressed half line of all
       four ways read, write-buffer lookup.
   * - E3
     - 3
     - Tag and write-buffer compare by PA, way select, byte merge of the
       write buffer over the array, alignment and extension. STB2 writes
       stores and runs the first check stage on loads. A miss goes to the
       MSHRs. The LQ records the PA.
   * - E4
     - 4
     - Load data leaves on the slice's port, with ``cancel`` unless the load
       hit, passed the first check stage and is not split. The check result
       reaches the LQ.

A load accepted in cycle 0 that hits its predicted bank returns its data in
cycle 4. Stores use the same stages for translation and complete one cycle
after E3.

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
     - Rerouted µop
     - One
   * - 6
     - LQ replay
     - One
   * - 7
     - STB2 replay
     - One
   * - 8
     - Issued µop
     - One
   * - idle
     - Write-buffer update
     - Two back-to-back, reserved a cycle ahead

A fill reads the tag row in its first slot and writes the tag row and the
whole victim line in its second. A write-buffer update reads in its first
slot and writes the merged data in its second, because the macros have no
write mask. The reservation keeps every other access away from the set
between the read and the write. While a reroute waits, a forced
write-buffer update gives way after one read-modify-write.

A slice computes its issue readiness one cycle ahead from registered state.
It withholds readiness when another source will take the next slot, or when
a reroute queue could overflow, and it never takes back a slot it has
promised to a µop it has accepted.

Reroute
-------

The bank check compares the predicted bank with the bank of the address. On
a mismatch the µop part is written into the 3-deep reroute queue of the
right bank at the end of E1, and that bank takes it at its next free slot.
The core is not involved. A store with ``nfs`` set stays on the slice where
it was issued, because it needs only the DTLB in E2.

The reroute bound is stated from issue. A µop rerouted after issue in cycle
0 reaches E2 of its bank no later than cycle 4 + *q* + *h*, where *q* is the
number of reroutes ahead of it in the queue and *h* the number of slots of
that bank taken in between by fills, woken loads, probes and forced
write-buffer updates.

Stores
------

A store gets its STB2 entry at dispatch. When it executes, E3 writes its PA,
byte mask and data into STB2 and the store completes a cycle later. A store
that misses the DTLB waits in STB2 for its walk and replays from there. A
split store writes both parts into its entry and completes when both are
translated.

The core commits up to two stores a cycle. Committed stores leave STB2 in
program order, at most two a cycle, into the write buffer of their bank and
into the drain. A store leaves only when both can take it.

A store that left STB2 in cycle *c* is visible to loads whose E2 access is
in cycle *c* + 1 or later, because the write buffer is read in E2. It stays
in the written-store window (``window_entries``, 8) until every load that
was in E2 in cycle *c* or earlier has passed its check, and to those loads
it counts as a store the cache cannot show. The window is kept beside the
112 entries, so it never reduces the stores that dispatch can hold.

Load check
----------

STB2 checks every load access that translated without a fault, replays
included. This release has no STB1, so every byte of a load comes from the
array or the write buffer, and a byte passes when its youngest older store
with a known address is absent from STB2 and the window, or is visible to
the load in the bank. A load passes when all its bytes pass.

The first check stage, in E3, compares the load's granule with every older
store in STB2 and in the window. A load that passes there can leave its data
with ``cancel`` = 0 in cycle 4. A load that fails waits in the LQ on the
youngest overlapping store that it could not see (``wait_sq_id``) and
replays once that store is visible. An older store whose address is not yet
known does not hold the load. The store's own search catches the load later
(see Ordering).

Write buffer
------------

Each bank has an 8-entry coalescing write buffer of lines with byte masks.
Committed stores to one line merge into one entry. An entry updates the
array by read-modify-write in idle slots, or with priority once six entries
wait. On its read it confirms the tag, and it drops itself when the line has
gone.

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

When the L2 accepts the READ of an MSHR, the bank drops the write-buffer
entries of that line, because the READ waited for the drain and the L2
already holds their stores. It also invalidates a copy of the line under
another alias, which the dropped entries can no longer update. Entries for
the line created in or after that cycle wait for the fill and apply over it.

Misses and fills
----------------

A load that translates and misses in E3 asks the MSHRs. In cycle 4 it is
allocated a free MSHR, merged into the MSHR already open for its line,
refused because all 16 are busy (it waits for one to free), or told to
replay at once because its line is being written into the bank.

Before an MSHR sends its READ, it asks the drain whether it holds stores to
the line that the L2 has not accepted. The drain then writes them first, and
the READ waits. The FILL therefore carries every committed store to the
line.

A fill takes two slots of its bank and writes the victim way chosen by
pseudo-LRU. The loads of the MSHR then replay in the next slots of that bank,
ahead of any probe to the same line, so a stream of remote writes cannot
starve them. A FILL with ``error`` set is not written, and its loads complete
with a load access fault.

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
rank 6. A split load returns its assembled data through one more replay slot
(``UOP_RETURN``), on the port of the bank that gives the slot.

The replay bound is stated from the event that the load waits for. A load
whose event occurs in cycle *e* reaches E2 of its bank no later than cycle
*e* + 3 + *n*, where *n* is the number of slots of that bank in cycles
*e* + 1 onward given to sources ranked above it or to older replays of the
same rank. From E2 on it behaves as an issued load. Its data leaves two
cycles later, and it completes no later than five cycles later when it
passes. A split load's return slot follows the same bound from the cycle in
which its last part passed.

Completion
----------

The LQ completes a load when its check has passed and no part is
outstanding, so no forwarded or unchecked value retires. STB2 completes a
store one cycle after its last part was translated. Faults complete the µop
at once with the cause of its kind.

Drain
-----

The drain holds 8 line entries of committed stores with byte masks. Every
entry becomes one WRITE. The drain writes its oldest entry when it is full
or a committed store waits for a free entry, when a barrier has been placed
after it, when an MSHR needs its line, and after ``drain_timeout`` (64) idle
cycles. Two entries of one line are always written in allocation order, and
an entry that is being written takes no more stores.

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

A barrier is placed by a FENCE, a release, an AMO or a mode switch. A store
commit can carry one, and the atomics unit places one without a store. The
barrier closes every held entry, so later stores open new entries, and marks
the youngest entry, which makes the drain write everything up to it. Mode
switches are not in this release.

Ordering
--------

A store that executes in E3 in cycle *c* searches the LQ in cycle *c* + 1 for
younger loads that have performed and overlap it, and asks for a redispatch
from the oldest. A load performs when it reads its data from the bank. The
search runs a cycle after E3 so that a load and a store in E3 in the same
cycle are caught by it.

An L2 probe takes a bank slot, invalidates the line in the set of its alias
and searches the LQ for loads of the line. The search covers every load that
read the bank in an earlier slot, and squashes performed loads by the rules
under Probes and squashes on the Interface page. The probe is acknowledged
after the search. Because lines are evicted silently and the L2 probes
before every remote write, a performed load stays covered even after its
line has left the L1.

Several redispatch causes may arise in one cycle. The LQ sends the oldest to
the core and drops causes for loads that a flush removes.

The following rules were settled for features not in this release. Each LQ
entry will record the ordering mode at dispatch, and the stricter of it and
the current mode applies until the load retires, so that a switch from TSO
to RVWMO cannot remove protection from older loads in flight. An AMO's own
L1 invalidation, and a successful SC, will search the LQ as a probe does and
squash younger performed loads of the line, so that a load performed before
the AMO cannot keep the old value.

Atomics and fences
------------------

The atomics unit (``csl_amo``) keeps a record of every LR, SC, AMO, FENCE and
FENCE.TSO in flight, eight at most, in program order. A record is written at
dispatch with the µop's ROB id, identifiers, ordering bits and fence sets.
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
might be older than the reservation. The reservation is set when the LR
completes, and is cleared by an acknowledged probe of the line, by a fill
into its set, and by any SC. An SC decides in one cycle, which also clears
the reservation, and a successful SC holds the probe acknowledgements of its
line from the next cycle until its WRITE is accepted.

An AMO first waits until no MSHR is open for its line. From then on it blocks
READs of the line until the AMO_RESP arrives, invalidates the line in every
alias set of its bank through the probe path, which also searches the LQ,
and then sends the AMO request.

A flush cannot tell a fence from the µop that follows it when no LQ or STB2
operation lies between them, because both carry the same identifiers. Such a
fence is kept and marked. A marked fence is dropped when its ROB id is
dispatched again or when ``go`` names a later µop. A marked record that
really was removed can only cause extra squashes.

This build connects the fence path. The LR, SC and AMO paths of the unit are
built and tested in its unit testbench, but their connections to the L2
port, the MSHRs, STB2, the LQ and the probe sequencer are not made yet.

Translation
-----------

The DTLB answers four lookups a cycle in E2. A miss parks the µop and sends
one walk per missing page, and later misses to the same page merge into it.
Permission, non-canonical and walker faults complete the µop with a page
fault or access fault.

An SFENCE.VMA marks every outstanding walk that it covers as stale. No later
miss merges into a stale walk, its response is not installed, and the µops
waiting on it look up the DTLB again and start a new walk. Without this, a
walk that read the old page table before the SFENCE.VMA would install the old
translation after it.

Variant B
---------

Variant B pairs banks 0 with 1 and 2 with 3, each pair holding the same
lines, for 32 KiB effective. Replication is not in this release, and the
variant B build uses the four-bank map of variant A. The rule settled for
it is that each pair keeps one replacement state, and installs, evictions and
invalidations are made in both banks of the pair in the same slots, so that
the two banks never choose different victims.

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
     - ``make test``
   * - Loads per cycle in variant A on a conflict-free stream
     - 4
     - ``make test``
   * - STB2 check after the bank access
     - within 4 cycles
     - ``make test``
   * - Load-to-use latency of an STB1 forward
     - 4 cycles
     - not measured in this release
   * - Loads needing forwarding that STB1 serves, reuse distance up to 24
       cycles
     - 98%
     - not measured in this release
   * - Ordering-mode or bypass switch after older stores drain
     - within 32 cycles
     - not measured in this release
   * - Bank fence with all MSHRs busy and a 20-cycle L2
     - within 3,000 cycles
     - not measured in this release

The measured figures are reported in the README with the run that produced
them.
