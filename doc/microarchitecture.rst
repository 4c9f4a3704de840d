Microarchitecture
=================

This document describes how the units of Sawfish-LSU connect inside the top
level (``sfl_lsu``). The ports seen by the core, the walker and the L2 are
specified in the interface specification. Every type named here is declared
in ``sfl_pkg``. A unit owns the pipeline register that holds its own result, so
the top contains instances and wires only.

Cycle names
-----------

An address operation accepted on an issue port in cycle *t* is in E1 in cycle
*t*, E2 in *t+1*, E3 in *t+2* and E4 in *t+3*. The load writeback register is
loaded at the end of E4 and its output is valid in *t+4*.

.. list-table:: Pipeline registers
   :header-rows: 1

   * - register
     - owner
     - loaded at the end of
     - content
   * - ``pipe_e2``
     - ``sfl_agu``
     - E1
     - ``pipe_e2_t`` for the two load pipes and the store pipe (index 2)
   * - ``pipe_e3``
     - ``sfl_dtlb``
     - E2
     - ``pipe_e3_t``: the E2 payload plus physical address and translation result
   * - E4 registers
     - ``sfl_dcache``, ``sfl_sq``, ``sfl_sb``
     - E3
     - hit way and macro selection; forwarding results ``fwd_result_t``
   * - writeback
     - ``sfl_dcache``
     - E4
     - ``ld_wb_o`` to the core

Every stage drops an operation whose ROB index is covered by a kill in the
cycle the kill is presented. A kill covers ROB index *r* when *r* is younger
than ``kill_i.rob``, or equal to it with ``kill_i.inclusive`` set. Results
that appear on the core ports in the kill cycle itself may still name a killed
operation, and the core ignores them. From the next cycle on, no result names a
killed operation.

Wake rule
---------

Loads that cannot complete report a wait reason in E4 and sleep in the LQ
until a matching event. To avoid lost wake-ups, every event is presented in the
first cycle in which the E3 search sees the new state. A producer whose state
changes at the end of cycle *k* therefore presents the event in cycle *k+1*. A
load whose E3 search ran in cycle *k* reports its wait in *k+1*, the same cycle
as the event, and the LQ treats a wait and its event in one cycle as already
woken.

.. list-table:: Wake events
   :header-rows: 1

   * - event
     - producer
     - presented in the cycle after
     - wakes loads waiting on
   * - ``sq_data_evt``
     - ``sfl_sq``
     - store data written into the entry
     - ``LD_WAIT_SQ_DATA`` with the same ``sq_ptr``
   * - ``sq_addr_evt``
     - ``sfl_sq``
     - address of a half written into the entry
     - predicted dependence on that store
   * - ``sq_drain_evt``
     - ``sfl_sq``
     - the entry left the SQ (moved to the SB, or a fence or CBO retired)
     - ``LD_WAIT_SQ_DRAIN`` with the same ``sq_ptr``
   * - ``sb_release_evt``
     - ``sfl_sb``
     - the entry stopped being visible to forwarding searches
     - ``LD_WAIT_SB_DRAIN`` with the same ``sb_idx``
   * - ``fill_done``
     - ``sfl_mshr``
     - the installed state became visible to E3 tag compares
     - ``LD_WAIT_FILL`` with the same ``mshr_id``
   * - ``mshr_free``
     - ``sfl_mshr``
     - an MSHR or a writeback tracker entry was freed
     - ``LD_WAIT_MSHR_FREE``
   * - ``walk_done``
     - ``sfl_dtlb``
     - a walk ended (fill written or dropped, or D update released), two
       cycles after the last part could join it
     - ``LD_WAIT_WALK`` with the same ``walk_id``
   * - ``sq_order_block``
     - ``sfl_sq``
     - level, not an event: the oldest SQ entry that holds younger loads
     - ``LD_WAIT_ORDER`` once the entry no longer holds the load

An MSHR stays allocated, and accepts merges, in the cycle in which it presents
``fill_done``. A load whose tag compare ran before the install was visible can
therefore still merge, and sees ``fill_done`` in the same cycle.

Dispatch
--------

``sfl_agu`` drives ``dispatch_ready_o`` from registered values only: the
active limits and the occupancy counts ``lq_count`` and ``sq_count``, which the
queues update at the end of every cycle. The count is
min(3, LQ limit minus LQ count, SQ limit minus SQ count), saturating at zero,
because any slot may need one entry of each queue. It is zero while
``dispatch_stop`` is asserted, in a kill cycle and in the cycle after it, and
during and one cycle after reset. Slot *i* is accepted when it is valid and
*i* is below the count. Accepted slots appear on ``disp_valid``/``disp_uop`` in
the same cycle, and the LQ, SQ and predictor write their entries at the end of
it.

.. list-table:: Queue slots by micro-op type
   :header-rows: 1

   * - type
     - LQ entry
     - SQ entry
     - address issued on
   * - ``MOP_LOAD``, ``MOP_PREFETCH``
     - own
     - none (``sq_ptr`` is the SQ tail)
     - a load pipe
   * - ``MOP_STORE``, ``MOP_CBO``
     - none (``lq_ptr`` is the LQ tail)
     - own
     - the store pipe
   * - ``MOP_AMO``, ``MOP_LR``, ``MOP_SC``
     - own
     - own
     - a load pipe
   * - ``MOP_FENCE``, ``MOP_FENCE_TSO``
     - none
     - own
     - none

The core allocates slots in order, and each queue asserts that an allocated
pointer equals its tail. An entry is older than a load when its SQ position is
older than the load's ``sq_ptr``. A load is younger than a store when its LQ
position is not older than the store's ``lq_ptr``.

E1: address generation
----------------------

A pipe takes its replay input (``lq_replay`` for a load pipe, ``sq_replay``
for the store pipe) in preference to the issue port, and the issue ready of
that pipe is low in any cycle with a replay. Replay inputs are registered in
their queue. ``pipe_replay_t.va`` is always the original virtual address of the
access, and ``half`` selects the part to run.

``sfl_agu`` reads the queue entry through the info port (``lq_info_idx``
returns ``lq_info`` combinationally; likewise ``sq_info``), adds base and
sign-extended immediate, and splits any access that crosses an 8-byte
boundary. Part 0 covers the bytes from the address to the end of its 8-byte
word, part 1 the rest from the start of the next word. A new issue always runs
part 0, and the owning queue replays part 1. ``pipe_e2_t.mask`` holds the bytes
of the part within its 8-byte word and ``va`` the address of the part. AMO, LR
and SC are never split: a misaligned one gets a misaligned fault (LR as a load,
AMO and SC as a store). A replay with ``bus_error`` set gets a load access
fault. ``tag_rd_index`` is VA[11:6] of the part and goes to the load pipe's
own tag copy.

E2: translation and checks
--------------------------

``sfl_dtlb`` translates the three pipes and registers ``pipe_e3``. It performs
the canonical-address check, because it knows the translation mode. It checks
PMA and PMP and combines faults with the priority misaligned, page fault,
access fault. A DTLB miss sets ``tlb_miss`` and ``walk_id``, and the queue
replays the part after ``walk_done``. ``cacheable`` is cleared for a region
without the cacheable attribute, which raises an access fault because the L2
port carries only line transfers. ``pipe_e2`` carries ``cbo_op`` from the SQ
info port, so the DTLB can check CBO.CLEAN, CBO.FLUSH and CBO.INVAL for load
or store permission and CBO.ZERO as a store.

