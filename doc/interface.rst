Interface specification
=======================

Sawfish-LSU (``sfl_lsu``) is the load-store unit of one hart. It takes memory
micro-ops from the core in program order, executes their address operations out
of order on two load pipes and one store pipe, and returns load values, store
completions and atomic results. It keeps the hart's loads and stores in the
order that the active memory model (RVWMO or RVTSO) requires, and it holds one
coherent 64 KiB L1 data cache behind a three-channel MESI port to the L2.

Every port is synchronous to the rising edge of ``clk_i``. There is one reset,
``rst_ni``, active low and asynchronous. Types are declared in the package
``sfl_pkg``. A valid/ready transfer happens in a cycle where both are high. A
payload must stay stable while its valid is high and ready is low, and valid,
once raised, must stay high until the transfer.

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
     - ROB index of the oldest instruction not yet committed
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
core ignores them. From the next cycle on, no result names a killed op. The
core rolls its own tail copies back to the oldest killed slot. Commits and a
kill may come in the same cycle, and the core never commits an op that the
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

A store is visible to the hart's own loads from the cycle after it enters the
buffer (they forward from the entry or wait for it). It becomes visible to
other harts when its word is written into the L1. A snoop to a line whose
entry has written some of its words and not all, or whose entry is the first
one offered for writing, is held until that entry's last word is written, so
another hart sees an entry all at once.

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

The buffer writes up to one 64-bit word into each of the four data banks a
cycle (four words in all), only into data macros that no load reads in that
cycle, so a write never causes a load to be replayed. A word with a partial
byte mask is read first and merged, and the read also takes only a macro that
no load uses. The buffer takes a macro ahead of a load, and that load is
replayed internally, only in these cases:

* it holds 12 or more entries (the high-water mark);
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
word). A faulting load writes back no data.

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
   * - ``walk_req_*``
     - out
     - ``walk_req_t``
     - walk request with 2-bit ID and A/D update request
   * - ``walk_fill_*``
     - in
     - ``walk_fill_t``
     - leaf PTE, level and fault for a walk ID

An access must fall in a valid PMA region that allows it (readable for loads,
LR and prefetches, writable for stores, AMO, SC and CBO, atomic for AMO, LR and
SC) and that is cacheable, because the L2 port carries only line transfers.
Otherwise it raises an access fault. PMP follows the privileged specification.
Fault priority is misaligned, then page fault, then access fault. An AMO, LR or
SC that is not aligned to its size raises a misaligned fault (LR as a load,
AMO and SC as a store/AMO fault). Every other misaligned access is split in
hardware into two parts at the 8-byte boundary.

``sfence_ready_o`` is high once every store committed before the SFENCE.VMA
has drained, so a later walk sees the hart's own page-table writes.

A superpage that a PMP or PMA boundary splits is held as 4 KiB pieces, and
each piece remembers the size of its leaf PTE. SFENCE.VMA with an address
removes every piece made from a leaf that maps that address. Accessed-bit
updates may be requested speculatively. A store, AMO or SC that needs the
dirty bit set waits until ``rob_head_i`` equals its ROB index and then sends
the update, so a killed store never sets D.

Translation (Sv39 and Sv48, the DTLB and the walker port) is not built yet.
Every access is treated as satp Bare, the walker ports stay idle, and PMA and
PMP are checked on the address directly.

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
The L1 installs nothing for it, loads waiting on the line complete with a load
access fault, and a committed store or CBO that needed the line is dropped and
raises ``bus_err_valid_o`` with the line address for one cycle.

The L2 must obey these rules:

* It accepts every request within bounded time. The L1 never has more than
  ``MSHR_COUNT`` reads and upgrades and 16 WriteBacks and Evicts outstanding.
* After reset the L1 accepts every response in every cycle.
* A line's fill response and any later snoop to the same L1 for the same line
  arrive in the order the L2 sent them, and the L2 sends such a snoop only
  after the response's last beat was accepted.
* It keeps at most four snoops outstanding to one L1.

The L1 obeys these:

* A miss or ownership request to a line whose WriteBack or Evict has not been
  acknowledged is held until the acknowledge.
* A snoop is answered within 40 cycles of being presented. The response gives
  the state after the snoop (S or I). It carries two beats of data when the
  line was M, or E for SnpToInvalid, and otherwise is one transfer with
  ``last`` set. Clean E data is returned so that an answer of I without data
  always means that a WriteBack or Evict of the line is in flight.
* A WriteBack or Evict of a line is sent only after the L2 has accepted the
  L1's snoop response for that line, and the L2 applies a snoop response
  before any request that it accepts later.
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

A write to a read-only or unknown address is ignored, and an unknown address
reads zero. An apply with no enabled way, a limit of zero or above the build
size is rejected without any change.

.. list-table:: What an apply waits for
   :header-rows: 1

   * - change
     - wait before the active set is written
   * - memory model, either direction
     - LQ, SQ and store buffer empty
   * - forwarding or prediction disable
     - none; each load keeps the setting it was dispatched with
   * - LQ or SQ limit reduced
     - occupancy at or below the new limit
   * - MSHR limit reduced
     - MSHRs in use at or below the new limit (new misses are capped at once)
   * - way disabled
     - the way leaves victim selection at once, and its dirty lines are written
       back and every line invalidated; snoops are served throughout
   * - limit raised, way enabled
     - none

Because dispatch stops when the apply is seen, every op dispatched before it
runs under the old settings and every op dispatched after it under the new.

Reset
-----

Reset clears all control state, invalidates every L1 line, empties every queue
and sets the active and shadow configuration to the reset values above. While
``rst_ni`` is low and in the first cycle after it rises, every ready output
(``dispatch_ready_o``, ``ld_issue_ready_o``, ``st_issue_ready_o``,
``std_ready_o``, ``sfence_ready_o``, ``walk_fill_ready_o``,
``l2_rsp_ready_o``, ``l2_snp_ready_o``, ``cfg_req_ready_o``) is low and no
valid output is high. From the second cycle after reset the LSU accepts
transfers, and the first load sees an empty cache and misses. The reset does
not rely on RAM contents. The L2 must treat the L1 as holding no line after
a reset.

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
   * - a load overlapping two older stores, or part of one
     - the load waits until the stores have drained to the cache and then
       reads it; the value is the same as above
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
       waits
   * - a snoop to a line just filled whose waiting loads have not read it
     - held until they have read it once, at most 16 cycles
   * - two committed stores to the same bytes
     - the younger one's bytes remain, in both modes; in TSO every store
       becomes visible in program order
   * - a committed store to a line whose store buffer entry has begun to write
     - the store takes a new entry, which writes after the older one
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
   * - two loads to the same cache macro at different rows in one cycle
     - the younger is replayed internally; only its latency changes
   * - the order of writebacks of different loads
     - free
   * - the order in which committed stores to different lines become visible
     - TSO: program order. RVWMO: free within an epoch; stores of an earlier
       epoch become visible first (see the epoch rules above)
