Interface specification
=======================

Sawfish-LSU (``sfl_lsu``) is the load-store unit of one hart. It takes memory
micro-ops from the core in program order, executes their address operations out
of order on two load pipes and one store pipe, and returns load values, store
completions and atomic results. It keeps the hart's loads and stores in the
order that the active memory model (RVWMO or RVTSO) requires, and it holds one
coherent 64 KiB L1 data cache behind a three-channel MESI port to the L2.

Every port is synchronous to the rising edge of ``clk_i``. There is one reset,
``rst_ni``, active low. It is asserted asynchronously and released
synchronously, just after a rising edge of ``clk_i``. Types are declared in
the package ``sfl_pkg``. A valid/ready transfer happens in a cycle where both
are high. A payload must stay stable while its valid is high and ready is low,
and valid, once raised, must stay high until the transfer, unless a kill
covers the op (see Commit, retire and kill) or, for store data, the op is an
AMO or SC whose ``amo_done_valid_o`` has been presented (see Atomics and
cache-block operations).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - supported
     - meaning
   * - ``LQ_DEPTH``
     - 64
     - 16 to 64
     - load queue entries
   * - ``SQ_DEPTH``
     - 48
     - 12 to 48
     - store queue entries
   * - ``MSHR_COUNT``
     - 12
     - 4 to 12
     - miss status holding registers
   * - ``NUM_WAYS``
     - 8
     - 4 to 8
     - L1D ways of 8 KiB (128 sets of 64-byte lines)

The store buffer has 16 entries of 64 bytes, the physical address is 48 bits
wide (``PA_W``), and a ROB index is 8 bits plus a wrap bit. Queue depths need
not be powers of two. A queue pointer (``lq_ptr_t``, ``sq_ptr_t``) is an index
below the depth and a wrap bit that toggles each time the index wraps to zero.

Normal operation
----------------

The core dispatches every memory micro-op in program order on the dispatch
port. Each one carries its ROB index and its queue positions. It then issues
the address operation (and, for stores, the data) when its operands are ready,
in any order. Loads write back on ``ld_wb_o`` (every load writes back exactly
once unless it is killed), stores report their address operation on
``st_done_o``, and atomics return on ``amo_done_o``. The core commits stores
with ``st_commit_count_i``, retires loads with ``ld_retire_ptr_i``, and kills
wrong-path micro-ops with ``kill_i``. When the LSU finds that a load returned a
value that the memory model forbids, it names the load on ``replay_rob_o``, and
the core kills from that load on and dispatches it again.

.. list-table:: Queue slots and address port by micro-op type
   :header-rows: 1

   * - ``mtype``
     - LQ slot
     - SQ slot
     - address issued on
     - data on the store-data port
     - result on
   * - ``MOP_LOAD``
     - own
     - none
     - load issue
     - no
     - ``ld_wb``
   * - ``MOP_PREFETCH``
     - own
     - none
     - load issue
     - no
     - ``ld_wb`` (data zero, never a fault)
   * - ``MOP_STORE``
     - none
     - own
     - store issue
     - yes
     - ``st_done``
   * - ``MOP_CBO``
     - none
     - own
     - store issue
     - no
     - ``st_done``
   * - ``MOP_AMO``, ``MOP_SC``
     - own
     - own
     - load issue
     - yes (rs2)
     - ``amo_done``
   * - ``MOP_LR``
     - own
     - own
     - load issue
     - no
     - ``amo_done``
   * - ``MOP_FENCE``, ``MOP_FENCE_TSO``
     - none
     - own
     - none
     - no
     - none (completes by commit)

Dispatch
--------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``dispatch_valid_i``
     - in
     - 3 bits
     - slot valid; the valid slots form a prefix (slot 0 first)
   * - ``dispatch_uop_i``
     - in
     - 3 x ``dispatch_uop_t``
     - the micro-ops in program order, slot 0 oldest
   * - ``dispatch_ready_o``
     - out
     - 2 bits
     - number of slots accepted this cycle, 0 to 3

Slot *i* is accepted when it is valid and *i* is below ``dispatch_ready_o``.
The count depends only on registered state and on ``kill_valid_i``, never on
the dispatch inputs.
It is at most the free space of each queue under its active limit, because a
slot may need an entry of both queues. It is zero during reset and in the first
cycle after it, in a cycle with ``kill_valid_i`` and in the cycle after it, and
while a reconfiguration is pending.

.. list-table:: ``dispatch_uop_t``
   :header-rows: 1

   * - field
     - meaning
   * - ``rob``
     - ROB index with wrap bit
   * - ``mtype``
     - micro-op type (``mop_type_e``)
   * - ``size``, ``is_unsigned``
     - access size (1, 2, 4 or 8 bytes) and zero extension of a load
   * - ``aq``, ``rl``
     - acquire and release bits of AMO, LR and SC
   * - ``amo_op``, ``cbo_op``, ``prefetch_write``
     - operation of an AMO, a CBO or a prefetch
   * - ``fence_pred``, ``fence_succ``
     - FENCE predecessor and successor sets
   * - ``lq_ptr``
     - the own LQ slot, or the LQ tail for an op without one
   * - ``sq_ptr``
     - the own SQ slot, or the SQ tail for an op without one
   * - ``pc``
     - instruction address, used by the dependence predictor

The core keeps its own copies of the LQ and SQ tails and hands out slots in
order. It learns free space only through ``dispatch_ready_o``. An LQ entry is
freed when the retire pointer passes it. An SQ entry is freed once its store
has moved to the store buffer, a step the core cannot see.

Issue and store data
--------------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``ld_issue_valid_i`` / ``ld_issue_ready_o``
     - in / out
     - 2 x 1 bit
     - one issue port per load pipe
   * - ``ld_issue_i``
     - in
     - 2 x ``load_issue_t``
     - LQ index, 64-bit base, 12-bit immediate
   * - ``st_issue_valid_i`` / ``st_issue_ready_o``
     - in / out
     - 1 bit
     - store-address issue
   * - ``st_issue_i``
     - in
     - ``store_issue_t``
     - SQ index, base, immediate
   * - ``std_valid_i`` / ``std_ready_o``
     - in / out
     - 1 bit
     - store data
   * - ``std_i``
     - in
     - ``store_data_t``
     - SQ index and 64-bit data (bytes in the low lanes, as in a register)

The address is base plus the sign-extended immediate. An op is issued once.
The issue ready of a pipe drops in cycles in which the LSU replays an earlier
load into that pipe, so the core must not assume that issue is always
accepted. ``std_ready_o`` is high in every cycle after the first cycle after
reset. Either issue may come before the other for a store.

Commit, retire and kill
-----------------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``st_commit_count_i``
     - in
     - 2 bits
     - 0 to 2 oldest uncommitted SQ entries commit this cycle
   * - ``ld_retire_ptr_i``
     - in
     - ``lq_ptr_t``
     - LQ position of the oldest load not yet retired
   * - ``rob_head_i``
     - in
     - ``rob_idx_t``
     - ROB index of the oldest instruction not yet committed. An AMO, LR or
       SC stays on it until its ``amo_done_valid_o``, also after its commit
   * - ``kill_valid_i``, ``kill_i``
     - in
     - ``kill_t``
     - kill every op younger than ``kill_i.rob``, and the op itself when
       ``inclusive`` is set

The core commits an SQ entry only when it is at the head of the ROB: a store
after ``st_done`` without fault and after its data was accepted, a CBO after
``st_done``, a fence, AMO, LR or SC when it reaches the head. A committed store
is never killed and must reach the L1 exactly once. The retire pointer may pass
a load only after its writeback (or, for AMO, LR and SC, after ``amo_done``),
and only when the load is not named on ``replay_rob_o``.

A kill removes the covered ops from both queues and from every pipeline
stage. Results presented in the kill cycle may still name a killed op, and the
core ignores them. From the next cycle on, no result names a killed op. A load
issue, store issue or store data of a covered op is discarded when it is
accepted in the kill cycle. From the cycle after the kill, the core presents
none of them for a covered op, so it withdraws one that it was presenting.
The core rolls its own tail copies back to the oldest killed slot. Commits and
a kill may come in the same cycle, and the core never commits an op that the
kill covers.

Committed stores
----------------

Committed stores leave the SQ in program order, one a cycle, into a store
buffer of 16 entries. Each entry holds one 64-byte line with a byte mask. A
store either combines into an entry that already holds its line or takes a new
entry. CBO.ZERO is a store of 64 zero bytes. CBO.CLEAN, CBO.FLUSH and
CBO.INVAL take an entry of their own that holds no data. Every entry asks for
ownership of its line (E or M) as soon as it is allocated, whatever its
position, and it writes into the L1 only while it owns the line. A fence and a
mode change take no entry.

A snoop, an eviction or a way flush can take the line from an entry that has
not yet written it. The entry then asks for ownership again once it reaches
the drain point, which is the four oldest entries under TSO and the oldest
epoch under RVWMO. Under TSO the three entries behind the oldest one
therefore ask again while it writes, so the buffer does not spend a whole L2
round trip on each entry when snoops keep taking lines from waiting entries.

The buffer takes a store into a staging register in the cycle after it leaves
the SQ, and into its entry in the cycle after that, where it combines or takes
a new entry by the rules below. While staged, the store counts as in the
buffer for every rule in this section: the buffer is not empty, and the store
joins the current epoch in program order. A store is visible to the hart's own
loads from the cycle after it leaves the SQ, first in the staging register and
then in its entry (they forward from it or wait for its entry). It becomes visible to
other harts when its word is written into the L1. A snoop to a line whose
entry has written some of its words and not all, or whose entry is the first
one offered for writing, is held until that entry's last word is written, so
another hart sees an entry all at once. Once the snoop's hold budget is spent
(see Snoop answer time), only an entry that has begun to write holds it.

A snoop, an eviction, a way flush or a CBO line operation takes a line in
the cycle in which the L1 looks it up, and the L1 reports the loss to the
buffer (``line_lost``) in the next cycle. The L1 accepts no word of that line
(``drain_accept``) in the lookup cycle, in the report cycle or later, until
the line is held in E or M again and the entry has found it so. Every word
accepted before the lookup cycle is in the line that the operation reads,
returns or writes back. This includes a partial word that still waits for
its merge write, because the lookup is retried until that write is done. An entry that loses its line keeps the
words it has already written as written, and it writes only the rest once it
owns the line again. Every committed byte therefore reaches the L1 exactly
once, and under TSO the entry stays the oldest one until it finishes. Note
that the holds above keep every lookup that would take the line away from an
entry that has begun to write, so in normal operation only entries that have
written nothing lose their line.

.. list-table:: Store buffer order by memory model
   :header-rows: 1

   * - rule
     - TSO
     - RVWMO
   * - a store combines into
     - the youngest entry, if it holds the same line, is in the current epoch
       and has not begun to write
     - any entry of the current epoch that holds the same line and has not
       begun to write
   * - entries write into the L1
     - oldest first, in program order
     - any entry of the oldest open epoch, owned entries first, with stores to
       the same line kept in program order
   * - entries written in one cycle
     - consecutive entries from the oldest, in order
     - any entries of the oldest epoch