.. list-table:: DTLB sub-modules
   :header-rows: 1

   * - module
     - contents
   * - ``sfl_dtlb``
     - settings register, E2 checks for the three pipes, PMP and PMA change
       detection, the fill stage, the E3 register
   * - ``sfl_dtlb_array``
     - 48 entries in flops, three search ports, fence and fault-entry
       invalidation, overlap removal at fill, replacement
   * - ``sfl_dtlb_walk``
     - four walk slots, attach in pipe order, the request and fill registers,
       D-update ownership, ``walk_done``
   * - ``sfl_dtlb_phys``, ``sfl_dtlb_pmp``, ``sfl_dtlb_pma``
     - PMP and PMA result of one 4 KiB page, per access kind
   * - ``sfl_dtlb_span``
     - search for a PMP or PMA boundary inside a superpage

The E2 path of a translated part is the 52-bit compare of VPN and ASID against
every entry, the one-hot AND-OR select of the matching entry, the page
permission check on the selected R, W, X and U bits, and the walk-ID choice on
a miss. Every setting on this path (satp mode, ASID, privilege, SUM, MXR, PMP
and PMA) comes from the DTLB's own settings register, so no input port feeds
the CAM or the walk table. The PMP and PMA result is read from the entry as
five bits, one per access kind (load, LR, store, SC, AMO), so no physical
compare follows the CAM. An untranslated part runs the PMP and PMA check on
its VA in parallel with the CAM, which it does not use. Every entry matches at
its lookup size, and a fill removes every entry that overlaps the new one, so
at most one entry matches and the select needs no priority.

Replacement takes the first invalid entry, and otherwise the first entry not
used since the last sweep. A used bit is set by every hit and every fill, and
all bits are cleared when every valid entry has one.

A fill is registered when it arrives and written one cycle later. In that
cycle the fill stage forms the accessed 4 KiB page from the leaf PPN and the
request VPN, computes its PMP and PMA result for an S-mode access (PMP treats
S and U alike), and searches every PMP entry and PMA region for a boundary
inside the leaf. A TOR bound splits the leaf when it falls strictly inside it.
A NAPOT, NA4 or PMA region splits it when it is smaller than the leaf and lies
inside it. The search is conservative: a region that is shadowed by a
higher-priority one still splits. A split leaf is written as its accessed
piece, with lookup size 4 KiB and leaf size kept for SFENCE.VMA.

A walk slot is busy from allocation until the cycle in which its fill stage
runs or its owner is killed. That cycle closes the slot, and ``walk_done`` for
it is presented two cycles later, chosen round robin among closed slots. Parts
may join a slot up to and including its closing cycle, because the fill is not
visible to lookups before the next cycle. A load reports its wait in E4 and a
store in E3, so the two-cycle delay lets every part that joined reach its
queue before the event. A slot freed at close can be taken again at once. A
late ``walk_done`` of its previous walk then wakes the new walk's parts early,
and they simply miss again.

A D update is a slot with the dirty kind and an owner ROB index, the oldest
part waiting on it. Its request is loaded into the request register only in a
cycle in which the owner equals ``rob_head_i`` and no kill is presented. A
part that finds every slot busy releases an unsent D update owned by a younger
op. Without this, four D updates for young stores could hold every slot while
an older miss waited behind them. The releasing part takes the slot over in
the same cycle, as if it were free, and ``walk_done`` for the slot is
presented two cycles later, so the parts that waited on the update execute
again and ask for D anew. The slot is never freed by a release, because a
younger waiter that executes again on an earlier pipe in the same cycle as the
releasing part would take a free slot first, and the two would trade it
forever. Each pipe picks the slot to release from the table as the earlier
pipes left it, so it can release a D update that an earlier pipe took in the
same cycle for a younger op, or one that an earlier pipe joined or took over
for an op younger than its own part. The later pipe's part then owns the slot,
and the earlier part is woken by the ``walk_done`` of the release. A D update
that is sent or owned by the head is never released, because the head's
update is loaded as soon as the request register is free. A part that finds
no slot to merge into, take, release or wait on as a plain walk waits on slot
0, whose D update is then sent, owned by the head or held for an op no younger
than the part. A later pipe can only hand a slot to an older op, so no part
waits on a slot held for a younger op. The assertion
``a_wait_not_on_younger_update`` checks this against the table as the last
pipe leaves it. The request register loads at most one slot a cycle, lowest
index first, and holds it until accepted. No request is loaded while
``sfence_valid_i`` is high.

The settings register takes the translation, PMP and PMA inputs at every
edge, and a change flag is registered from the compare of the PMP and PMA
inputs with their copy. In the cycle in which the flag is set, the changed
values are in use, every lookup misses, the array is cleared at the end of the
cycle and a fill written in it is dropped.

The walk table attaches the three pipes in pipe order, but only one-bit flags
pass from one pipe to the next. The VPN, ASID and mode of every busy slot are
compared with each pipe's page, and the ROB index of every slot owner with
each pipe's, in parallel at the start of the cycle. The pipes are also
compared with each other, and a slot that an earlier pipe takes in the cycle
gets its match and age flags from those compares. Each pipe passes on the
flags that the later pipes pick from, one select away from its own claim: the
free and plain flags of every slot, and a merge flag and a release flag per
slot for each later pipe. A slot that a pipe takes can be merged by a later
pipe on the same page with the same D need, and a slot that it claims can be
released by a later pipe when its own part needs D and is younger than the
later pipe's part. Each choice (merge, free, release, plain) is a
lowest-index pick (``sfl_bit_pick``) over four slots, and the choices are
combined with flat AND-OR terms.

The SQ and SB start their page-offset match on ``pipe_e2`` in E2.

E3: tags, arbitration and forwarding
------------------------------------

``sfl_dcache`` compares the tags of both candidate sets, chosen by PA[12], with
their valid bits and finds the hit way. The valid bits of both sets of the tag
row are read from the MESI state flops in E2 and registered, with the install
and coherence update of that cycle applied, so E3 selects them by PA[12]
instead of through the 128-set multiplexer. This register adds no cycle to
the load. It takes the set multiplexer off the path from the E3 register
through the tag compare and the macro arbitration to ``drain_accept`` and the
store buffer. Drain writes are not applied, because they only turn E into M.
The cache keeps no dirty bits,
because a line is dirty when it is in M. A way whose state is I never hits, so
the tag that an MSHR writes at allocation is never matched before the
install. It then arbitrates the data macros.

The data macros form ``NUM_WAYS`` groups of four banks, each macro one 8-byte
word wide. A line is held in two groups as the table shows, so the lines of
one way spread over eight macros and ways 0 and 1 share none.

