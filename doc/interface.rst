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
   * - no requester left (prefetch only, or every store dropped)
     - at once

The hold closes when every requester is released, and never later than
12 cycles after the fill. A snoop held by it therefore waits at most 12 cycles
before the lookup, and with the at most 12 cycles of a store buffer write that
follows, its answer stays within the 40-cycle bound. A fill that ends in an
error opens no hold.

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
reads zero. Bits of WAY_ENABLE at and above ``NUM_WAYS`` are dropped when
written.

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
     - flushes it and clears the reservation, so a later SC fails

Snoops keep priority over the flush on the coherence port. A snoop to a line
that the flush has not reached is answered from its state, and a snoop to a
line that the flush has released is answered I without data while its
WriteBack or Evict is outstanding. Every snoop is answered within 40 cycles
during a flush as at any other time.

With one fully dirty way of 128 lines and the L2 answering in 30 cycles, a way
disable completes within 600 cycles of *t*. A memory model change completes
within 150 cycles of the drain of the last older committed store, when the
older loads have already retired.

Reset during an apply
~~~~~~~~~~~~~~~~~~~~~

A reset abandons an apply or a flush in progress without an acknowledge. The
active and shadow sets return to their reset values, and the L1 holds no line
afterwards, so WriteBacks and Evicts that were queued and not yet sent are
lost with the rest of the L1 contents. Software repeats the apply after reset.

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
     - served after the write, within the 40-cycle bound
   * - a snoop to a line just filled for waiting loads or a waiting store
       buffer entry
     - held after the fill until the waiting requesters have used the line,
       at most 12 cycles after the fill (see the after-fill hold below)
   * - two committed stores to the same bytes
     - the younger one's bytes remain; in TSO every store becomes visible in
       program order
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
     - TSO: program order. RVWMO: free, except across FENCE, FENCE.TSO, AMO,
       release and SFENCE.VMA