The buffer divides stores into epochs. An entry of a later epoch writes only
after every entry of earlier epochs has been written. The current epoch is
closed by FENCE with W in its predecessor set, FENCE.TSO, AMO, LR, SC, any
access with rl, SFENCE.VMA, CBO.CLEAN, CBO.FLUSH, CBO.INVAL and a mode change.
An AMO, LR or SC performs only after the buffer has written every store that
the active model orders before it, and a mode change waits until the buffer is
empty.

A CBO.CLEAN, CBO.FLUSH or CBO.INVAL entry performs its line operation when it
is the oldest entry and every older store has been written, in either mode. It
closes the epoch, so younger stores write only after the operation has
finished.

The data of each way is kept in eight one-port data macros, the four banks of
two macro groups. Word PA[5:3] of a line in way *v* is in bank PA[4:3] at row
{set, PA[5]}, in group *v* when PA[5] is clear and in group
(*v* + ``NUM_WAYS`` - ``NUM_WAYS``/2) mod ``NUM_WAYS`` when it is set, where
``NUM_WAYS``/2 is rounded down. Two accesses use the same data macro when
they use the same bank of the same group, and a fill beat or a row of a line
read takes the four banks of one group. With an even way count, way *v*
shares both its groups with way (*v* + ``NUM_WAYS``/2) mod ``NUM_WAYS``. With
5 or 7 ways a way shares each of its groups with a different way (at 5 ways,
way 0 shares group 0 with way 2 and group 3 with way 3).

The buffer writes up to one 64-bit word into each of the four data banks a
cycle (four words in all), only into data macros that no load reads in that
cycle, so a write never causes a load to be replayed. A word with a partial
byte mask is read first and merged, and the read also takes only a macro that
no load uses. The buffer takes a macro ahead of a load, and that load is
replayed internally, only in these cases:

* 12 or more entries were live in the previous cycle or were allocated in it
  (the high-water mark), so an entry still counts for one cycle after it
  finishes;
* a snoop is held on the line it is writing;
* dispatch is stopped for a configuration apply, or the way-flush engine is
  running;
* the oldest committed SQ entry cannot move because it waits for the buffer
  (a fence, AMO, LR or SC at the SQ head);
* all its offered words have been refused four cycles in a row.

Results
-------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``ld_wb_valid_o``, ``ld_wb_o``
     - out
     - 2 x ``load_wb_t``
     - ROB index, 64-bit value, fault, tval; no ready
   * - ``st_done_valid_o``, ``st_done_o``
     - out
     - ``store_done_t``
     - store or CBO address op finished, with its fault and tval
   * - ``amo_done_valid_o``, ``amo_done_o``
     - out
     - ``amo_done_t``
     - AMO old value, LR value or SC result (0 success, 1 failure), fault
   * - ``replay_valid_o``, ``replay_rob_o``
     - out
     - ``rob_idx_t``
     - oldest load to execute again; held until a kill covers it

A replay caused by a store address is presented no later than the cycle of
that store's ``st_done``, and a replay caused by a lost line no later than two
cycles after the snoop response or eviction that lost it. The core must not
retire a load in a cycle in which ``replay_rob_o`` names it.

A load value is sign or zero extended to 64 bits by ``size`` and
``is_unsigned``. The fault field uses the privileged specification's cause
codes. ``tval`` is the virtual address of the faulting part, so the second part
of a split access reports its own address (the first byte of the next 8-byte
word). The second part executes only after the first has performed, so when
both parts would fault, the first part's fault is reported, whatever the
cause of either. A faulting load writes back no data.

.. list-table:: Latency
   :header-rows: 1

   * - case
     - issue accepted in cycle *t*, writeback valid in
   * - L1 hit
     - *t+4*
   * - forwarded from the SQ or the SB
     - *t+4*
   * - miss, conflict, wait
     - later, after a replay through the pipe

Translation and walker
----------------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``xlate_cfg_i``
     - in
     - ``xlate_cfg_t``
     - satp mode (Bare, Sv39, Sv48), ASID, effective data privilege, SUM, MXR
   * - ``pmp_cfg_i``, ``pmp_addr_i``
     - in
     - 16 entries
     - PMP configuration and address registers (pmpaddr holds PA[47:2])
   * - ``pma_i``
     - in
     - 8 x ``pma_region_t``
     - regions matched by ``(PA[47:12] & mask) == base``, with attributes
   * - ``sfence_valid_i`` / ``sfence_ready_o``, ``sfence_i``
     - in / out
     - ``sfence_t``
     - SFENCE.VMA with optional address and ASID
   * - ``walk_req_valid_o`` / ``walk_req_ready_i``, ``walk_req_o``
     - out / in
     - ``walk_req_t``
     - walk request, also used for A and D updates
   * - ``walk_fill_valid_i`` / ``walk_fill_ready_o``, ``walk_fill_i``
     - in / out
     - ``walk_fill_t``
     - leaf PTE, level and fault for a walk ID

Every load-pipe and store-pipe part is translated in E2. An access is
translated when ``xlate_cfg_i.mode`` is Sv39 or Sv48 and ``priv`` is S or U.
In Bare mode, and always in M mode, the physical address is VA[47:0], and
VA[63:48] must be zero or the access takes an access fault.

The DTLB registers ``xlate_cfg_i``, ``pmp_cfg_i``, ``pmp_addr_i`` and
``pma_i`` at every clock edge. A part in E2 in cycle *t* is translated and
checked with the values presented in cycle *t*-1. A change that is first
presented in cycle *c* therefore applies exactly to the parts whose E2 cycle
is *c*+1 or later. The privileged specification makes a change of satp, the
privilege, SUM, MXR or PMP take effect between instructions, so you must
present it no earlier than the E2 cycle of the last older part and before the
E2 cycle of the first younger part. A core that writes these registers only
when the write is the oldest op and no younger memory op has issued meets both
conditions. A part that is already waiting in a queue executes again under
the values in use when it reaches E2 again.

The DTLB holds 48 translations in a fully associative array searched by all
three pipes in the same cycle. An entry holds the VPN, the ASID, the global
bit, the PPN, the R, W, X, U, A and D bits, the page size used for lookup, the
page size of the leaf PTE it was made from, and the PMP and PMA result of its
page. The page sizes are 4 KiB, 2 MiB, 1 GiB and, in Sv48, 512 GiB. An entry
matches an access when the VPN bits above its lookup size are equal and the
entry is global or its ASID equals ``xlate_cfg_i.asid``. The DTLB never holds
two entries that can match one access. Reset empties the DTLB and the walk
table.

Walker port
^^^^^^^^^^^

.. list-table:: ``walk_req_t``
   :header-rows: 1

   * - field
     - meaning
   * - ``id``
     - walk ID, 0 to 3
   * - ``vpn``
     - VA[47:12] of the access (in Sv39, VA[47:39] equal VA[38])
   * - ``asid``, ``mode``
     - ASID and satp mode of the access
   * - ``priv``
     - effective privilege of the access (``PRIV_S`` or ``PRIV_U``)
   * - ``sum``, ``mxr``
     - SUM and MXR of the access
   * - ``is_store``
     - the access is a store, AMO, SC or CBO
   * - ``is_manage``
     - the access is CBO.CLEAN, CBO.FLUSH or CBO.INVAL (``is_store`` is 1)
   * - ``set_accessed``
     - set A in the leaf if the leaf permits the access; 1 in every request
   * - ``set_dirty``
     - set D (and A) in the leaf if the leaf permits the access; only in a D
       update

.. list-table:: ``walk_fill_t``
   :header-rows: 1

   * - field
     - meaning
   * - ``id``
     - the ID of the request being answered
   * - ``ppn``
     - leaf PPN (44 bits)
   * - ``flags``
     - leaf V, R, W, X, U, G, A, D after the walker's update
   * - ``level``
     - level of the leaf (``LEVEL_4K`` to ``LEVEL_512G``)
   * - ``page_fault``
     - no valid leaf was found: V clear, W set without R, a misaligned
       superpage, or no leaf at level 0
   * - ``access_fault``
     - a PTE read failed its PMP or PMA check or returned an error

The walker walks the page table of ``mode`` from the root that satp names, as
the privileged specification describes. When it reaches a valid leaf, it
checks the leaf against the access that the request describes before it
writes anything. The leaf permits the access when both rows below that apply
to the request hold.

.. list-table:: Leaf check of a walk request
   :header-rows: 1

   * - request
     - the leaf must have
   * - ``priv`` is ``PRIV_U``
     - U set
   * - ``priv`` is ``PRIV_S``
     - U clear, or ``sum`` 1
   * - ``is_manage`` 1
     - R or W set, or X set with ``mxr`` 1
   * - ``is_store`` 1 and ``is_manage`` 0
     - W set
   * - ``is_store`` 0
     - R set, or X set with ``mxr`` 1

When the leaf permits the access, the walker sets A, and D when ``set_dirty``
is 1, atomically in memory, and returns the leaf as written. When it does not,
the walker writes nothing and returns the leaf as it read it, with
``page_fault`` and ``access_fault`` clear. The DTLB writes that leaf as a
normal entry, and the part that started the walk takes its page fault when it
executes again, from the permission check of its own hit. A failed check is
not returned as a fault entry, because parts of other access types can wait
on the same walk, and the leaf may permit them. The DTLB sends ``set_dirty``
only for a leaf that it holds with W set.

A request carries the settings of the part that took its walk ID: the
``priv``, ``sum`` and ``mxr`` of ``xlate_cfg_i`` that the DTLB used for that
part in E2 (the values presented in the cycle before its E2 cycle), and the
part's access type. A prefetch is sent with ``is_store`` 0. A D update
carries the settings of the op it is held for, taken in that op's own E2
cycle, with ``is_store`` 1 and ``is_manage`` 0.

A walk ID is busy from the cycle its request is accepted to the cycle its fill
is accepted, and each ID has at most one walk outstanding. Fills may come in
any order and at any time from the cycle after the request. The walker must
answer every accepted request with exactly one fill, and must not send a fill
for an ID that is not busy. ``walk_fill_ready_o`` is high in every cycle from
the second cycle after reset. A presented request stays stable until it is
accepted, and at most one request is accepted a cycle.

Misses and walks
^^^^^^^^^^^^^^^^

A translated part that finds no matching entry misses. A miss waits in its
queue (the LQ for loads, AMO, LR and SC, the SQ for stores and CBOs) on a walk
ID, and executes again once that walk has been written into the DTLB or
dropped, a few cycles after the fill. The walk ID is chosen as follows, in
pipe order (load pipe 0, load pipe 1, store pipe) within a cycle:

#. If a walk for the same VPN, ASID and mode is outstanding and is not a D
   update, the part waits on it. This includes a walk started by an earlier
   pipe in the same cycle. No request is sent.
#. Otherwise a free walk ID is taken and a request is sent for it.
#. If all four IDs are busy, the part waits on a busy ID and misses again
   when that walk ends. No request is sent and nothing is lost.

A part that waits on a walk started by another part is not compared with the
settings of that walk. When it executes again it is checked against the new
entry with its own settings, as every hit is. If the leaf permits it but the
entry has A clear, because the walk's own check failed, the part starts a walk
of its own with ``set_accessed`` and its own settings. If the leaf does not
permit it, it takes a page fault, even when the walk set A for the part that
started it.

Requests are sent one at a time, and the order between pending requests is
free. While an SFENCE.VMA is presented and not yet accepted, no new request is
presented.