.. list-table:: Data macro of a word
   :header-rows: 1

   * - word of the line
     - bank
     - group
     - row
   * - 0 to 3
     - PA[4:3]
     - way
     - {set, 0}
   * - 4 to 7
     - PA[4:3]
     - (way + ``NUM_WAYS`` - ``NUM_WAYS``/2) mod ``NUM_WAYS``
     - {set, 1}

A fill beat and a coherence row read each take one whole group, and a line
takes two, so the rows of a group belong to two ways. Every requester names
its macro from the way and PA[5] (``group_of`` in ``sfl_dcache_data``), and the
load pipe selects the read word in E4 the same way. At 4 and 8 ways
``group_of`` forms the upper group as way XOR ``NUM_WAYS``/2, because an
adder there would lie on the drain accept path. At 5 to 7 ways it subtracts
``NUM_WAYS``/2 from a way at or above ``NUM_WAYS``/2 and adds
``NUM_WAYS`` - ``NUM_WAYS``/2 to any other. The one-hot forms (``groups_of``,
and ``e4_group`` in the load pipe, which has the same slices) turn the way
vector by the same step, and ``a_group_forms_agree`` checks at elaboration
that ``groups_of`` and ``group_of`` name the same group for every way.

A coherence read waits for a fill beat or a write under way in its own way
and also for one on the macro group of the row it reads, and a drain word
that has not begun to write keeps off both as well. Every such wait is taken
on the group of one row, so it holds at 5 and 7 ways too, where the two rows
of a line share their groups with different ways.

.. list-table:: Data macro priority, highest first
   :header-rows: 1

   * - requester
     - loser
   * - fill beat
     - waits never; others on the same macro lose
   * - word or merge write of the partly written SB entry (write under way)
     - its ``drain_accept`` bit low, only against a fill beat
   * - coherence port read (snoop, eviction, flush)
     - stalls at the coherence port
   * - SB drain word or merge write, when urgent
     - its ``drain_accept`` bit low
   * - load, older first
     - ``LD_REPLAY``
   * - SB drain word or merge write, otherwise
     - its ``drain_accept`` bit low

Two loads to the same macro and row share the read. The E3 tag compare gives
each load's bank and way in the cycle of its macro read, so an SB word is
written only into a macro that no load reads in that cycle. The drain is urgent
(``drain_write_t.urgent``) when the SB holds 12 or more entries, when all its
offered words have been refused for four cycles in a row, when dispatch is
stopped for an apply, the flush engine is running or the SQ head waits for the
SB, and (``drain_hold`` in ``sfl_dcache``) from the cycle a coherence lookup
finds the set of the SB's busy line until that entry is finished. The SQ and the SB finish
their searches (``fwd_result_t``, registered into E4). A miss becomes a
request to the MSHRs in E4.

E4: data and outcome
--------------------

``sfl_dcache`` sends the miss request on ``miss_req`` and gets the answer on
``miss_rsp`` combinationally in the same cycle. The request does not look at
the kill of its own cycle, because the answer reaches the LQ in that cycle and
``kill_i`` arrives late. The line of a load killed in E4 is therefore fetched
as for a load killed one cycle later, while its ``ld_result`` is still
dropped. The data cache picks the outcome in this order: fault
(``LD_FAULT``, written back with the fault), walk (``LD_WAIT_WALK``),
ordering (``LD_WAIT_ORDER`` when ``order_wait`` is set), SQ search
(``LD_WAIT_SQ_DATA``, ``LD_WAIT_SQ_DRAIN``, or forwarded data), SB search
(``LD_WAIT_SB_DRAIN`` or forwarded data), macro conflict (``LD_REPLAY``),
miss (``LD_WAIT_FILL`` with the MSHR, or ``LD_WAIT_MSHR_FREE``), hit
(``LD_DONE``). A prefetch always reports ``LD_DONE``, writes back zero and never
faults; its miss allocates an MSHR only while two are free under the active
limit. The LQ presents the entry's ``prefetch_write`` bit for the
op in E3 of each load pipe, and the miss of a PREFETCH.W is sent as
``MISS_PREFETCH_WRITE``, which allocates a ReadUnique.

``ld_result.forwarded`` is set only when every byte of the part came from the
SQ store at ``fwd_sq_ptr``. It is clear for SB forwarding and for cache data,
because every SB store is older than every store still in the SQ. AMO, LR and
SC report ``LD_FAULT``, ``LD_WAIT_WALK`` or ``LD_DONE`` on ``ld_result`` but
are never written back on ``ld_wb``, because ``sfl_amo`` reports their results
and faults.

For part 0 of a split load, ``LD_DONE`` carries the 8-byte word in
``ld_result.data`` (bytes at their word positions) and nothing is written
back. The LQ keeps it and returns it on ``split_data`` when part 1 is in E3.
Part 1 merges both words, aligns and extends the value and writes it back.
``tval`` is the virtual address of the faulting part.

Load queue
----------

Each entry keeps, per part: the physical address and mask, the performed bit,
the wait reason with its tag, and the SQ position of the store it forwarded
from. The LQ selects up to two entries a cycle that are ready to replay,
oldest first, one per load pipe, and registers them on ``lq_replay``. It frees
entries older than ``retire_ptr_i``.

The LQ compares every store address (store pipe in E3, and AMO and SC
addresses from the load pipes in E3) with younger loads that have performed or
that are in E2 to E4 of a load pipe. A load part that took all its bytes from a
store younger than the incoming store is excluded. The oldest match is held on
``violation_valid_o``/``violation_rob_o`` until a kill covers it, and an older
match replaces it. The match also drives ``mdp_train_*``.

The CAM results are registered as one bit per entry (and one per load pipe
for loads in E4) at the end of the store's E3 cycle. In the next cycle the
oldest-first pick over the age matrix runs on these flops, the winner is
compared with the held violation, and the oldest of them drives
``violation_*`` directly and is registered as the new held violation, unless
the kill of that cycle covers it. The training pick runs on its own register
of store-pipe hits in the same cycle and drives ``mdp_train_*`` directly. Both
outputs therefore appear in the cycle after the store's E3, the cycle of its
``st_done``, while no CAM feeds a pick in the same cycle.

``line_lost`` events (snoop invalidation, a SnpToShared that downgrades E or
M, and eviction) mark performed load
parts of the line, and loads in E2 to E4 (E2 matches on VA[11:6]). In TSO a
marked load is replayed when some older load has not performed. In RVWMO it is
replayed when an older load to the same line has not performed, or an older
load has no address yet. A load that retires in the cycle of the event is not
replayed. An AMO, LR or SC entry counts as not performed until the atomics
unit frees its SQ entry, because its own ``LD_DONE`` only reports the address.
That is the cycle of its ``amo_done``, one cycle before the SQ's drain event,
and the LQ takes it on ``amo_free``. The line-lost candidates are registered
before the pick, so a snoop in the ``amo_done`` cycle would otherwise name a
younger load in the next cycle, which the core may already be retiring.

A violation found for a load that reports ``LD_DONE`` in E4 is registered in
that cycle, so it reaches ``violation_valid_o`` in the cycle in which the
load's writeback reaches the core. The core never retires a load in a cycle in
which the violation output names it, and the LQ never names a retired load.

``order_wait`` in ``lq_info`` is set while ``sq_order_block`` names an SQ entry
older than the load, or while the store that the predictor named for it has
neither presented ``sq_addr_evt`` nor left the SQ. The prediction arrives on
``mdp_dep`` in the cycle after dispatch, addressed by LQ index, and the info
port already reports it in that cycle, so a load issued then is held too. A
wait on store data or on a drain also ends once the SQ head, which the LQ
follows from ``sq_drain_evt``, has passed the store, because the SQ presents
that event for every entry in program order and a store leaves only after its
data has arrived.

Dependence predictor
--------------------

``sfl_mdp`` looks up each dispatch group in two cycles. In the dispatch cycle
(D0) every slot reads its SSIT row from its own copy of the table and samples
the entry's valid bit. In D1 it selects the 6-bit set number from the row,
reads the LFST, applies the stores of earlier slots of the same group, and
drives ``mdp_dep`` for the loads. The stores of the group are written to the
LFST at the end of D1, unless a kill covers them.

.. list-table:: Predictor storage
   :header-rows: 1

   * - structure
     - implementation
   * - SSIT set numbers
     - three copies of a 128 x 48 ``sfl_rf_1r1w`` (eight entries a row), one
       read port per dispatch slot; every write goes to all three
   * - SSIT valid bits
     - 1,024 flops, so a periodic clear or the disable bit empties the table
       in one cycle
   * - LFST
     - 64 flop entries of valid, SQ position and ROB index; the ROB index lets
       a kill find the killed stores

An LFST entry is dropped in the cycle of ``sq_addr_evt`` or ``sq_drain_evt``
for its SQ position, or of a kill that covers its ROB index. A D1 lookup that
meets such an event in the same cycle gives no dependence.

Training is a read-modify-write of two entries and runs one at a time. The
LQ registers the training pulse in E4 of the store, and the SQ returns the
store's PC for the registered SQ index in the same cycle. The predictor then
reads the load's row on copy 1 and the store's row on copy 2 in the first
cycle in which dispatch slot 1 is idle (slot 2 is then idle too). After three
cycles of waiting it takes those two ports anyway, and the slots' micro-ops in
that cycle are not looked up. The next cycle merges the two entries and writes
the load's entry, together with the store's entry when it shares the row, with
the macro's write mask. A store entry in another row is written in the cycle
after. A macro read of a row in the cycle of its write returns the old row,
and the valid bit is sampled in the same cycle, so a lookup sees either both
old values or both new ones. A periodic clear or the disable bit drops a
training in progress.

Store queue
-----------

The SQ writes the address of each part from the store pipe in E3 and replays
part 1 of a split store, and any part after its walk, on ``sq_replay``. It
reports each store on ``st_done`` once every part has an address, or at its
first fault. It takes data from the store-data port in any cycle after reset,
and up to two commits a cycle.

``sq_drain_evt`` is presented for every entry that leaves the SQ, whatever its
type, because the LQ tracks the SQ head from these events.

Committed entries move to the SB in order, one part a cycle, on ``sb_write``
(``pa`` is the 8-byte word address of the part, ``mask`` and ``data`` are in
word lanes). A FENCE or FENCE.TSO moves as an ``epoch_close`` entry with an
empty mask. A split store, AMO, SC or CBO.ZERO never forwards, and a load
whose youngest overlapping older store is one of them gets
``FWD_WAIT_DRAIN``. So does any overlap when the load's
``fwd_disable`` is set. CBO.CLEAN, CBO.FLUSH and CBO.INVAL carry no data and
are left out of the search, because a younger load of their line may read it
before or after them.

The hand-off and ``amo_head`` are presented from flops. The SQ keeps a copy
of the head entry with the fields that ``sb_write`` and ``amo_head`` carry.
The copy takes every write to the head slot in the cycle of the write
(allocation, store and load pipe addresses, store data). The entry after the
head is read in every cycle through a registered one-hot select, with the
writes of that cycle applied, and it becomes the copy when the head moves, so
the head can move on in every cycle. The writes are matched against slot numbers
taken from the head pointer, so only the one-hot selects are held in flops. ``sb_write_valid`` therefore comes from flops,
and the pop depends only on it, on ``sb_write_ready`` and on
``amo_head_done``. CBO.CLEAN, CBO.FLUSH and CBO.INVAL are marked in their
entry at allocation, and the mark leaves them out of the search and closes the
epoch at the hand-off.

``sq_order_block`` names the oldest FENCE, FENCE.TSO, LR, AMO with aq (every
AMO in TSO) or SC with aq that has not completed. A fence completes when it has
committed, reached the head and every older store has drained from the SB.

.. list-table:: Store queue modules
   :header-rows: 1

   * - module
     - contents
   * - ``sfl_sq``
     - entries, pointers, allocation, store pipe and atomic addresses, store
       data, events
   * - ``sfl_sq_pick``
     - oldest-first picks of the killed suffix, the replay, the address event
       and the oldest entry that holds younger loads
   * - ``sfl_sq_head``
     - head copy, ``sb_write`` and ``amo_head``
   * - ``sfl_sq_fwd``
     - forwarding search, one per load pipe

Store buffer
------------

Entries are allocated at the tail in order and may finish in any order. Each
entry keeps a line, a byte mask, its data, the way, its ownership state, its
epoch and the words already written (``sent``). An entry allocated while older
entries of its line are live records them in a wait vector and is not offered
until they are finished, and a store combines only into the youngest entry of
its line. The head moves in each cycle to the entry that was the oldest live
one in the cycle before, so it can rest for one cycle on a slot that has just
finished. A slot freed out of order is reused once the head has passed it, and
the occupancy that backpressures the SQ counts those slots.

A write from the SQ is taken into a staging register and enters the entries
in the next cycle, where it combines or allocates as described above.
``sb_write_ready`` is a register. It is set when the slots in use, the staged
write and the write accepted in the current cycle leave at least one slot
free, so a staged write always finds room and stays exactly one cycle. The
combining match, and the MSHR answer that can drop an entry in the same
cycle, therefore come in the cycle after the hand-off and never reach the SQ.
A staged store is part of the buffer for every other rule:

.. list-table:: Store in the staging register
   :header-rows: 1

   * - user
     - what it sees
   * - load in E2 in the hand-off cycle
     - a match on the incoming write, kept for E3
   * - load in E3 while the store is staged
     - the staged bytes over the entry they join, or alone when they take a
       new entry; ``sb_idx`` is that entry, so a partial overlap waits for it
   * - ``sb_empty`` (fences, AMO, LR, SC, mode change)
     - low
   * - epochs
     - a staged fence or line operation closes the epoch as it enters
   * - ownership, drain, snoops, ``busy_line``
     - nothing until the store is in its entry, one cycle after the hand-off