A fill that is not dropped is written into the DTLB. A fill with
``page_fault`` or ``access_fault`` is written as a fault entry for the 4 KiB
page, so that the waiting parts take the fault when they execute again: a
page fault or an access fault of their own access type. Fault entries are
removed by every kill, by SFENCE.VMA as below and by a PMP or PMA change.
The trap that a page fault causes is a kill, so a handler that fixes the PTE
never meets the old fault again, even without SFENCE.VMA. A PPN with bits at or above bit 36 set
(a physical address wider than 48 bits) gives an entry that takes an access
fault.

A leaf becomes one entry when PMP and PMA give the same result for every
4 KiB page of the leaf. Otherwise the DTLB writes only the 4 KiB piece that
was accessed, with the PPN of that piece, and keeps the leaf's page size for
SFENCE.VMA. Other pieces of the same leaf are walked and written when they are
accessed.

A prefetch that misses starts a walk when it can merge or an ID is free, and
completes at once without a cache access in every case. Its walk warms the
DTLB.

Faults and permissions
^^^^^^^^^^^^^^^^^^^^^^

A translated access hitting an entry is checked against the leaf bits, the
privilege, SUM and MXR, as the privileged specification describes.

.. list-table:: Checks by access type
   :header-rows: 1

   * - access
     - page permission
     - PMP
     - PMA
     - A and D needed
     - fault causes
   * - load
     - R, or X with MXR
     - R
     - readable
     - A
     - 13, 5
   * - LR
     - R, or X with MXR
     - R
     - readable, atomic
     - A
     - 13, 5
   * - prefetch
     - R, or X with MXR
     - R
     - readable
     - none
     - never faults
   * - store, SC
     - W
     - W
     - writable (SC also atomic)
     - A and D
     - 15, 7
   * - AMO
     - W
     - R and W
     - writable, atomic
     - A and D
     - 15, 7
   * - CBO.ZERO
     - W
     - W
     - writable
     - A and D
     - 15, 7
   * - CBO.CLEAN, CBO.FLUSH, CBO.INVAL
     - as a load, or as a store (see below)
     - as a load, or as a store
     - as a load, or as a store
     - A
     - 15, 7

Every access also needs a cacheable PMA region, because the L2 port moves
only whole lines. A U-mode access needs U set. An S-mode access to a page with
U set needs SUM.

CBO.CLEAN, CBO.FLUSH and CBO.INVAL follow The RISC-V Instruction Set Manual,
Volume I, chapter "CMO" Extensions for Base Cache Management Operation ISA,
section Traps, subsection Page-Fault, Guest-Page-Fault, and Access-Fault
Exceptions. Such an operation is permitted wherever a load or a store to the
same address would be, that is, when the page, PMP and PMA checks of a load
all pass, or those of a store all pass. The operation is therefore refused on
a page that permits only loads under a PMP entry that permits only stores. It
needs A and never checks or sets D. When it is not permitted, it takes a
store page fault if the page permits no access, and a store access fault
otherwise. CBO.ZERO is checked as a store, as the same subsection requires,
and sets D.

An AMO, LR or SC that is not aligned to its size raises a misaligned fault
(LR as a load, AMO and SC as a store/AMO fault). Every other misaligned access
is split in hardware into two parts at the 8-byte boundary, and each part is
translated on its own.

Faults are taken in this order: misaligned (AMO, LR and SC), then page fault,
then access fault. A page fault is raised by a VA that is not sign-extended
from bit 38 (Sv39) or bit 47 (Sv48), by a fault entry of a page fault, or by a
failed page permission. An access fault is raised by a fault entry of an
access fault, by a physical address above 48 bits, or by a failed PMP or PMA
check. A part that faults requests no A or D update. ``tval`` is the virtual
address of the faulting part: the access address for a single part, and the
first byte of the next 8-byte word for the second part of a split access. A
prefetch never faults. It is dropped instead.

A and D updates
^^^^^^^^^^^^^^^

A walk sets A only for an access that the leaf permits, so an access that
takes a page fault on the leaf's permissions never sets A. A may still be set
speculatively, for a part that is later killed. A part that hits an entry with
A clear and passes its checks starts a walk with ``set_accessed`` (merging as
a miss does) and executes again after it.

A store, AMO, SC or CBO.ZERO that hits an entry with W set and D clear, and
passes its checks, needs a D update. It waits on a walk ID that is reserved
for the update, and the request is not presented until ``rob_head_i`` equals
the ROB index of the oldest op waiting on that ID, in a cycle without
``kill_valid_i`` and without a part of that op on the same page in E2. The
request, with ``is_store``, ``set_accessed`` and ``set_dirty`` set, is
presented from the next cycle. Once presented it
completes even if a kill (for example an interrupt) then covers the op. A
killed op never has its D update presented, so D is set only for a store, AMO,
SC or CBO.ZERO that was the non-speculative ROB head. The core must name an op
on ``rob_head_i`` only when no older op is left.

Later parts that need D on the same page and ASID wait on the same ID, and the
oldest of them is the one that must reach the head. A part needing a walk ID
when all four are busy releases a D update that has not been presented and is
held for a younger op, and takes that ID. Parts of one cycle see the IDs as
the parts on earlier pipes left them, so a D update that an earlier pipe took
in the same cycle for a younger op is released in the same way. The waiting
parts of a released D update execute again and ask for D anew. A part that
finds every ID busy with D updates that it may not release waits on walk ID 0.
That D update has then been presented or is held for an op no younger than
the part, so the wait never depends on a younger op reaching the head.

A D update that has not been presented is dropped when the op it is held for
no longer needs it. This happens when that op executes again and does not
need D on the page (for example because the entry was refilled with D set, or
the part now faults or misses). The ID is then reported as for a fill, and its
other waiting parts execute again.

SFENCE.VMA
^^^^^^^^^^

``sfence_ready_o`` is high once every store committed before the SFENCE.VMA
has drained to the cache, so a later walk sees the hart's own page-table
writes. It is low during reset and in the first cycle after it. The core
presents SFENCE.VMA when it is the oldest op and kills or has not issued every
younger op, because an op issued before the handshake may use the old
translation. In the cycle of the handshake the entries below are removed.

.. list-table:: Entries removed by SFENCE.VMA
   :header-rows: 1

   * - ``by_addr``
     - ``by_asid``
     - removed
   * - 0
     - 0
     - every entry, global entries included
   * - 0
     - 1
     - every non-global entry of ``asid``
   * - 1
     - 0
     - every entry whose leaf page contains ``vaddr``, any ASID
   * - 1
     - 1
     - every non-global entry of ``asid`` whose leaf page contains ``vaddr``

The address is compared at the page size of the leaf PTE, not the size used
for lookup. A fence naming any address in a superpage therefore removes
every 4 KiB piece made from that leaf. Every walk whose request was accepted
before or in the cycle of the handshake is marked stale, whatever its address,
and its fill is dropped. Its waiting parts walk again.

PMP and PMA
^^^^^^^^^^^

PMP has 16 entries and a granularity of 4 KiB (G = 10), so every 4 KiB page
has one PMP result. The checks follow the privileged specification:

* OFF matches nothing. TOR entry *i* matches the pages from pmpaddr[*i*-1] up
  to but not including pmpaddr[*i*], with pmpaddr bits [9:0] read as zero and
  0 below entry 0. NAPOT matches the naturally aligned region that its
  trailing ones encode, with bits [8:0] read as ones, so the smallest region
  is 4 KiB. NA4 cannot be selected at this granularity, and an NA4 entry
  matches the 4 KiB page that holds its address.
* The lowest-numbered matching entry decides. An M-mode access succeeds
  unless that entry has L set and denies it. An S-mode or U-mode access
  succeeds only if an entry matches and allows it. X and the reserved bits are
  ignored.

An access must also fall in a valid PMA region that allows it, as the checks
table says, and that is cacheable. Regions may overlap. No region has
priority: the access is allowed when any one valid, cacheable region that
holds its page allows everything the access needs. Untranslated accesses are checked on their
address in E2 with the registered values. Translated accesses use the result
kept in their entry, computed from the registered values of the cycle in which
the fill is written. In the first cycle that uses changed PMP or PMA values
(the cycle after the change at the inputs), every lookup misses, every entry
is removed at the end of the cycle, and a fill written in that cycle is
dropped. The
privileged specification asks for SFENCE.VMA after a PMP write as well.

Requests that meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two misses to one 4 KiB page, same ASID, in one cycle or while the
       walk is outstanding
     - one request; both parts execute after its fill
   * - misses to two 4 KiB pages of one superpage
     - two requests. The second fill replaces the first entry if it covers
       the same page
   * - all four walk IDs busy
     - the part waits for a busy walk and then misses again
   * - SFENCE.VMA with walks outstanding
     - the walks are marked stale and their fills dropped; their parts walk
       again after the handshake
   * - SFENCE.VMA presented while a miss occurs
     - the request waits until the handshake
   * - a fill whose every waiting part was killed
     - written as usual; the walk ID is freed
   * - a kill covering the op that holds an unsent D update
     - the update is never sent; older parts waiting on it execute again
   * - a kill after a D update was presented
     - the update completes and D stays set
   * - a fault fill, then a kill before the waiting part executes again
     - the fault entry is removed; the part walks again
   * - a PMP or PMA input change while walks are outstanding
     - entries are removed; fills written after the change use the new inputs
   * - a fill written in the first cycle that uses changed PMP or PMA values
     - the fill is dropped; its parts walk again
   * - a split load whose first part forwarded and whose second part
       faults
     - the load writes back the fault of the second part with its
       ``tval`` and no data

Coherent L2 port
----------------

.. list-table::
   :header-rows: 1

   * - channel
     - direction
     - handshake
     - payload
   * - request
     - out
     - ``l2_req_valid_o`` / ``l2_req_ready_i``
     - ``l2_req_t``: opcode, line address, transaction ID, beat, last, 256-bit data
   * - response
     - in
     - ``l2_rsp_valid_i`` / ``l2_rsp_ready_o``
     - ``l2_rsp_t``: opcode, transaction ID, granted state, error, beat, last, data
   * - snoop
     - in
     - ``l2_snp_valid_i`` / ``l2_snp_ready_o``
     - ``l2_snp_t``: SnpToShared or SnpToInvalid, line address, snoop ID
   * - snoop response
     - out
     - ``l2_snp_rsp_valid_o`` / ``l2_snp_rsp_ready_i``
     - ``l2_snp_rsp_t``: snoop ID, state after, data flag, beat, last, data

A line is 64 bytes. Beat 0 carries bytes 0 to 31 and beat 1 bytes 32 to 63.
Reads and upgrades use a transaction ID below 16 (the MSHR number). WriteBack
and Evict use 16 plus a tracker entry number, and each of these IDs has at most
one transaction outstanding.

.. list-table:: Requests and their responses
   :header-rows: 1

   * - request
     - sent when
     - response
   * - ReadShared
     - load or prefetch miss
     - ``L2_RSP_DATA``, two beats, granted S or E
   * - ReadUnique
     - store ownership of a line in I
     - ``L2_RSP_DATA``, two beats, granted E or M
   * - Upgrade
     - store ownership of a line in S
     - ``L2_RSP_GRANT`` (no data, granted E or M); ``L2_RSP_DATA`` with two
       beats if the S copy was invalidated before the Upgrade reached the
       directory
   * - WriteBack
     - an M line leaves the L1 (two beats, contiguous)
     - ``L2_RSP_WB_ACK``
   * - Evict
     - an E or S line leaves the L1
     - ``L2_RSP_WB_ACK``