An entry asks for ownership with ``COH_OWN_CHECK`` as soon as it is allocated.
On ``M`` or ``E`` it is owned and keeps the way. Otherwise it sends
``MISS_OWN`` (``have_shared`` and ``way`` set for a line in S) and checks again
after the MSHR's ``fill_done``. A ``line_lost`` event clears the owned bit of
every entry of that line, and the entries keep their ``sent`` words. A lost
entry asks again at the drain point, which is
the oldest live entry and the slots up to three behind the head under TSO,
and the oldest epoch under RVWMO. Asking only at the oldest entry cost one L2
round trip per entry under TSO once snoops took lines from waiting entries,
and a mode switch then waited thousands of cycles for the drain. The next
ownership check and the next ``MISS_OWN`` are picked, oldest first, one cycle
before they are presented, and the pick leaves out the request being
presented, so checks still go back to back. A ``MISS_OWN`` whose entry leaves
``OWN_MISS`` before it is taken is withdrawn.

The drain offer is chosen one cycle before it is presented to the data
arrays, and it is chosen as if every word presented in the choosing cycle were
written. It is therefore presented only when every word of the previous offer
was accepted. After a refusal the refused words are presented again, and the
banks they leave free take the chosen words of their first entry when the
chosen offer continues that entry. After a second refusal in a row the cycle
is left empty, so that the next offer is chosen from the real state and an
offer that can never be taken is not repeated. The cycle is not left empty
when the first entry of the refused words has begun to write. The data cache
refuses the words of such an entry only for fill beats and held merges, so
they are presented again in every cycle until they are taken, and the write
keeps its bound. An entry that has begun to write is presented in every
cycle as the lowest rank until it finishes. The chosen offer continues it at
rank 0, so only that rank is presented when the refused words leave the
entry out, which happens when a store joined it in the choosing cycle,
every presented word of it was taken and a later rank was refused. Only
rank 0 is presented, too, when a later entry of the chosen offer has lost
its line, and a repeated offer of the entry's refused words drops its later
ranks for the same reason. The dropped ranks are chosen again from the
entries. ``a_partial_leads`` checks the rule in every cycle. Otherwise an
offer is dropped whole when one of its entries is no longer owned, so that
under TSO a later entry never goes ahead of it. The data and byte masks are
read from the entries when the offer is presented, so a store that joined an
entry in the choosing cycle is written too. That store clears the ``last`` mark of its entry in the offer
when it wrote a word that is not in the offer, because that word is still to
be written. A store that wrote only presented words leaves the mark, so the
data cache sees the entry finish in the same cycle as the SB.

The SB ranks up to four entries (``rank`` 0 to 3). The one partly written
entry, if any, is rank 0. Under TSO the ranks are consecutive slots from the
oldest live entry, and the chain stops at the first slot that is not owned.
Under RVWMO they are the owned entries of the oldest epoch, oldest first. Each
bank gets the lowest pending word of the first ranked entry that has one
there, and a later entry is offered only when every entry before it fits
whole into the offer (``last``). Under RVWMO a later entry must also fit whole
itself, because the data cache takes it whole or not at all. The data cache
accepts a rank in the cycle it is presented, and under TSO only when every
word of the ranks before it is accepted and those entries are finished, so at
most one entry is ever partly written. That entry's line, or else the line of
the rank 0 entry while it is presented, is ``busy_line``, which the coherence
port uses to retry snoops and evictions. The words of the lowest presented
rank that have a partial byte mask are read into the merge stage together,
one per bank, and each is written back once its macro is free. New partial
words enter the stage only in a cycle in which every held merge is written,
so the stage always holds words of one entry, and an entry of partial words
writes in two offers, one per row. An entry presented in a cycle takes no
more stores in that cycle.

The SB raises ``urgent`` from a register when 12 or more entries were live
in the cycle or allocated in it, or after four offers in a row were refused
whole, and directly while ``drain_wait`` is high. The count does not subtract
the entries that finish in the cycle, because they finish on the data cache's
accept, which arrives late in the cycle and would otherwise run through the
population count. An entry therefore counts for one cycle after it finishes.
The refusal limit applies the accept as its last term.

Finished entries queue their ``sb_release_evt`` events,
which leave one a cycle from the cycle after the entry finished. A CBO.CLEAN,
CBO.FLUSH or CBO.INVAL entry is allocated with an empty byte mask, so no load
forwards from it. It is presented on ``cbo_valid`` and ``cbo`` when the head
rests on it, is held, and is freed in the cycle of ``cbo_done``.

.. list-table:: Store buffer outputs to other units
   :header-rows: 1

   * - output
     - driven from
   * - ``drain`` (line, way, word, rank, valid)
     - offer register, cleared when the offer is not presented
   * - ``drain`` (data, mask, last)
     - entry registers, selected by the offer register
   * - ``drain.urgent``
     - register, or ``drain_wait``
   * - SB client of ``coh_req``, ``own_miss_req``
     - request registers
   * - ``sb_release_evt``, ``sb_empty``
     - registers
   * - ``busy_line``
     - partly written entry, or the offer register
   * - ``sb_write_ready``
     - register, from the slots in use a cycle ahead

.. list-table:: Store buffer modules
   :header-rows: 1

   * - module
     - contents
   * - ``sfl_sb``
     - entries, pointers, ownership state, epochs, urgency, release events,
       ``busy_line``
   * - ``sfl_sb_stage``
     - staging register, ``sb_write_ready`` and the combining match
   * - ``sfl_sb_own``
     - ownership checks and ``MISS_OWN`` requests
   * - ``sfl_sb_drain``
     - drain offer, its presentation and the refused words
   * - ``sfl_sb_fwd``
     - forwarding search, one per load pipe

Data cache and coherence port
-----------------------------

The coherence port takes ``coh_req_t`` requests from its clients in the
priority snoop, victim, SB, flush, AMO, and answers on ``coh_rsp`` with the
client's code. It uses the third tag copy. A request is looked up in the cycle
after it is accepted, and a line that returns data then spends two cycles in
the read stage, one row of four words a cycle, and is answered two cycles
after its last row. A request that reads no data is answered in the cycle
after its lookup. Ownership checks and lookups are accepted back to back. A
flush request is also accepted in the first read cycle of an earlier line, so
its lookup overlaps the second row, except while ``amo_lock`` is high. If it
then needs the read stage while the earlier line still holds it, it gets
``retry``. Only the flush client's
answers can therefore come out of request order, and the answers of every
other client stay in order.

.. list-table:: Coherence operations
   :header-rows: 1

   * - operation
     - action
   * - ``COH_SNOOP_SHARED``
     - M or E becomes S; data returned from M
   * - ``COH_SNOOP_INVALID``
     - any state becomes I; data returned from M or E; ``line_lost``
   * - ``COH_OWN_CHECK``
     - state and way only
   * - ``COH_EVICT``
     - the line (by address, or by set and way) is read if M, invalidated and
       reported on ``line_lost``; with ``new_tag_valid`` the new tag is written
       to all three tag copies in the cycle after the lookup
   * - ``COH_LOOKUP``
     - state and way only
   * - ``COH_ATOMIC``
     - state and way; the line is read and returned when it is E or M

``coh_rsp`` reports the state as found before the operation, with the dirty
bit set when that state is M, and ``released`` when a ``COH_EVICT`` from any
client dropped a valid line, so that the MSHRs send its WriteBack or Evict.
Data is returned when that state is M and the operation is a snoop or
``COH_EVICT``, and when it is E and the operation is
``COH_SNOOP_INVALID``. A snoop or ``COH_EVICT`` on a
present line gets ``retry`` when the line is the SB's busy line, the AMO
unit's busy line (except for the AMO client itself), or a partial drain word
still waiting for its merge write. A snoop with ``forced`` set gets
``retry`` only for a word write under way: the SB busy line while the data
cache sees the entry's offer open (``sb_open``), the AMO busy line while
``amo_lock`` is high, and the merge write. A ``COH_EVICT`` by way from the
flush client also gets ``retry`` while a live MSHR targets that set and way,
or while an MSHR of that set waits for the answer of its ownership lookup,
because the MSHR records its way only from that answer. The client presents
the request again. A SnpToShared that downgrades E or M is
reported on ``line_lost``, so every SB entry of the line gives up ownership.
The data cache does not look up the line state of a drain word, because the
state multiplexer of 128 sets is too slow for the accept of the same cycle.
The SB offers only entries that own their line, and the one cycle in which it
can still offer a lost line is the cycle of the ``line_lost`` report. In that
cycle every drain word of the reported set is refused, except a word of the
write under way (see below) when the reported line is another one.
``a_accept_owned_line`` in ``sfl_dcache`` checks that every accepted word is
in a line held in E or M.

A lookup that takes a line never meets a drain word of that line. The table
shows a SnpToInvalid of an M line X in way ``w`` whose lookup is in cycle L.
The same timing holds for a SnpToShared, a forced snoop, a victim or CBO
``COH_EVICT`` and a way flush, in both memory models, because all of them
take the line through the one lookup stage.

.. list-table:: Drain words around a lookup that takes line X
   :header-rows: 1

   * - cycle
     - coherence port
     - drain word of X
   * - L-1 or earlier
     - request accepted
     - a full word is written into its macro at the end of the cycle. A
       partial word is read into the merge stage, and ``merge_line`` then
       makes the lookup of X retry until the merge write is done
   * - L
     - lookup; state of X becomes I at the end of the cycle
     - refused, because the lookup set blocks every drain word of the set
       other than those of the write under way, which is never X
   * - L+1
     - ``line_lost`` for X; first row read when X returns data
     - refused, because the set of the ``line_lost`` report blocks every
       drain word of the set. The SB still presents the word, since its
       entry lost ownership only at the end of this cycle
   * - L+2
     - second row read
     - not presented, because the entry is no longer owned
   * - later
     - data answered at L+4
     - presented again only after the entry owns X again

The read stage therefore sees every word accepted before L. The checks
``a_no_accept_in_lookup`` and ``a_no_accept_of_lost_line`` in ``sfl_dcache``
and ``a_no_loss_at_accept`` in ``sfl_sb`` hold the rule, and
``a_no_loss_when_partial`` in ``sfl_sb`` holds the busy-line rule that no
entry loses its line after it has begun to write.

A write under way is the SB entry that has written some of its words and not
all (``sb_open_q`` in ``sfl_dcache``), with the merge writes of its partial
words. Its words are the lowest rank of the offer, which is rank 0 of a new
offer, or the first entry of refused words that keep the rank they were
offered with. ``drain_under_way`` marks them from the ranks and a register,
and nothing on the accept path compares their line. Its words and merges take their macros ahead of everything but fill
beats:

.. list-table:: What refuses a drain word
   :header-rows: 1

   * - cause
     - word of the write under way
     - any other drain word
     - AMO or SC word (``amo_wr``)
   * - fill beat in the word's way or on its macro group
     - refused
     - refused
     - never meets it
   * - coherence read of the word's way or macro group
     - accepted; the read waits (``coh_read_go`` low)
     - refused while the read waits or goes
     - refused
   * - held merge on the word's macro
     - refused, and only the entry's own merge can be there
     - refused
     - never meets it
   * - load on the word's macro
     - accepted; the load replays
     - refused unless the drain is urgent
     - accepted; the load replays
   * - coherence lookup in the word's set
     - accepted
     - refused
     - accepted
   * - ``line_lost`` in the word's set
     - accepted, unless it is the open line
     - refused
     - accepted; never its own line
   * - a snoop near the end of its budget (``snoop_stop``)
     - accepted
     - refused, in every set
     - accepted
   * - a wait register on the word's set and way
     - never meets it
     - refused
     - accepted

A lookup never takes the open line, because the SB busy line sends back every
lookup that would change it (``a_open_line_kept`` in ``sfl_dcache_coh``), so
the open entry keeps writing through lookups of its own line too. Partial
words of one entry are never taken in a cycle in which another entry starts or
goes on writing, because their held merge would take a macro from that
entry's next word. Under TSO a later rank is therefore taken only whole when a
rank before it offers a partial word, and under RVWMO a later rank with a
partial word waits for rank 0 to be taken whole (``a_under_way_own_merge`` in
``sfl_dcache_data``). A held merge waits only for a fill beat on its macro
group (``a_merge_waits_for_fill``), and the SB presents the refused words of an
entry that has begun to write in every cycle.
So the open entry has its last words taken within 3 cycles after the later of
its first word and the last fill beat written into any way, and its write ends
2 cycles later at most (``a_write_under_way_ends``).

A coherence read waits for a write under way in its way, so a word of an
entry that has not begun to write keeps off a way that the port reads or waits
to read, and a read never waits for a write that started after it. For the
same reason no entry starts in any set, not only in the snoop's set, while a
snoop's ``snoop_stop`` is valid, which lasts through the port's answer to its
lookup.
The line read of a forced lookup then meets at most the one write that was
under way when the stop began, and that write ends by the cycle in which the
budget is spent plus 5.

The AMO or SC word is offered only under the line lock, after the fill beats
and held merges that came before the lock's hold-off are written. The lock sends back every lookup that would
change its line (``a_amo_line_kept``, ``a_amo_line_not_lost``), so the word
goes through lookups and line losses in its set. Refusing it there would
lengthen the lock by a cycle for every snoop or eviction of the set. Only
the macros can refuse it (``a_amo_word_macro_refusal``), and of them only
the two rows of one line read on its way or macro group. The port takes no
request while a line read is under way, and the flush does not overlap its
lookups while ``amo_lock`` is high (``a_no_overlap_in_lock`` in
``sfl_dcache_coh``), which would otherwise let a way flush refuse the word
in every cycle. A snoop lookup of the locked line in the answer's cycle or
the next keeps such a read off the port, so a lock that sends a snoop back
ends by the third cycle after that lookup. The testbench checks these two
rules and the absence of fill beats beside the word with
``a_atomic_word_refused_twice``, ``a_lock_ends_after_refusal`` and
``a_atomic_word_after_fills`` (``sfl_tb_lock_probe``), because they rest on
the timing of the atomics unit and the MSHRs' hold-off.

``victim_way`` picks, for ``victim_set``, an invalid enabled
way first, then the pseudo-LRU way, among enabled ways that are not in
``victim_exclude`` and do not hold a busy line.