The two beats of a response or a WriteBack are contiguous on their channel.
An error response is one transfer with ``error`` and ``last`` set and no data.
Its opcode is the one the request would have received (``L2_RSP_DATA`` or
``L2_RSP_GRANT`` for a read or an Upgrade, ``L2_RSP_WB_ACK`` for a WriteBack
or Evict), and it closes the transaction ID like any other response. An error
never leaves the L2 with more state than it granted: after an error on a read
the L1 holds the line in the state it had before the request.

.. list-table:: Outcome of an error response by request
   :header-rows: 1

   * - request
     - line in the L1 afterwards
     - waiting loads and prefetches
     - waiting store buffer entry or CBO
     - ``bus_err_valid_o``
   * - ReadShared
     - I (nothing installed)
     - every load merged on the miss completes with a load access fault; a
       prefetch completes without a fault
     - the entry's stores are dropped
     - pulsed if a store buffer entry or CBO was waiting
   * - ReadUnique
     - I (nothing installed)
     - as for ReadShared
     - the entry's stores are dropped
     - pulsed if a store buffer entry or CBO was waiting
   * - Upgrade
     - S if the S copy was still present, otherwise I
     - as for ReadShared
     - the entry's stores are dropped
     - pulsed if a store buffer entry or CBO was waiting
   * - WriteBack
     - I (the line had already left)
     - none affected
     - none affected
     - pulsed, because the line's dirty data may be lost
   * - Evict
     - I (the line had already left)
     - none affected
     - none affected
     - pulsed

``bus_err_valid_o`` is high for one cycle per error with the line address on
``bus_err_line_o``. When two errors are reported in one cycle, one is delayed,
so each error gives exactly one pulse, at most three cycles after its
response. Dropped stores are committed stores that never reach the L1, which
is the imprecise outcome that the bus error reports; the store buffer goes on
with its younger entries, and a younger store to the same line asks for the
line again. A miss or ownership request that was held behind an erroring
WriteBack or Evict is sent after that response, as after a normal
acknowledge.

A snoop that crosses a request is answered by the crossing rules below
whether the request ends in an error or not. A snoop waiting on a line whose
read ends in an error waits for the error response, then answers from the
state the line is left in (I, or S after an Upgrade error). A snoop to a line
whose WriteBack or Evict is outstanding is answered I without data, also when
that release later ends in an error.

The L2 must obey these rules:

* It accepts every request within bounded time. The L1 never has more than
  ``MSHR_COUNT`` reads and upgrades and 16 WriteBacks and Evicts outstanding.
* It presents the second beat of a response in the cycle after the first
  beat was accepted, and it treats ``l2_rsp_ready_o`` as backpressure. After
  reset the L1 accepts every response in every cycle except while it holds
  off the channel for a snoop (see Response hold-off).
* It presents no new snoop to the L1 while a response to that L1 has been
  presented for 40 cycles or more without being accepted.
* It drops every response to the L1 that is not delivered whole when the L1
  is reset (see Reset).
* A line's fill response and any later snoop to the same L1 for the same line
  arrive in the order the L2 sent them, and the L2 sends such a snoop only
  after the response's last beat was accepted.
* It keeps at most four snoops outstanding to one L1, and at most one for
  any one line. A snoop is outstanding from the cycle in which it is presented
  through the cycle in which the L2 accepts the last transfer of its
  response.
* It serves a ReadShared, ReadUnique or Upgrade of a line that the L1 sends
  while a snoop of that line is outstanding to it only after it has accepted
  that snoop's response. The L1 holds only its WriteBacks and Evicts for a
  snoop response, so such requests do occur.
* It accepts every snoop response within bounded time, and never makes that
  acceptance wait for one of its own responses to the L1 to be accepted,
  because the L1 may hold off the response channel until a snoop is
  answered.

The L1 obeys these:

* A miss or ownership request to a line whose WriteBack or Evict has not been
  acknowledged is held until the acknowledge.
* A snoop is answered within 40 cycles, counted as given under Snoop answer
  time. The response gives the state after the snoop (S or I). It carries
  two beats of data when the line was M, or E for SnpToInvalid, and otherwise
  is one transfer with ``last`` set. Clean E data is returned so that an
  answer of I without data always means that a WriteBack or Evict of the line
  is in flight.
* A WriteBack or Evict of a line is sent only after the L2 has accepted the
  L1's snoop response for that line, and the L2 applies a snoop response
  before any request that it accepts later. A snoop that the L1 accepts in
  the cycle in which a WriteBack or Evict of its line is first presented
  does not hold that release back. It finds the release outstanding and is
  answered I without data.
* A snoop to a line whose WriteBack or Evict is outstanding is answered I
  without data. The directory takes the data from the WriteBack.

.. list-table:: Snoop outcome by L1 state
   :header-rows: 1

   * - L1 state
     - SnpToShared
     - SnpToInvalid
   * - M
     - S, data
     - I, data
   * - E
     - S
     - I, data
   * - S
     - S
     - I
   * - I, or WriteBack or Evict outstanding
     - I
     - I

Snoop answer time
~~~~~~~~~~~~~~~~~

You count the answer time of a snoop in cycles of the LSU clock. Cycle 0 is
the first cycle in which the snoop is presented (``l2_snp_valid_i`` high with
the snoop on ``l2_snp_i``). The answer time is the number of the cycle in
which the L2 accepts the last transfer of the snoop's response
(``l2_snp_rsp_valid_o``, ``l2_snp_rsp_ready_i`` and ``last`` high), less
every cycle after cycle 0 and before that cycle in which
``l2_snp_rsp_valid_o`` is high and ``l2_snp_rsp_ready_i`` is low, whichever
snoop that response belongs to. The answer time is at most 40. For example, a
snoop presented in cycle 100 whose one-transfer response is accepted in cycle
112, while the L2 held off the response channel in cycles 108 and 109, has an
answer time of 10.

The L1 accepts every snoop in the cycle in which it is presented, because it
has four snoop slots and a slot is free again from the cycle after its
response's last transfer. A snoop is looked up at the coherence port in cycle
3 of its answer time and answered from the state it finds. Without data its
response is presented in cycle 6, and with data its two beats are presented in
cycles 9 and 10.

Held snoops are looked up and answered oldest first, by the cycle in which
each was presented. A snoop presented later takes the coherence port or the
response channel ahead of an older one only in cycles in which the older one
waits for a hold, for a fill or for the answer to its own lookup.

Four holds can send the lookup back, so that the hart finishes using the line
before the snoop takes it:

.. list-table:: Holds
   :header-rows: 1

   * - hold
     - sends a snoop of the line back while
   * - after-fill hold
     - requesters that waited on the line's fill have not used it (see
       After-fill hold)
   * - store buffer busy line
     - an entry of the line has written some of its words and not all, or is
       the first entry offered for writing
   * - reservation
     - the reservation resists snoops (see Reservation)
   * - line lock
     - an AMO or SC holds the line between its read and its write, or an LR
       between its read and its reservation (see Line lock)

Each snoop has one hold budget of 24 cycles, counted from cycle 0 of its
answer time and shared by all four holds. A hold may send back only a lookup
that the coherence port performs within the budget. Because every hold draws
on the same budget, a hold that the snoop has already waited out is never
charged again, and holds that meet on one line never add up. The budget is
shortened by 6 cycles for every other snoop that the L1 holds (accepted and
not yet answered), because after this snoop's budget is spent each of them
can still take 6 cycles of the coherence port ahead of it: 2 for a forced
lookup that a word write sends back and 4 for a lookup that reads the line.
The budget is spent in the first cycle *c* of the answer time in which *c*
plus 6 times the number of other snoops held in cycle *c* is at least 23, and
it stays spent. A snoop counts as held from the cycle after the one in which
it is accepted until the cycle in which the L2 accepts its response's last
transfer, so the count of a cycle never depends on the snoop input of that
cycle. A lookup that the coherence port takes in or after that cycle
is forced, and the port performs it in the next cycle. So a snoop alone has
its last lookup that a hold may send back in cycle 23, and a snoop that meets
three other snoops has its last one in cycle 5.

From the cycle before a snoop's budget is spent (counted with the snoops held
in that cycle) until a lookup of that snoop is performed without being sent
back, the coherence port takes no victim, way-flush or atomics request. Store
buffer ownership checks, which read no line and lock none, still go. While
any snoop whose budget is spent waits for its lookup, the L1 picks no snoop
whose budget is not yet spent. A snoop that was picked before and waits in
the request register is still taken, so at most one lookup of a snoop with
budget left is performed in that time. A snoop accepted in cycle *a* is
looked up after every snoop whose budget is spent by cycle *a* + 1, its
first cycle held, for as long as that snoop waits for its lookup. Those
budgets counted the new snoop for one cycle at most, so it must not take the
port ahead of them. No other request can then hold the read stage or take a
line lock ahead of a forced lookup, and no snoop that the budget did not
count goes ahead of one.

Store buffer entries obey the budget too. From the cycle before a snoop's
budget is spent (counted as above) through the cycle in which the coherence
port answers a lookup of that snoop that is not sent back, the data cache
accepts no word of a store buffer entry that has not yet written a word, in
any set. The port answers a lookup in the cycle after it, or, when the lookup
reads the line, in the second cycle after the line's second row is read. The
entry that has written some of its words goes on. An entry of another set
must be stopped too, because once it has written a word it takes its data
macros ahead of the snoop's line read. The stop begins one cycle early
when the L2 held off the snoop response channel or a snoop was answered in
the cycle before.

A store buffer entry that has written some of its words and not all is a
write under way, until the merge write of its last partial words. Its
remaining words and merge writes take their macros ahead of loads and
coherence reads, and they are accepted through lookups, ownership checks and
the losses of other lines in its set. A lookup never takes the line of a
write under way, because the store buffer busy line sends back every lookup
that would change it. A coherence read waits for a write under way in its
way or on its macro groups. No entry that has not yet written a word starts
in a way or on a macro group that the coherence port reads or waits to read, and while the stop above holds for any
snoop, no such entry starts in any set, so a line read never waits for a
write that started after the stop began. Only a fill beat that the L1 has
already accepted goes ahead of a write under way, and the response hold-off
below ends such beats before a snoop's budget is spent.

Response hold-off
^^^^^^^^^^^^^^^^^

Fill beats are not buffered. To keep them away from a write under way and
from the line read of a forced lookup, the L1 holds off the response channel
while a snoop nears the end of its budget. ``l2_rsp_ready_o`` comes from a
register. It is low in cycle *t* + 1 when, in cycle *t*, a snoop that the L1
holds waits for its lookup or for the port's answer to it, the answer cycle
included, and either its budget is spent or *c* + 2 + 6 (*n* + *a*) is at
least 23. Here *c* is the snoop's answer time up to cycle *t*, counted as
under Snoop answer time, so a hold-off of the snoop response channel in cycle
*t* itself does not lower *c*. The number of other snoops held in cycle *t*
is *n*, and *a* is 1 when the L1 accepts a snoop in cycle *t* and 0
otherwise. The hold-off therefore begins by the cycle before the budget is
spent. The exception is a budget spent by a snoop accepted in the cycle
before, which happens only for budgets spent by cycle 22, and the hold-off
then begins in the cycle in which the budget is spent.
``l2_rsp_ready_o`` is never low in the cycle after the L1 accepted a beat
with ``last`` low, except in a reset, so the two beats of a response always
go through together and no snoop ever waits on a held beat. The last beat
accepted before the hold-off is written by the cycle in which the budget is
spent, or one cycle later in the exception.