A snoop waits for one SB entry of its line only. When the SB busy line sends a
snoop back, the port notes the line in one of four wait registers, one per
snoop slot, and the data cache follows the partly written entry from the
words it accepts. Once the entry that held the snoop has written its last
word (and its merge write), drain words of that set and way are refused
until a snoop lookup of the line is served or the line leaves the cache, and
the busy line no longer sends that snoop back. A register is freed only by a
served snoop lookup of its line or by the loss of the line, so every valid
register stands for a waiting snoop, and a refused snoop always finds its
line's register or a free one (``a_wait_register_found``). Without this, a
line that the hart writes a few bytes at a time keeps a new entry on the
busy line at every lookup, and the snoop misses its 40-cycle bound
(``replay_list_walk``).

Atomics unit
------------

``sfl_amo`` performs the AMO, LR or SC at the SQ head and the CBO line
operation at the SB head, one at a time, through the coherence port client
``COH_CLIENT_AMO``. The SQ presents its head on ``amo_head`` when the entry is
an AMO, LR or SC that has committed with its address and data, or that has a
fault. ``amo_head_done`` frees the entry in that cycle, and the SQ presents
``sq_drain_evt`` for it in the next, which releases the loads that
``sq_order_block`` held.

.. list-table:: Head hand-off and array write
   :header-rows: 1

   * - signal
     - from
     - content
   * - ``amo_head_valid``, ``amo_head``
     - ``sfl_sq``
     - ``amo_head_t``: type, AMO op, size, commit and fault state, ROB
       index, SQ position, physical and virtual address, rs2
   * - ``amo_head_done``
     - ``sfl_amo``
     - frees the head entry
   * - ``amo_wr``, ``amo_wr_ready``
     - ``sfl_amo``
     - one full doubleword (``drain_word_t`` with every mask bit set); the
       data cache offers it alone and urgent on the drain port of the data
       arrays, and the SB's words wait in that cycle

.. list-table:: Atomic sequence
   :header-rows: 1

   * - step
     - action
   * - start
     - head committed, no fault, ``sb_empty``; an SC without a matching
       reservation finishes at once with 1
   * - read
     - ``COH_ATOMIC`` on the line; an AMO or SC sets the line lock when the
       port takes the request
   * - ownership
     - a line found in S or I sends ``MISS_OWN`` on ``amo_miss`` and looks
       the line up again after ``fill_done``; ``fill_error`` ends the op with
       an access fault
   * - execute
     - ``sfl_amo_alu`` computes the old value and the new doubleword from the
       registered word; LR sets the reservation
   * - write
     - the new doubleword on ``amo_wr``; the lock drops when it is taken
   * - done
     - ``amo_done`` for one cycle and ``amo_head_done``

``busy_line`` names the locked line, or else the reserved line while the
reservation resists snoops, and ``amo_lock`` tells the coherence port that it
is a lock. The lock of an LR runs from the port's acceptance of its
``COH_ATOMIC`` to its execute cycle, and the reservation follows in the next
cycle, so a snoop finds the line held from the LR's lookup on. The coherence
port retries a snoop, eviction or flush of that line, and the data cache keeps its way out of victim selection.
The reservation counts down its 64-cycle window, and it starts an 8-cycle
count when the port answers a snoop of the reserved line with ``retry``.
When either runs out the reserved line leaves ``busy_line``.

The reservation is cleared by ``line_lost`` of its line, by the done cycle of
an SC, by a change of the memory model, and by a kill that covers the LR in
its execute or done cycle. A kill of younger ops leaves it alone. A snoop
that takes the reserved line reaches ``line_lost`` two cycles after the
coherence port accepted it, so the valid bit drops later than the point at
which the interface specification ends the reservation. No SC can succeed in
between. An SC whose ``COH_ATOMIC`` was accepted after the snoop is looked up
behind it and finds the line in S or I. It then misses for ownership and
checks the reservation again after the fill, when the bit is clear. An SC
accepted before the snoop sets the line lock, which makes the snoop's lookup
retry until the SC's write is done.

A CBO.CLEAN sends ``COH_LOOKUP`` and, for a line in M, ``COH_EVICT`` by
address. CBO.FLUSH and CBO.INVAL send ``COH_EVICT`` at once. The eviction is
presented only while the writeback buffer has space, and the coherence port
answers it with ``retry`` while a live MSHR targets the line's way or an
ownership lookup of its set is under way, as for the way flush. The MSHRs send the WriteBack or Evict of a released line as for a victim.
``cbo_done`` pulses after the answer, and the unit ignores ``cbo_valid`` for
one cycle after it.

MSHRs
-----

The MSHRs hold ``victim_set`` and ``victim_exclude`` for two cycles and sample
``victim_way`` and ``victim_found`` in the second, so the data cache may pick
the victim combinationally or register it once. ``victim_exclude`` names the
ways that a live MSHR fills, and also, for 12 cycles after ``fill_done``, the
way of a fill that had loads or an ownership request waiting. The victim
engine keeps the set and way of each such fill in a register of the freed
entry with a count of the cycles left. The way flush does not wait for these.

A miss request merges into a live MSHR of the same line, or allocates one
while fewer than the active limit are in use. Two requests for one line in one
cycle share one MSHR, except the atomics unit's. Free entries go to the SB's
``MISS_OWN`` first, then to load pipes 0 and 1, each group taking the lowest
free entry left. The SB's answer then depends only on its own request and on
MSHR registers, so the load pipes' requests, which come late out of E4, stay
off the path into the SB's combining match. At allocation the MSHR obtains a
victim way, sends ``COH_EVICT`` with the new tag, queues a WriteBack (M) or an
Evict (E or S), and then sends ReadShared, ReadUnique or Upgrade.

The atomics unit's miss is decided apart from the others, so that its answer
does not wait for their grant count. It is refused when the SB or a load pipe
asks for the same line as a new line in the same cycle, and the unit asks
again in the next cycle, when it merges into that MSHR. Otherwise it gets an
MSHR when the free entries under the limit outnumber the group leaders of the
other requesters, whether or not those are granted, and it takes the
highest-numbered free entry, which the others cannot reach in that cycle.

A miss to a line that is still in the tracker (its WriteBack or Evict not yet
acknowledged) is allocated and answered like any other. The entry records
the tracker entry in ``track_wait`` and ``track_idx`` and stays in the victim
phase, offered neither to the victim engine nor to the L2 request channel,
until that acknowledge, after which it goes on as a miss allocated then. The
tracker compare therefore feeds only the new entry's registers. An
acknowledge in the allocation cycle clears the wait as it is written. A
release of the line pushed in the allocation cycle, or later while the entry
is live (the drop of an S copy in a leaving way by the entry's own victim
pass, a way flush or a CBO), sets ``release_wait`` instead, which holds only
the read. Because a tracked line is out of the cache and its refetch waits
for the acknowledge, the tracker never holds one line twice, and the two
waits never meet in one entry (``a_one_release_per_line`` and
``a_waits_apart``). A snoop to the line is answered I without data from the
tracker as before, so the waiting entry adds nothing to the snoop answer
time. Fill beats are written as they arrive, and
the last beat is followed by ``install`` and then ``fill_done``. A read
response with the error flag installs nothing and presents ``fill_done`` with
``fill_error``.