The channel is held off for a line lock as well. ``l2_rsp_ready_o`` is low
in cycle *t* + 1 when an AMO, LR or SC holds its line in cycle *t* (see Line
lock), again except in the cycle after a beat with ``last`` low. The op's
line read and word write wait for every fill beat in their way, so without
this hold-off the L2 could keep the line locked for as long as it sends fills
into that way.

The L2 sees the hold-off as ordinary backpressure. Snoops that the L2
presents during a hold-off can keep it going. Four snoops of lines in E or
M, each presented as soon as a snoop slot is free, keep the coherence port
busy with lookups and line reads, and in every cycle one of them, at cycle 3
or later of its answer time with three other snoops held, waits for its
lookup or line read. The channel then stays held off for as long as the L2
goes on. The L2 therefore presents no new snoop while a response has waited
40 cycles, and every held snoop is answered within 40 more cycles. A line
lock that holds the channel off at that point lasts at most 12 cycles, and
the channel opens by the second cycle after its end, so a response is
accepted at most 93 cycles after it was first presented. The L2 can check
the rule from its own channels and the dispatch, kill and ``amo_done_o``
ports. In every cycle *t* + 1 from the second cycle after reset in which
``l2_rsp_ready_o`` is low, either some snoop presented before cycle *t* has
no response presented by cycle *t* and met the condition above in cycle *t*,
or an AMO, LR or SC accepted on the dispatch port before cycle *t* was
neither killed nor answered on ``amo_done_o`` before cycle *t*.

Forced lookups
^^^^^^^^^^^^^^

While a snoop waits for its lookup, the store buffer entry of its line that
is offered or partly written takes the data macros ahead of loads from the
next cycle on.

Once the budget is spent, the snoop is looked up with a force flag. Every hold
obeys the flag: the after-fill hold and the reservation let the snoop take
the line, and the store buffer busy line no longer holds it for an entry that
has not yet written a word. A forced snoop that takes the reserved line ends
the reservation, and an SC that performs after that fails. Only a word write
that is already under way can still send a forced lookup back. The table
gives the cycle *E* in which each write is no longer under way, for a forced
lookup sent back in cycle *L*, where the budget is spent in cycle *c*.

.. list-table:: Word writes that delay a forced lookup
   :header-rows: 1

   * - write under way
     - no longer under way
   * - a store buffer entry of the line that has written some of its words
     - in the cycle after its last word is written, or after the merge write
       of its last words when they are partial. From its first word on,
       the store buffer offers the entry in every cycle ahead of every other
       entry until each of its words is taken, including a word that a store
       added in the cycle in which the entry was chosen. A remaining word is
       refused only while a fill beat is written or a merge of the entry's
       own earlier word holds its macro, and the store buffer presents a
       refused word again in the next cycle. The entry takes its words one
       offer a row, and a partial word is read and merged in one cycle and
       written in the next, so its last words are taken by 3 cycles after
       the later of its first word and the last fill beat, and *E* follows
       at most 2 cycles after that. The entry wrote its first word by cycle
       *c* - 2, because no entry starts from the cycle before the budget is
       spent, and no fill beat is written after cycle *c*. So *E* is at most
       *c* + 5.
       When a snoop accepted in cycle *c* - 1 spent the budget, which happens
       only for *c* up to 22, fill beats can be written up to cycle *c* + 1,
       so *E* is at most *c* + 6 and never later than cycle 28.
   * - an AMO or SC whose read of the line has been answered in cycle *A*
     - *E* = *A* + 3, because the word is written in cycle *A* + 2. The
       port takes no atomics request from the cycle before the budget is
       spent, so the op's request was taken by cycle *c* - 2, or by *c* - 1
       when a snoop accepted in cycle *c* - 1 spent the budget, which happens
       only for *c* up to 22. Its read is answered 5 cycles after the take,
       and one cycle later for every cycle in which a row of the read waits
       for a fill beat or a held merge on its macro group. No fill beat is written
       after cycle *c*, and a held merge waits only for fill beats, so the
       rows are read by cycle *c* + 3 and *A* is at most *c* + 5. *E* is
       therefore at most *c* + 8, or *c* + 9 when the fill beats end one
       cycle later, and never later than cycle 31. Lookups and line losses
       never refuse the word, and no fill beat or held merge is left when
       it is offered (see Line lock). Only the rows of a line read on its
       way or macro group can refuse it, in cycles *A* + 2 and *A* + 3, when
       the port performed that read's lookup in cycle *A* or *A* + 1. The
       port performs no lookup of the locked line before cycle *A*, and a
       lookup of it in cycle *A* or *A* + 1 keeps such a read off the port,
       so when the lock sends a forced lookup back, the word is written in
       cycle *A* + 2.
   * - an LR whose read of the line has been answered in cycle *A*
     - *E* = *A* + 2, when its reservation is set, and the forced snoop then
       takes the line

A forced lookup that a write sends back is performed again in cycle *E* + 2,
and not before cycle *L* + 3. No new word write of the line can start before
it. The coherence port takes no atomics request while the snoop waits, the
store buffer is empty while an AMO, LR or SC holds its line and takes no
store before ``amo_done``, and no store buffer entry starts while the
snoop's stop of new entries holds. So a forced lookup is sent back at most
once, and the second one always takes the line.

A snoop whose budget is not yet spent can be sent back by more than one entry
of its line. From the cycle in which the entry that sent it back is no longer
under way, the data cache accepts no word of a later entry of the line until
a snoop lookup of the line is served or the line has left. A later entry can
still start before that, in the cycle in which the holding entry's last words
are taken (under TSO as a later rank of the same offer) or while the merge
write of those words is pending. It then sends the snoop back again, which
costs hold budget only.

Held snoops on several lines that store buffer entries are writing wait
separately. The coherence port follows the entry of each such line in a wait
register of its own, one for each snoop slot, so each snoop waits for the one
entry of its own line only.

Fills that meet a snoop
^^^^^^^^^^^^^^^^^^^^^^^

A snoop that finds the line with a WriteBack or Evict outstanding is answered
I without data and meets no hold. A snoop to a line whose fill is being
written waits for the fill before its lookup, from the cycle after the fill's
first beat until the cycle after ``fill_done``. When the L2 sends the snoop
after the fill, it presents the snoop only after the fill's last beat, so the
wait ends within the first 4 cycles of the budget. When the L2 sends the fill
after the snoop, the fill's first beat is accepted by cycle *c* - 2 at the
latest, because of the hold-off, and the fill's two beats and its install
end the wait by cycle *c* + 3. When a snoop accepted in cycle *c* - 1 spent
the budget, the hold-off begins only in cycle *c*, so the first beat can
come in cycle *c* - 1 and the wait ends by cycle *c* + 4. This happens only
when *c* plus 6 for every other snoop held in cycle *c* - 1 is at most 22,
and the new snoop is looked up after this one, so its port share covers the
extra cycle. A miss of the snoop's line that found the line already in E or
M completes without beats, but it takes the install stage after any last
beat of that cycle, so the wait for it ends by cycle *c* + 4 as well. A fill
that starts during the hold-off cannot exist, so no fill of the snoop's line
is waited for later than that. No store buffer entry or atomic op has a
write under way on a line that is being filled, so the forced lookup then
takes the line.

Worst case
^^^^^^^^^^

The worst case puts every part at its limit for a snoop alone, whose budget
is spent in cycle 23. The budgets of stacked snoops are shorter by the port
share of every snoop that goes ahead, which covers those snoops' lookups and
line reads, so the same count holds for each of them.

.. list-table:: Worst-case answer time
   :header-rows: 1

   * - part
     - cycles
     - cycles of the answer time
     - bounded by
   * - input wait (the snoop is accepted when presented)
     - 0
     -
     - four snoop slots, four snoops outstanding at most
   * - hold budget, including the snoops served ahead of this one
     - 24
     - 0 to 23
     - the budget rule
   * - return of the last refusal and the forced lookup
     - 3
     - 24 to 26
     - a refused snoop is picked again when its answer returns, and the
       port takes no other client's read while the snoop waits
   * - end of the write under way (*E* at most *c* + 5 = 28) and the
       repeated lookup
     - 4
     - 27 to 30
     - the write priority and the response hold-off
   * - line read, answer and response register
     - 5
     - 31 to 35
     - the read stage, which no fill beat enters after the hold-off, no
       store buffer entry starts to write into during the stop, and a write
       under way from before the stop holds no later than cycle 28
   * - both data beats
     - 2
     - 36 and 37
     - the snoop response channel
   * - total
     - 38
     - answer time 37
     -

A forced lookup that waits for the fill of its own line instead is taken in
cycle *c* + 4 = 27 and answered by cycle 35. An AMO or SC write ends by cycle
31 when fill beats and a held merge keep the op's line read waiting until
cycle *c* + 1, and the snoop then answers by cycle 40, the limit itself.
Without such waits the write ends by cycle 29 and the answer comes by cycle
38. Only the cycles in which the
L2 holds off the snoop response channel are left out of the count, and the
count holds whatever fills, loads, coherence requests and store buffer
entries the L1 has in flight.

After-fill hold
~~~~~~~~~~~~~~~

A line that another hart writes often could be taken by a snoop after every
fill before the requester that missed on it has used it. To avoid this
starvation, a fill that ends without an error and had waiting requesters
opens a hold on its line, and a snoop to that line waits while the hold is
open. The hold is tied to the requesters that waited on the MSHR:

.. list-table::
   :header-rows: 1

   * - requester waiting on the MSHR
     - released when
   * - loads merged on the miss
     - they have been replayed once through a load pipe; they replay ahead of
       every other load, and the release is taken 12 cycles after the fill,
       which covers 16 merged loads at two a cycle
   * - a store buffer entry that asked for ownership
     - the entry starts writing the line, after which the rule for a line that
       a store buffer entry is writing applies
   * - an AMO, LR or SC
     - the atomics unit's lookup of the line is answered without retry, after
       which the line lock or the reservation applies; merged loads are
       released with it
   * - no requester left (prefetch only, or every store dropped)
     - at once

The hold closes when every requester is released, and never later than
12 cycles after the fill. A snoop waits for it at most 12 cycles of its own,
and only while its hold budget lasts. Because the hold of an atomic op ends
when the line lock or the reservation begins, it is never added to their
waits. A fill that ends in an error opens no hold.

For the same 12 cycles after such a fill, the filled way is not chosen as a
victim for another miss of its set. Without this, two store buffer entries in
TSO order, or a store and a load, whose lines share a set with one enabled way
could take the line from each other forever.

Atomics and cache-block operations
----------------------------------

AMO, LR and SC are performed one at a time at the head of the SQ. The
address operation on a load pipe only translates and checks the address. The
op performs once all of these hold: its SQ entry is the oldest, the core has
committed it, its store data has arrived (AMO and SC), and the store buffer
is empty, in both memory models. Because the core commits the op only at the
head of the ROB, every older load has retired and every older store is in
the L1 when it performs, so ``rl`` needs no further action. The op then
obtains its line in E or M (ReadUnique for a line in I, Upgrade for a line in
S), reads it, and for AMO and a successful SC writes the new word. From the
cycle after ``amo_done_valid_o`` its SQ entry is free, and
``dispatch_ready_o`` counts it. The core presents no store data for the op
from that cycle on, because a faulting op can answer before its data was
sent. The core commits no younger store before it has seen ``amo_done``.

The op's miss asks the MSHRs for its line in every cycle until it is
accepted, and merges into a live MSHR of the line. A new line is refused in a
cycle in which a load pipe or the store buffer asks for the same line as a new
line, and the op merges into their MSHR when it asks again. It is also refused
while the free MSHRs under the active limit do not outnumber the distinct new
lines that the load pipes and the store buffer ask for in that cycle, whether
or not those are granted. The op never shares a new MSHR with another request
of its cycle.

.. list-table:: Results on ``amo_done_o``
   :header-rows: 1

   * - op
     - ``data``
     - memory after the op
   * - AMO ``.D``
     - the old 64-bit value
     - *op*\ (old, rs2)
   * - AMO ``.W``
     - the old 32-bit value, sign extended
     - the 32-bit *op*\ (old, rs2[31:0]); the other word of the doubleword is
       unchanged
   * - LR
     - the loaded value (``.W`` sign extended)
     - unchanged; the reservation is set
   * - SC, success
     - 0
     - rs2 (``.W``: rs2[31:0])
   * - SC, failure
     - 1
     - unchanged
   * - any, fault
     - 0, with ``fault`` and ``tval`` (the virtual address)
     - unchanged

MIN and MAX compare as signed numbers and MINU and MAXU as unsigned numbers
of the access size. ``amo_done_o.rob`` names the op. A result is presented for
one cycle and every AMO, LR and SC that is not killed gets exactly one.

A faulting AMO, LR or SC never performs. Its fault is reported on
``amo_done_o`` when its SQ entry is the oldest, whether or not it has been
committed. The core then kills it (``inclusive``), or commits it, in which
case the SQ entry leaves without performing. When the core commits the op in
the cycle before its ``amo_done_valid_o`` or later, the result does not free
the entry. It is then free from the second cycle after the later of the
commit and ``amo_done_valid_o``, or from the cycle after a kill that covers
it. The faults, in priority order, are:

.. list-table::
   :header-rows: 1

   * - condition
     - LR
     - AMO, SC
   * - address not aligned to the access size
     - ``EXC_LOAD_MISALIGNED``
     - ``EXC_STORE_MISALIGNED``
   * - page fault
     - ``EXC_LOAD_PAGE``
     - ``EXC_STORE_PAGE``
   * - PMP denies the access, or the PMA region is missing, not cacheable,
       or lacks the atomic attribute (or readable for LR, writable for AMO
       and SC)
     - ``EXC_LOAD_ACCESS``
     - ``EXC_STORE_ACCESS``

If the L2 answers the ReadUnique or Upgrade of a committed AMO, LR or SC with
an error, the op writes nothing and ends with ``EXC_LOAD_ACCESS`` (LR) or
``EXC_STORE_ACCESS`` (AMO, SC) on ``amo_done_o``, and ``bus_err_valid_o``
pulses for its line as for a store buffer entry.

Ordering
~~~~~~~~

An AMO, LR or SC holds younger loads of the same hart until its SQ entry has
left the SQ, in these cases:

.. list-table::
   :header-rows: 1

   * - op
     - RVWMO
     - TSO
   * - AMO
     - with ``aq``
     - always
   * - LR
     - always
     - always
   * - SC
     - with ``aq``
     - with ``aq``

An LR holds younger loads even without ``aq``, because it reads its line only
at the SQ head and a younger load of the same location must not read an
older value. An SC with ``aq`` holds them until it has succeeded or failed,
so two harts that each run LR, SC.aqrl and a load of the other's location
never both see their SC succeed and both loads return the initial value.

A younger load that overlaps an AMO or SC never takes data from it. When the
op is the youngest older store that overlaps the load, the load waits until
the op has left the SQ and then reads the L1, so it returns the value the op
wrote (or the old value after a failed SC). A younger store between them that
holds every byte of the load forwards as usual. If the load performed
before the op's address was known, it is named on ``replay_rob_o`` as for a
store.

Line lock
~~~~~~~~~

From the read of its line until its word is written, an AMO or a successful
SC holds the line, at most 12 cycles. A forced snoop waits only for a word
write under way, which is written 2 cycles after the read's answer (see Snoop
answer time). An LR holds its line in the same way from its read until its
reservation is set. The read is the coherence port's lookup of the op's line,
and the lock starts in that cycle. A read that does
not find the line in E or M ends the lock in the cycle of its answer, and the
op asks for ownership through an MSHR and reads the line again, so no lock is
held while an Upgrade or ReadUnique is outstanding. A snoop, eviction
or way flush of the held line is retried at the coherence port and served
after the write. No request from another client changes the line in between,
so the read and the write are atomic. A forced snoop can meet the lock
before the read's answer when the op's request was taken just before the
port closed for the snoop, and the lock then ends by cycle 31 of the snoop's
answer time (see Snoop answer time).
While a snoop whose budget is spent waits for its lookup, the coherence port
takes no AMO, LR or SC request, so no lock starts between the end of a
snoop's budget and its forced lookup, and the lock delays a forced snoop by
one repeat at most (see Snoop answer time).

While the lock is held, the L1 holds off the L2 response channel (see
Response hold-off), so no fill beat is written after cycle *R* + 2 of a lock
that starts in cycle *R*. The word is accepted through every lookup and every
line loss, because no lookup changes the locked line. Only a line read of the
coherence port on the word's way or macro group can refuse it, in the cycles
in which its rows are read. The port takes no request while a
line read is under way, and while a lock is held a way flush waits for the
end of the previous line's read as well, so only one line read can follow
the op's read before the word is written. The longest lock starts in cycle
*R* and lasts 12 cycles:

.. list-table:: Longest line lock
   :header-rows: 1

   * - cycle
     - event
   * - *R*
     - the coherence port looks the op's line up and the lock starts. The
       first beat of a fill into the op's way is accepted
   * - *R* + 1, *R* + 2
     - the two beats are written into the op's way. The second is accepted
       in *R* + 1, because the channel is never held off between the beats
       of a response, and it is the last transfer before the hold-off
   * - *R* + 3
     - a merge write in the op's way that waited for the beats is written
   * - *R* + 4, *R* + 5
     - the op's two rows are read
   * - *R* + 6
     - the port is idle, because no request is presented
   * - *R* + 7
     - the op's read is answered, and the port takes the next request, for
       example a snoop of an M line in the op's way or in the other way of
       its macro groups
   * - *R* + 8
     - that request is looked up
   * - *R* + 9, *R* + 10
     - the word is offered and refused by the two rows of that request's
       line read
   * - *R* + 11
     - the word is written in the last cycle of the lock

Without fill beats the answer comes in cycle *R* + 4 and the word is written
by *R* + 8. A snoop lookup of the locked line in the cycle of the answer or
the next one keeps such a line read off the port, so when the lock sends a
snoop back, the word is written 2 cycles after the answer (see Snoop answer
time).

Reservation
~~~~~~~~~~~

The hart has one reservation: a valid bit, a 64-byte line address and a
window counter. An LR sets it on the line it reads and starts a window of 64
cycles. The reservation is valid from the cycle in which the LR's result is on
``amo_done_o``, and the window covers that cycle and the 63 after it. SC
succeeds only if the reservation is valid and its line is the SC's line when
the SC performs. Any size of SC in the line matches.

The line is held from the LR's read on. The LR's line lock covers the cycles
from its read until the reservation is set, and the reservation's resistance
follows without a gap. A snoop that the coherence port looks up after the
LR's read therefore finds the line held, and a snoop looked up before it takes
the line, so the LR misses and reads the line again after its fill.

During the window the reservation resists the loss of its line. A snoop to
the reserved line is held for at most 8 cycles, counted from the first cycle
in which a snoop to that line is refused, and never past the snoop's hold
budget. If the SC performs within that time the snoop is served after it,
otherwise the snoop is then served and the reservation is cleared. An LR
that sets the reservation again on the same line keeps the count, so a
refused snoop is never held twice. An SC that
starts after the reservation has let a held snoop go fails. Victim selection
skips the reserved line, and a way flush of it waits, until the window closes
or a held snoop has been served. After the window no request waits for the
reservation, but the reservation stays valid until one of the events below
clears it. An SC that performs late therefore succeeds when no such event has
come, and fails when a snoop has taken the line in the meantime. A line that
a way flush or a victim eviction takes is gone from that lookup on, and its
WriteBack or Evict can reach the L2 port after the result of the SC
that failed because of it.

A way flush never holds up an AMO, LR or SC. An SC that was accepted on the
dispatch port before the apply is older than the change and runs under the old
settings, even though the apply has stopped dispatch. If it performs while the
window is open, it performs on its reserved line before the flush takes that
line, and it can succeed, so a reconfiguration that arrives between an LR and
its SC does not break the pair. Once the window has closed, the flush may take
the line and clear the reservation, and an SC that performs after that fails.

.. list-table:: Events that clear the reservation
   :header-rows: 1

   * - event
     - note
   * - SC, whether it succeeds or fails
     - a failing SC writes nothing
   * - another LR
     - the new LR sets the reservation on its own line
   * - SnpToInvalid of the line, or SnpToShared that takes it from E or M
     - held as described above while the window is open
   * - eviction of the line, or a CBO.CLEAN, CBO.FLUSH or CBO.INVAL of it
     - the eviction waits while the window is open
   * - way flush of the line's way
     - the flush waits while the window is open, and an older SC performs
       first as described above
   * - a kill that covers the LR that set the reservation, while the LR is
       at the SQ head
     - a kill of younger ops leaves the reservation valid
   * - an apply that changes the memory model
     - applied in the cycle of ``cfg_apply_ack_o``
   * - reset
     -

A store or an AMO by the hart itself to the reserved line does not clear the
reservation. An SC without a valid reservation for its line
fails without accessing the L1.

The reservation belongs to the LR that set it, so a kill of younger ops (a
misprediction after the LR) leaves it valid for the SC on the refetched path.
A kill that covers the LR while the LR is still at the SQ head clears it, also
in the cycle in which the LR would have set it. An LR performs only after it
has been committed and the core never kills a committed op, so in normal
operation no kill clears the reservation.

A snoop that takes the reserved line after the window ends the reservation in
the cycle in which the L1's coherence port accepts the snoop for its lookup.
An SC that checks its reservation in or after that cycle fails, and an SC
that checked before it can succeed. The SC's check is the lookup of its own
line on the same port, so the two are ordered there. A successful SC holds
its line from that lookup until its write, and the snoop is served after the
write.

The SC's result and the snoop's response may appear on the ports in either
order. At the ports you see the following:

.. list-table:: SC result against a snoop that takes the reserved line
   :header-rows: 1

   * - ``amo_done_o`` of the SC
     - SC result
   * - before the snoop's transfer on the snoop channel
     - success or failure, as the other rules decide
   * - from the snoop's acceptance to its response on ``l2_snp_rsp_valid_o``
     - success or failure
   * - after the snoop's response
     - failure