The victim engine and the way flush share the writeback buffer and the
tracker. The flush engine reports ``flush_pending``, the lines it has
presented and not yet seen answered without retry, and the victim engine
evicts only while the free buffer and tracker entries exceed that count.
``release_credit`` is the smaller of the free buffer and tracker entries, less
one kept for a CBO eviction and one more while the victim engine is busy, and
the flush engine presents a new line only while ``flush_pending`` is below it.
The atomics unit starts a CBO eviction only on ``release_space``, which needs
more free entries than ``flush_pending`` plus one for a busy victim engine.
The MSHRs see the CBO eviction on ``cbo_evict_valid`` and count it from its
first presentation until the coherence port answers it. While it is counted,
the victim engine evicts only when one more entry is free, so the two never
take the last entry in the same cycle. A WriteBack or Evict acknowledge
with the error flag frees its tracker entry like any other and queues the
line for ``bus_err``, behind a fill error of the same cycle.

The oldest release is offered to the request channel only while no snoop
slot holds its line and no snoop of its line is accepted in that cycle. The
second condition is needed because the channel presents a release from a
register in the cycle after it is picked. Such a snoop finds the line in the
tracker, is answered I without data, and the release follows its response.
Reads go ahead of a held release.

Each snoop slot counts its age from the snoop's presentation, pausing while
the L2 holds off the snoop response channel, and marks its hold budget spent
once the age plus 6 cycles for every other slot in use reaches 22. A slot
counts as in use from the cycle after its acceptance, so the snoop input
does not reach the budget, the ``forced`` flag or ``snoop_urgent``. The mark
stays until the slot is freed. The request register carries the mark of its
slot as ``forced`` in the cycle the coherence port takes it, so a lookup
taken in cycle 23 of the answer time or later, less the share of the other
snoops, is forced.

While a slot with a spent budget, or one whose budget is spent in the next
cycle, waits in the check or lookup phase, the snoop unit raises
``snoop_urgent``. The coherence port then grants only the snoop client and
the store buffer's ownership checks, which are lookups only. While a slot
with a spent budget waits, the snoop unit picks only slots whose budgets are
spent. Each slot also notes, when it is accepted, the waiting slots whose
budgets are spent in that cycle or, counted with the new slot, in the next
one, and it is not picked until their lookups have been served. The second
group is worked out from the age and slot count registers with one more
slot added, and the bound proofs found the case without it: a snoop
accepted in the last cycle before an older budget ran out took the port
while the older one waited for a write. A
refused snoop is picked again in the cycle its answer returns, so it is
away from the port for two cycles. Without these rules an SC lookup that
reads the line could take the port in those cycles and lock the line ahead
of the forced lookup, which ``snoop_stack_random_mh`` showed as a 40-cycle
answer.

The response hold-off is the register behind ``l2_rsp_ready_o`` in the fill
stage. The snoop unit raises ``response_holdoff`` while a slot in the check
or lookup phase meets the stop flag's rule (budget spent or due within two
cycles, counted with one more slot when a snoop is accepted in that cycle),
and the register closes the channel in the next cycle. It stays open in the
cycle after a first beat (``last`` low) was accepted, so the second beat of
a response is never held. The snoop input reaches the register only through
the accept. A fill beat is written in the cycle after it is accepted, so the
beats accepted before the hold-off are in the arrays by the cycle the budget
is spent. When a snoop accepted in the cycle before spends an older budget,
the hold-off could not count it in time, and one more beat can be written in
the cycle after. ``a_no_fill_after_spent`` and ``a_fill_wait_ends`` in
``sfl_mshr_snoop`` check these cycles, and
``a_rsp_no_holdoff_between_beats`` in ``sfl_mshr`` checks the two beats.
WriteBack acknowledges and grants share the channel and are held off with
the data beats.

The MSHR top also closes the channel while the atomics unit holds its line
lock (``lock_o``, which reaches ``sfl_mshr`` as ``amo_lock_i``), by ORing it
into the fill stage's hold-off input. The lock is a register, so the path
from it to the ready register stays short. A beat accepted in the lock's
first cycle and the second beat of its response are the last to be written,
which keeps the op's line read and word write within the lock's 12 cycles
(``a_lock_bound`` in ``sfl_amo``).

A snoop whose forced lookup is sent back is picked again only once
``writing`` from the coherence port names no word write under way on its
line: the open SB entry (``sb_open``), the held merge, or the locked AMO
line.

The snoop unit reports every waiting slot's line on ``snoop_wait`` and, from
the cycle before its budget is spent through the port's answer to its
lookup (``coh_rsp``), on ``snoop_stop``. The stop flag is a register loaded
a cycle ahead from the
age and slot count as if the age advanced and a snoop were accepted, so it
can rise one cycle early. The data cache refuses every drain word of a set
on ``snoop_stop`` except those of rank 0 while an entry is open, which keeps
new entries from starting after the budget is spent. It compares the set
only, because a line compare would lengthen the drain accept. While a line
on ``snoop_wait`` is the SB's busy line, the drain hold register gives the
drain priority over loads from the next cycle on.

A fill without error that had waiting requesters opens an after-fill hold in
the snoop unit, one per MSHR, and snoops to its line wait while it is open,
each for at most 12 cycles of its own wait and not past its hold budget. The
hold records whether loads and whether an ownership requester (an SB entry or the atomics unit) waited.
The data cache reports the line of every word written into the arrays on
``line_write``, one cycle after the write, and the first such word for the
held line releases the ownership requester. From then on the line is the
SB's busy line, so the coherence port retries the snoop and hurries the
drain. Loads are released when the 12-cycle window ends. The hold closes when
no requester is left, and always at the end of the window. The snoop unit
also watches the coherence answers, and an answer without retry to the
atomics unit for the held line closes the whole hold. From then on the AMO's
line lock or the LR's reservation keeps the line, and a hold that went on
would add its wait to theirs. An LR writes no word, so without this a line
filled for an LR would be held for the whole window on top of the
reservation's 8 cycles. A miss whose ownership check found the line already
in E or M completes without a fill and opens no hold.

Configuration
-------------

The configuration unit samples the shadow set when it sees the apply request
and raises ``dispatch_stop`` from the next cycle. Leaving ways drop out of
``way_enable`` and a lower MSHR limit takes effect at once. The other fields
move when the unit writes the whole active set, in the cycle after every wait
of the apply has been met, and the acknowledge follows in the next cycle.

The flush engine walks the leaving ways set by set and presents one
``COH_EVICT`` by set and way a cycle through a request register. A line that
is answered with ``retry`` goes into a four-entry retry queue and is presented
again ahead of new lines. The answer of a retried line carries its set in the
low bits of ``line`` and its way, because answers can come back out of order.
At most four lines are pending at once. The flush is done when the walk has
passed the last set and no line is pending.

The engine takes no new line into its request register while the atomics unit
presents a request on the coherence port. The port grants the AMO client last,
so without this an SC at the SQ head would wait for the whole flush while the
flush retries its reserved line, and would find the line gone once the window
had closed. A line already in the request register stays there until it is
taken, and the flush resumes when the AMO request has been accepted. The
atomics unit sends one request at a time, so the flush loses at most a few
cycles to each older AMO, LR, SC or CBO line operation.