Cache-block operations
~~~~~~~~~~~~~~~~~~~~~~

CBO.CLEAN, CBO.FLUSH and CBO.INVAL are issued on the store pipe and report
their address operation on ``st_done_o``. After commit each becomes a store
buffer entry of its own. Its line operation starts when it is the oldest
entry of the store buffer and every older store has been written, and every
younger store to any line writes after it. The line operation acts on the
line's L1 state at that time:

.. list-table:: Line operations by L1 state
   :header-rows: 1

   * - op
     - M
     - E
     - S
     - I
   * - CBO.CLEAN
     - WriteBack, line invalidated
     - nothing
     - nothing
     - nothing
   * - CBO.FLUSH, CBO.INVAL
     - WriteBack, line invalidated
     - Evict, line invalidated
     - Evict, line invalidated
     - nothing

A cleaned dirty line is invalidated too, because the L2 port has no request
that writes a line back and leaves it in the L1. CBO.INVAL is performed as
CBO.FLUSH, the outcome that the Zicbom specification gives when the
invalidate is carried out as a flush, so dirty data is never discarded. A line
operation waits while a live MSHR (a fill or an Upgrade) targets the line, and
while the line is held by an AMO lock or an open reservation window. A miss
to the line after the operation is held until the L2 has acknowledged the
WriteBack or Evict.

CBO.ZERO is a store of 64 zero bytes to the line and behaves as any other
store. The permissions that each CBO needs are given in Faults and
permissions, and every CBO fault is a store fault. The enable bits that decide
whether CBO instructions are legal belong to the core.

Prefetch
~~~~~~~~

PREFETCH.R and PREFETCH.W (``MOP_PREFETCH`` with ``prefetch_write`` clear or
set) write back zero on ``ld_wb_o`` with no fault, four cycles after issue,
whatever happens to the prefetch. On an L1 miss a prefetch allocates an MSHR
only when at least two MSHRs are free under the active limit. The MSHR sends
ReadShared for PREFETCH.R and ReadUnique for PREFETCH.W. A prefetch does
nothing when the line is present in any state, when an MSHR for the line is
live, when fewer than two MSHRs are free, or when translation misses or the
access would fault.

Configuration
-------------

Software writes the shadow registers through the register port, then raises
``cfg_apply_req_i``. The LSU stops dispatch, waits for what the change needs,
writes the active set in one cycle and pulses ``cfg_apply_ack_o`` with the
status. ``cfg_apply_req_i`` must stay high until the acknowledge and go low for
at least one cycle before the next request.

.. list-table:: Register port
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cfg_req_valid_i`` / ``cfg_req_ready_o``, ``cfg_req_i``
     - in / out
     - write flag, byte address, 32-bit write data
   * - ``cfg_rsp_valid_o``, ``cfg_rsp_rdata_o``
     - out
     - read data, one cycle after the read was accepted
   * - ``cfg_apply_req_i``
     - in
     - apply request, held until acknowledged
   * - ``cfg_apply_ack_o``, ``cfg_apply_status_o``
     - out
     - one-cycle acknowledge with ``APPLY_OK`` or ``APPLY_REJECTED``

.. list-table:: Registers
   :header-rows: 1

   * - offset
     - name
     - bits
     - reset
   * - 0x00
     - MODEL
     - [0] 0 RVWMO, 1 TSO
     - 0
   * - 0x04
     - CTRL
     - [0] forwarding disable, [1] dependence prediction disable
     - 0
   * - 0x08
     - LQ_LIMIT
     - [6:0] LQ entries available to dispatch
     - ``LQ_DEPTH``
   * - 0x0C
     - SQ_LIMIT
     - [5:0] SQ entries available to dispatch
     - ``SQ_DEPTH``
   * - 0x10
     - MSHR_LIMIT
     - [3:0] MSHRs available to new misses
     - ``MSHR_COUNT``
   * - 0x14
     - WAY_ENABLE
     - [7:0] one bit per way; bits at and above ``NUM_WAYS`` read zero
     - all built ways
   * - 0x20 to 0x34
     - ACTIVE_*
     - read-only copies of the active set, in the order above
     - as above
   * - 0x40
     - STATUS
     - [0] apply in progress, [1] last apply rejected
     - 0
   * - 0x44
     - BUILD
     - [7:0] ``LQ_DEPTH``, [15:8] ``SQ_DEPTH``, [23:16] ``MSHR_COUNT``,
       [31:24] ``NUM_WAYS``
     - build values

A read returns the value that the register holds in the cycle in which the
read is accepted. Only the offsets in the table are registers, and every
other address, an unaligned one included, is unknown. A write to a read-only
or unknown address is ignored, and an unknown address reads zero. Bits of
WAY_ENABLE at and above ``NUM_WAYS`` are dropped when written.

Apply point
~~~~~~~~~~~

Call *t* the first cycle in which ``cfg_apply_req_i`` is high while no apply
is in progress. The shadow set is sampled in cycle *t*, so register writes
accepted after *t* belong to the next apply. Ops accepted on the dispatch port
in or before cycle *t* are older than the change and run under the old
settings. ``dispatch_ready_o`` is zero from *t+1* up to and including the
cycle before the acknowledge, and ops accepted in or after the acknowledge
cycle are younger and run under the new settings. The active set is written in
the cycle before the acknowledge, so ACTIVE_* and every unit read the new
values from the acknowledge cycle on.

STATUS bit 0 reads one from *t+1* through the acknowledge cycle. The
acknowledge of an accepted apply carries ``APPLY_OK`` and clears STATUS bit 1.

Each field waits for what its change needs, and an apply that changes several
fields waits for all of them and then writes them together. A field written
with its active value counts as unchanged.

.. list-table:: What each change waits for
   :header-rows: 1

   * - change
     - before the active set is written
     - older ops
     - younger ops
   * - memory model, RVWMO to TSO or TSO to RVWMO
     - the LQ, SQ and store buffer are empty: every older load has retired
       and every older store has drained to the L1
     - ran and drained under the old model
     - run under the new model
   * - forwarding disable
     - nothing
     - keep forwarding; each load keeps the setting it was dispatched with,
       also one whose forwarded value is still in flight
     - never forward; a load that overlaps an older store waits until the
       store has drained and reads the L1
   * - forwarding enable
     - nothing
     - keep the disable they were dispatched with
     - may forward
   * - dependence prediction disable or enable
     - nothing
     - keep the predictor lookup made at their dispatch
     - look up the predictor only if enabled
   * - LQ or SQ limit reduced
     - the occupancy of that queue is at or below the new limit
     - keep their entries, including entries beyond the new limit
     - are accepted only while the occupancy is below the new limit
   * - LQ or SQ limit raised
     - nothing
     - unaffected
     - may use the larger limit
   * - MSHR limit reduced
     - the number of MSHRs in use is at or below the new limit; new MSHRs
       are capped at the new limit from *t+1*, also for older ops
     - misses already holding an MSHR keep it
     - capped at the new limit
   * - MSHR limit raised
     - nothing
     - capped at the old limit until the acknowledge
     - may use the larger limit
   * - way disabled
     - every line of the way has been flushed (see the way flush below); the
       way leaves victim selection from *t+1*
     - may still hit lines of the way that the flush has not reached, and a
       fill already bound for the way completes before the flush takes the
       line
     - never hit in the way and never fill into it
   * - way enabled
     - nothing; the way holds no valid line
     - never fill into the way
     - may fill into the way

An apply is rejected when, after the masking above, WAY_ENABLE of the shadow
set has no bit set or a limit is zero or above its build size. A rejected
apply changes no active field and never stops dispatch. Its acknowledge comes
in cycle *t+1* with ``APPLY_REJECTED``, and STATUS bit 1 stays set until the
next accepted apply. The shadow registers keep the values that were written.

Way flush
~~~~~~~~~

A way disable walks every set of each leaving way, in set order, and presents
one (set, way) a cycle to the L1's coherence port. Several lines are in
flight at once. The number is bounded by the free entries of the writeback
buffer and of the 16-entry WriteBack and Evict tracker, so the L1 never has to
refuse a line that the flush has dropped. The flush takes each line out of the
L1 as a victim would:

.. list-table:: Flush of one line
   :header-rows: 1

   * - line state
     - L2 requests
   * - M
     - one WriteBack with two beats
   * - E or S
     - one Evict
   * - I
     - none

The acknowledge is given once every line of the leaving ways has been
invalidated and its WriteBack or Evict has been queued. WriteBacks and Evicts
may still await their L2 acknowledge at that point, and a miss to such a line
waits for it as after any release. Lines of the flushed ways leave the L1 in
no particular order on the request channel.

The flush passes a line only when nothing else is using it:

.. list-table:: Lines the flush waits at
   :header-rows: 1

   * - line
     - what the flush does
   * - the set and way have a live MSHR (a fill into the way, or an Upgrade of
       an S copy in it)
     - waits until the MSHR has finished, then flushes the line it installed
   * - a store buffer entry is writing the line, or an AMO holds it
     - waits until the write or the AMO ends, then flushes it
   * - a store buffer entry owns the line but is not writing it
     - flushes it; the entry loses ownership and asks again when it next
       drains, which brings the line into an enabled way
   * - an LR reservation is set on the line
     - waits while the window is open and then flushes it and clears the
       reservation (see Reservation for the SC that performs in between)

Snoops keep priority over the flush on the coherence port. A snoop to a line
that the flush has not reached is answered from its state, and a snoop to a
line that the flush has released is answered I without data while its
WriteBack or Evict is outstanding. Every snoop is answered within 40 cycles
during a flush as at any other time.

With one fully dirty way of 128 lines and the L2 answering in 30 cycles, a way
disable completes within 600 cycles of *t*. A memory model change completes
within 150 cycles of the drain of the last older committed store, when the
older loads have already retired.

The drain before a memory model change is bounded by the stores that are
already in the SQ and the store buffer, because dispatch is stopped from
*t+1* and only older stores can still be committed. How long it takes
depends on the L2 latency and on snoops to the lines of those stores.

Reset during an apply
~~~~~~~~~~~~~~~~~~~~~

A reset abandons an apply or a flush in progress without an acknowledge. The
active and shadow sets return to their reset values, and the L1 holds no line
afterwards, so WriteBacks and Evicts that were queued and not yet sent are
lost with the rest of the L1 contents. Software repeats the apply after reset.

Reset
-----

Reset clears all control state, invalidates every L1 line, empties every queue
and sets the active and shadow configuration to the reset values above. The
first cycle after reset is the first cycle in which ``rst_ni`` is high, and
the rising edge of ``clk_i`` at its end is the first to sample ``rst_ni``
high. While ``rst_ni`` is low and in that first cycle, every ready output
(``dispatch_ready_o``, ``ld_issue_ready_o``, ``st_issue_ready_o``,
``std_ready_o``, ``sfence_ready_o``, ``walk_fill_ready_o``,
``l2_rsp_ready_o``, ``l2_snp_ready_o``, ``cfg_req_ready_o``) is low and no
valid output is high. From the second cycle after reset the LSU accepts
transfers, and the first load sees an empty cache and misses. The reset does
not rely on RAM contents. The L2 must treat the L1 as holding no line after
a reset. Snoops that the L1 accepted before the reset are discarded without a
response, and the L2 must count each of them as answered I without data.

A reset also closes every transaction on the coherent port. From the first
cycle in which ``rst_ni`` is low, the L2 presents no response that it owed
the L1 before the reset. This covers a response held off by the L1, the one
being presented, and the second beat of a response whose first beat was
accepted, and it is the one case in which ``l2_rsp_valid_i`` may fall before
the transfer. The L2 treats every request of the L1 as closed without a
response, and it drops the first beat of a WriteBack whose second beat was
not sent. The L1 then never sees a response for a transaction ID that it
used before the reset, even after it has used the ID again.

Load ordering
-------------

A load performs when its value is read from the cache or forwarded in E4. The
LSU lets loads perform out of order and replays the ones that the active model
would not allow, as the lost-line rules below state. In addition, a load is
held before it performs while an older operation in the table below is
pending. A held load is replayed internally once the hold ends, so only its
latency changes.

.. list-table:: Holds on younger loads
   :header-rows: 1

   * - older operation
     - model
     - younger loads are held until
   * - ``MOP_FENCE`` with any predecessor and successor sets, ``MOP_FENCE_TSO``
     - both
     - the fence has committed and every older store has drained from the
       store buffer to the cache
   * - ``MOP_AMO`` with ``aq``
     - RVWMO
     - the AMO has performed
   * - ``MOP_AMO``
     - TSO
     - the AMO has performed
   * - ``MOP_LR`` with ``aq``
     - both
     - the LR has performed
   * - ``MOP_SC`` with ``aq``
     - both
     - the SC has performed or failed
   * - a store that the dependence predictor names for the load
     - both
     - the store's address is known, or it has left the store queue

The memory models need the fence hold only for a successor set that contains
R, and FENCE.TSO orders loads only behind older loads. The LSU holds younger
loads behind every fence, which both models allow. Closing a store-buffer
epoch orders stores only, so a FENCE W,R holds younger loads until the store
buffer has drained in RVWMO as well as in TSO. An AMO, LR or SC is pending
until it has left the store queue, which happens when it has performed, or
for an SC, failed.

A load that performed and whose line is then invalidated by a snoop, or
downgraded by a SnpToShared, or evicted, before it retires, is replayed as
follows. In TSO it is named on ``replay_rob_o`` when any older load (or AMO,
LR or SC) has not performed. In RVWMO it is named when an older load that has
not performed reads the same line, or has no address yet, which keeps CoRR. A
load that retires in the cycle of the event is not named, because every older
load has performed by then. Each part of a split load is checked on its own.

An AMO, LR or SC counts as performed from the cycle in which its result
without a fault is on ``amo_done_o``. A load is therefore not named for an
event in a cycle by which every older load, AMO, LR and SC has presented its
result on ``ld_wb_o`` or ``amo_done_o``, so you may retire it from the next
cycle on.

Dependence prediction
---------------------

The store-set predictor holds a load back behind the store that it conflicted
with before, so that a store-load pair that causes a replay once does not do
so each time it runs. It changes only latency and the number of replays,
never a value. It is used when the dependence prediction disable bit (CTRL[1])
is clear.

.. list-table:: Tables
   :header-rows: 1

   * - table
     - entries
     - content
   * - store-set ID table (SSIT)
     - 1,024, indexed by PC[10:1] XOR PC[20:11]
     - a valid bit and a 6-bit store-set number
   * - last fetched store table (LFST)
     - 64, one per store-set number
     - the SQ position of the set's youngest dispatched store that is still
       live, or empty

Loads (``MOP_LOAD``) and stores (``MOP_STORE``, ``MOP_CBO``) look up the SSIT
by their ``pc`` at dispatch, in program order within a dispatch group. A store
whose entry is valid becomes its set's last store. A load whose entry is valid
waits for its set's last store if there is one, including a store in an
earlier slot of the same group. Other micro-op types neither look up nor
wait. A store leaves the LFST when its address is written into the SQ, when it
leaves the SQ, or when a kill covers it. A later store in the same SQ slot is
therefore never mistaken for it.

A load that waits is held as the load-ordering table states. The prediction
of a micro-op dispatched in cycle *t* is made in cycle *t+1*, and a load
issued in *t+1* or later is held by it. (The core issues an op in the cycle
after its dispatch at the earliest, because its queue entry is written at the
end of the dispatch cycle.)

When a store address finds a younger performed load that overlaps it (the
case that names the load on ``replay_rob_o``), the oldest such load trains
the SSIT with its PC and the store's PC:

.. list-table:: Training
   :header-rows: 1

   * - load entry
     - store entry
     - result
   * - invalid
     - invalid
     - both take a new set whose number is bits [5:0] of the store's SSIT index
   * - valid
     - invalid
     - the store joins the load's set
   * - invalid
     - valid
     - the load joins the store's set
   * - valid
     - valid, another set
     - both take the smaller of the two numbers

One training is in progress at a time, and a violation found while one is in
progress does not train. A training reads the SSIT on the ports of dispatch
slots 1 and 2, in a cycle in which they are idle or, after three cycles of
waiting, in any cycle, and the micro-ops of those two slots in that cycle are
then not looked up. A micro-op dispatched 8 or more cycles after the
store's ``st_done`` sees the trained entries, so a pair that replayed once is
held from its next dispatch on, unless the entries were cleared since.

Every valid bit of the SSIT is cleared in one cycle every 65,536 cycles,
counted from the end of reset, so that sets made by old conflicts do not hold
loads forever. The LFST is not cleared, and a load already waiting keeps
waiting.

The disable bit takes effect at the apply point like every other setting.
While it is set, no load dispatched after the apply waits on a prediction, no
violation trains, and both tables are held empty. A load dispatched before
the apply keeps its wait. After an apply that clears the bit, the predictor
starts empty.

A kill removes the killed stores from the LFST and the killed loads from the
LQ together with their waits. It leaves the SSIT unchanged. Reset empties both
tables and restarts the clearing interval.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a load and an older store of the same hart to the same bytes
     - the load returns the store's bytes. If the store's address resolves
       after the load performed, the oldest such load is named on
       ``replay_rob_o``
   * - a load whose bytes are not all held by the youngest older store that
       overlaps it
     - the load waits until that store has left the SQ, or its store buffer
       entry has been written into the L1, and then executes again by the
       same rules, so the value is the same as above
   * - a load and a younger store to the same bytes
     - the load never sees the younger store
   * - a load to a line that is invalidated (snoop) or evicted after it
       performed and before it retired
     - TSO: the load is named on ``replay_rob_o`` if any older load has not
       performed. RVWMO: named if an older load to the same line, or an older
       load without an address, has not performed
   * - a snoop in the same cycle as the retirement of the load that read its
       line
     - the load is not replayed
   * - a snoop to a line whose fill is being written
     - the snoop waits for the fill and acts on the new state
   * - a snoop to a line with a request outstanding and no response yet
     - answered from the current state
   * - SnpToInvalid to an S line with an Upgrade outstanding
     - the line is invalidated; the Upgrade's response brings data
   * - a snoop to a line that a store buffer entry is writing or an AMO holds
     - served after the entry's last word or the AMO's write, within the
       40-cycle bound; the buffer takes priority over loads while the snoop
       waits, and later entries of the same line write only after the snoop
       has been answered
   * - snoops held at once on several lines that store buffer entries are
       writing
     - each waits for the entry of its own line only and is answered within
       the 40-cycle bound
   * - a snoop to a line that an AMO or SC holds between its read and write
     - retried and served after the write, at most 12 cycles later
   * - a snoop to the line of an LR between the LR's read and its result
     - retried, then held by the reservation as below
   * - a snoop to the reserved line while the window is open
     - held until the SC performs, at most 8 cycles from its first refusal
       and within the snoop's hold budget; an SC that performs first can
       succeed, otherwise the snoop takes the line and the SC fails
   * - several holds on the line of one snoop (after-fill hold, store buffer
       busy line, reservation, line lock)
     - they share the snoop's one hold budget of 24 cycles, after which only
       a word write under way can delay the snoop
   * - a snoop to the reserved line after the window
     - served at once; the reservation ends when the coherence port accepts
       the snoop, and an SC whose result follows the snoop's response fails
   * - an AMO, LR or SC and older stores of the same hart, any line
     - the op performs after every older store is in the L1, in both models
   * - an AMO or SC and a younger load of the same hart to the same bytes
     - the load returns the value the op left in memory
   * - an LR and a younger load of the same hart
     - the load performs after the LR
   * - a kill while a reservation is valid
     - the reservation stays valid unless the kill covers the LR that set it
   * - a way disable and the reserved line
     - the flush waits until the window closes or a held snoop has been
       served, then evicts the line and clears the reservation. An older SC
       that performs inside the window performs first, as described under
       Reservation.
   * - a memory-model apply while an AMO, LR or SC is in the SQ
     - the apply waits until the op has performed and left the SQ, then
       clears the reservation
   * - a memory-model apply while an SC waits at the SQ head, a snoop waits
       for a filling MSHR and the store buffer is full
     - the store buffer drains, the snoop is answered within 40 cycles after
       the fill, the SC succeeds or fails under the old model, and the apply
       follows when the queues are empty
   * - a CBO.CLEAN, CBO.FLUSH or CBO.INVAL and a line that a live MSHR fills
       or upgrades
     - the line operation waits until the MSHR has finished
   * - a CBO line operation and a younger load of the same hart to the line
     - free; the load may read the line before or after the operation, and
       the value is the same
   * - a prefetch and a miss to the same line
     - the prefetch allocates nothing if the MSHR for the line is live; a
       miss merges into a prefetch's MSHR as into any other
   * - a snoop to a line just filled for waiting loads or a waiting store
       buffer entry
     - held after the fill until the waiting requesters have used the line,
       at most 12 cycles after the fill (see the after-fill hold above)
   * - two committed stores to the same bytes
     - the younger one's bytes remain, in both modes; in TSO every store
       becomes visible in program order
   * - a committed store to a line whose store buffer entry has begun to write
     - the store takes a new entry, which writes after the older one
   * - a store buffer word and a snoop, eviction, way flush or CBO that takes
       its line
     - a word written before the lookup is in the line the operation takes
       and is never written again; no word of the line is written from the
       lookup until the buffer owns the line again
   * - a load and a store buffer write on the same data macro in one cycle
     - the load reads and the write waits, except in the priority cases
       listed under Committed stores, where the load is replayed internally
   * - a CBO.CLEAN, CBO.FLUSH or CBO.INVAL and older stores to any line
     - the line operation starts after every older store has been written
   * - a kill and a dispatch in the same cycle
     - dispatch is not accepted (``dispatch_ready_o`` is zero)
   * - a kill and a commit in the same cycle
     - the commit is applied; the core never commits a killed op
   * - a replay output and a miss of the same load
     - the miss completes and fills the line; the killed load is dropped
   * - a reconfiguration and pending operations
     - older operations finish under the old settings as the table above says;
       snoops are served throughout
   * - two loads to the same data macro (bank and macro group) at different
       rows in one cycle
     - the younger is replayed internally; only its latency changes
   * - the order of writebacks of different loads
     - free
   * - the order in which committed stores to different lines become visible
     - TSO: program order. RVWMO: free within an epoch; stores of an earlier
       epoch become visible first (see the epoch rules above)
