Protocol models
===============

The L1-L2 coherence protocol and the L1 pipeline that reads and writes its
state are checked with two Murphi models before the sfl_mshr RTL is
written. The Rumur model checker explores every reachable state of each
model. Both models are in ``dv/protocol``:

* ``sfl_l2_messages.m`` models the messages between several L1s and one
  directory. It checks the protocol itself.
* ``sfl_l1_pipeline.m`` models one L1 cycle by cycle, with its tables,
  against an abstract L2 and one other agent. It checks the stalls and
  bypasses that the L1 uses to resolve snoops that cross fills, upgrades,
  writebacks, store-buffer writes and reservations.

Both models treat a message that arrives in a state that does not expect
it as an error. They also use the rules in "Rules settled by the models"
below, which you must carry into the specification and the RTL.

Running the models
------------------

Install Rumur (Debian package ``rumur``) and run::

    make model

The target is defined in ``mk/model.mk`` and runs outside CI. For each run
it writes a sized copy of the model into the ``model`` folder of the build
folder (``build/model`` unless you set ``BUILD``), generates the verifier,
compiles it with ``cc -O2 -mcx16`` and runs it with a limit of five minutes.
It prints one line for each step and the state count of each run, and keeps
the verifier output in ``build/model/<run>.log``. A run
fails on a missing tool or model file, a constant that cannot be sized, an
invariant or assertion failure, an unexpected message, a deadlock, a cover
point that was never hit, a verifier crash or the time limit.

The table gives one run of ``make model`` on tree ``0849565``, started
with ``nice -n 19`` on the 8-core build machine while layouts kept seven of
its cores busy and the load average was about 20. The verifier runs eight
threads, so its time depends mostly on that load. The whole target took
386 s, including the generation and compilation of the five verifiers.

.. list-table::
   :header-rows: 1

   * - run
     - model and size
     - states
     - rules fired
     - time
     - result
   * - l2_messages_3x1
     - messages, three L1s, one line, error responses
     - 66,600
     - 264,818
     - 2 s
     - no error
   * - l2_messages_2x2
     - messages, two L1s, two lines, no error responses
     - 3,964,155
     - 17,914,153
     - 68 s
     - no error
   * - l1_pipeline_tso
     - pipeline, TSO drain, store buffer of two entries, no atomic ops, one
       snoop outstanding
     - 516,096
     - 5,346,132
     - 32 s
     - no error
   * - l1_pipeline_rvwmo
     - pipeline, RVWMO drain, store buffer of two entries, no atomic ops,
       one snoop outstanding
     - 499,444
     - 5,172,460
     - 43 s
     - no error
   * - l1_pipeline_atomics
     - pipeline, AMO, LR and SC with the line lock, one fill of another set
       for each op, store buffer of one entry, one snoop outstanding
     - 1,240,636
     - 14,231,359
     - 124 s
     - no error

Each run covers only its own size, and "What the models leave out" below
lists what none of them checks. The state counts equal those of the earlier
runs on tree ``04fd5ee``, whose models are the same. There, with the
verifier confined to three cores (``taskset -c 5-7``) beside a load average
of about 20, the l2_messages_2x2 run took 175 to 238 s in three runs and the
atomics run 190 and 223 s, close to the limit. Before the line lock, both pipeline runs had LR, SC and
reservation expiry with the store buffer of two entries and took about
170 s. With the line lock, AMOs and the fills of other sets added, the TSO
run stopped at the limit after about 1,240,000 states, so the atomic ops
were moved to a run of their own with a store buffer of one entry. The
earlier run recorded here with two snoops outstanding explored 1,936,666
states in 133 s on a less loaded machine, and on the loaded machine that
form stopped at the limit.

Message model
-------------

Each L1 keeps, for every line, its MESI state, the data value, one MSHR
(free, held, or request sent) and its writeback progress (free, in the
writeback buffer, or sent and tracked until the acknowledge). Each pair of
L1 and line has one slot per channel:

.. list-table::
   :header-rows: 1

   * - channel
     - direction
     - content
   * - read request
     - L1 to L2
     - ReadShared, ReadUnique or Upgrade
   * - release
     - L1 to L2
     - WriteBack with data, or Evict
   * - response
     - L2 to L1
     - grant state (S or E), data flag and data, error flag
   * - acknowledge
     - L2 to L1
     - end of a WriteBack or Evict
   * - snoop
     - L2 to L1
     - SnpToShared or SnpToInvalid
   * - snoop response
     - L1 to L2
     - resulting state (S or I), data flag and data

The directory takes messages from the slots in any order, so requests and
releases of one L1 can overtake each other. It serves one read transaction
per line at a time: it snoops the owner, and for ReadUnique and Upgrade
every sharer, waits for every snoop response, and then answers the
requester. ReadShared gets E when no other L1 holds the line and S
otherwise. ReadUnique gets E with data. Upgrade gets E without data while
the directory still records the requester as a sharer, and E with data
after a snoop has taken its copy. The directory accepts WriteBack and Evict
at any time, whatever transaction the line has open. It sends a snoop to an
L1 only when the response slot of that L1 and line is empty, which models
the rule that the snoop follows the last beat of an earlier response.

The L1 side has these actions: a load miss in I sends ReadShared, an
ownership request sends Upgrade from S or ReadUnique from I, a store in E
or M writes a new value (the complement of the current one) and sets M,
and an eviction of a line without a live MSHR sends WriteBack from M and
Evict from E or S. A miss or ownership request to a line in the writeback
buffer or tracker stays held until the acknowledge. The writeback data
buffer and the tracker have the depths given per run. Error responses
install nothing. A ghost variable keeps the last written value of each
line.

The model checks these properties:

* Single writer: while one L1 holds a line in E or M, every other L1 holds
  it in I.
* Data: every valid copy holds the last written value, so every load
  returns it.
* Deadlock: from any state the L1s may stop starting new work. Every rule
  that is still enabled then retires a message, so Rumur's deadlock check
  reports any state from which the system cannot reach quiescence.
* Message checks: a response without a request, a grant that does not fit
  the request, an Upgrade grant without data for an invalidated copy, an
  acknowledge without a release, a read from the recorded owner or a
  recorded sharer, a WriteBack that the directory does not expect, a snoop
  response without a snoop, and a line kept after SnpToInvalid are errors.

Cover points prove that each crossing of the architecture's snoop table is
reached: a snoop while a request is outstanding without response,
SnpToInvalid taking an S copy under an Upgrade, the Upgrade response
bringing data afterwards, a snoop to a line in the writeback buffer and to
a line in the tracker, a WriteBack completing a snoop that was answered
invalid, a request held behind a writeback, an Evict of a copy that a snoop
had already invalidated, and an error response.

Pipeline model
--------------

One rule fires once per clock cycle of the L1. It copies the L1 state at
the start of the cycle and computes the next state from that copy only, so
two actions in one cycle see the same registered state, as they do in the
RTL. Where the RTL must compare against a decision made in the same cycle,
the model reads the next state, and the rule is written down below. The
rule's parameters choose one core event a cycle (store commit, load, AMO,
LR, SC, reservation expiry, way disable, way enable) and the line it uses.

The L1 has one set with one way and two lines, so every miss needs a
victim. Its tables are:

.. list-table::
   :header-rows: 1

   * - table
     - size in the model
     - fields
   * - way
     - one
     - tag, MESI state, data, enable, flush in progress
   * - MSHR
     - one (with one way no second MSHR can be live)
     - line, request, phase (pending, sent, first beat, array write, merged-load hold), merged load, hold count, grant and data
   * - writeback buffer
     - one
     - line, WriteBack or Evict, data
   * - tracker
     - one flag per line
     - released line waiting for the acknowledge
   * - store buffer
     - two entries, in order
     - line, sequence bit, owned bit, draining bit
   * - reservation
     - one
     - line
   * - atomics unit
     - one op
     - AMO, LR or SC, line, phase (waiting for the port, line read, word
       write), cycles since the take, and whether a fill of another set was
       sent for it
   * - lock register
     - one flag
     - the lock was held in the cycle before, which holds off the response
       channel
   * - snoop registers
     - one per line
     - snoop kind, cycles waited
   * - request and snoop response outputs
     - one each (one snoop response per line)
     - valid/ready registers taken by the L2

In each cycle the model does the following, from the state at the start of
the cycle:

#. The MSHR in its array-write phase writes the line and its state. An E
   grant sets the owned bit of every store-buffer entry of the line. With a
   merged load the MSHR moves to the merged-load hold.
#. In the hold, the merged loads replay in this cycle or a later one, and
   at the latest after ``HOLD_MAX`` cycles. The replay must hit.
#. The atomic op that holds its line reads it in the first cycle in which
   no fill beat is written into the way, and in the next cycle writes the
   word (AMO, SC) or sets the reservation (LR) and ends the lock.
#. A response beat is taken unless the L1 holds off the response channel
   in this cycle. Every beat taken is written into the way in the next
   cycle. The last beat moves the MSHR to its array-write phase.
#. The oldest snoop that nothing holds is served on the coherence port.
   A snoop waits while its line's fill is written or its merged loads have
   not replayed, while a store-buffer entry of its line is draining, and
   while the reservation holds its line and the snoop has waited less than
   ``RESERVATION_RELEASE`` cycles, and while an atomic op holds its line. A
   line in the writeback buffer or the tracker is answered invalid without
   data. Any other snoop is answered from the current state, which covers
   an outstanding request and an Upgrade in flight. Taking E or M clears
   the owned bits and the reservation of the line, and SnpToInvalid clears
   the reservation whatever the state.
#. The draining store-buffer entry writes its line and leaves the buffer.
   The drain stage then selects the next entry: the head under TSO, or the
   oldest owned entry with no older entry for its line under RVWMO. It
   selects only an owned entry whose line has no snoop waiting. The one
   exception is the next entry of the line that is written in this cycle,
   which can start while the snoop has waited less than ``STOP_WAIT``
   cycles, as the RTL allows under TSO.
#. An acknowledge clears the tracker flag of its line.
#. The request output sends the writeback buffer first (only after the
   snoop response for its line was taken), and otherwise the MSHR request
   unless its line is in the writeback buffer or tracker.
#. If the coherence port is free, the flush engine evicts the line of a
   disabled way, waiting while the line has a live MSHR, a draining entry,
   the reservation or the line lock.
#. If the coherence port is free, the store-buffer entry at the drain
   point requests ownership again when its owned bit is clear.
#. If the coherence port is free and no snoop has waited
   ``STOP_WAIT`` cycles, the waiting atomic op is taken. An SC whose
   reservation is gone fails without a lock. An op whose line is in E or M
   takes the lock, and any other op requests ownership through the MSHR
   and is taken again after the fill.
#. The core event runs. A store commit takes a new entry and requests
   ownership at once if the port is free. A load hits, merges into the
   MSHR or allocates it. An AMO, LR or SC starts only with the store buffer
   empty, and no store commits while it is under way. An SC without a
   reservation of its line fails at once and clears the reservation.

Allocation picks the victim and writes the new tag with state I. It skips a
victim line that is draining, reserved, locked, taken by the drain stage or
served by a snoop in the same cycle, and it waits while the writeback buffer
is full or the way is disabled. Only one allocation is made in a cycle.

The L1 must hold off the response channel (``l2_rsp_ready_o`` low) in the
cycle after every cycle in which an atomic op holds its line, from the
cycle of the take to the cycle of the word write. It may also hold it off
in any cycle that starts with a snoop waiting for at least
``RESPONSE_HOLD_WAIT`` cycles. Neither applies in the cycle after a first
beat was taken, so the second beat always goes through. Both are decided
from the state at the start of the cycle, as a registered ready is. The
specification allows the snoop hold-off only after a snoop's budget is
spent and while its lookup or line read is pending, so the model, with
``RESPONSE_HOLD_WAIT`` at 0, allows it in more cycles than the RTL uses.

The abstract L2 takes requests and releases, answers with two beats after
any delay, and acknowledges releases. It presents the second beat in the
cycle after the L1 took the first, as the specification requires. With one
way, no fill of the model's two lines can be under way while an atomic op
holds its line, so the L2 also sends fills of lines of other sets into the
same way. It sends one such fill for each atomic op, while the op waits
with its line in E or M or holds the lock, and only while no fill of the
model's lines is under way. It snoops the L1 for the other agent,
which reads (SnpToShared when the L1 owns the line) or writes
(SnpToInvalid when the L1 holds the line). It keeps at most
``SNOOP_LIMIT`` snoops outstanding to the L1 and snoops a line only after
the L1 has taken the last beat of that line's response. When the owner
answers invalid without data, the L2 waits for the WriteBack or Evict. The
other agent writes its line back at once after its store, so it only ever
keeps a line in S.

Data copies are marked fresh or stale instead of carrying values. A write
marks every other copy of the line stale (cache, MSHR, writeback buffer,
request, snoop response, response beat, directory and memory), so a stale
copy can never look current again. Each store-buffer entry carries a
sequence bit per line.

The model checks these properties:

* Ownership: the drain writes only a line that is present in E or M and
  whose entry has its owned bit set. An AMO or SC writes only an owned
  line. A locked line and the reserved line stay in E or M in every
  state.
* Line lock: no fill beat is written into the locked line's way from the
  third cycle after the take on, and the lock ends within ``LOCK_MAX``
  cycles of the take. The specification lets the beats taken by the first
  cycle of the hold-off be written, so a beat in the first two cycles after
  the take is allowed.
* Single writer: while the L1 holds a line in E or M, the other agent holds
  it in I.
* Data: every valid line in the L1 is fresh, the other agent never reads
  stale memory, and a merged load replays on a line that is still valid
  (the reader-starvation case of the design review).
* No store lost or written twice, and order: each entry's sequence bit
  follows the last written store of its line, so a store that is skipped,
  lost or written twice fails. An invariant checks that every committed
  store that has not been written is in the store buffer in commit order.
  Under TSO the drain takes only the head.
* Snoop wait: a snoop that is still held after ``SNOOP_BUDGET`` cycles is
  an error. This also checks that a snoop held by the line lock is
  answered.
* Deadlock: as in the message model, the core and the other agent may stop
  starting work, after which every reachable state must reach quiescence.
* Message checks as in the message model, including a response without an
  MSHR, a first or last beat out of order, and a WriteBack that the L2 does
  not expect.

Cover points prove that each stall is reached: a snoop waiting for a fill
write, for merged loads, for a store-buffer write and for the reservation,
SnpToInvalid taking S under an Upgrade, snoops to the writeback buffer and
to the tracker, a snoop while a request is outstanding, a request held
behind a writeback, victim selection skipping a busy line, the flush engine
waiting at a busy line, ownership requested again at the drain point, a
snoop taking a line from a waiting store, a snoop waiting for the line lock,
a fill beat written into a locked way, the response channel held off for a
line lock, an atomic op requesting ownership, an SC that waits after its
reservation is gone, and the next entry of a snooped line starting. The
store buffer runs have no atomic ops and pass the covers of the atomic op
cases at once, so only the atomics run reaches them. In the same way only
the TSO run reaches the start of the next entry of a snooped line.

The bounds are scaled down to keep the state count small. The table gives
the constants of the model and the figure each one stands for.

.. list-table::
   :header-rows: 1

   * - constant
     - model
     - specification
   * - ``HOLD_MAX``
     - 1 (loads replay within 2 cycles of the fill write)
     - 12 cycles after the fill
   * - ``RESERVATION_RELEASE``
     - 2 cycles
     - 8 cycles from the first refusal
   * - ``LOCK_MAX``
     - 4 cycles from the take to the word write (two cycles of fill beats,
       the read and the write)
     - 12 cycles
   * - ``STOP_WAIT``
     - 1 (no op is taken and no entry of the snooped line starts once the
       snoop has waited one cycle)
     - no atomics request and no new store buffer entry from the cycle
       before a snoop's budget is spent
   * - ``SNOOP_BUDGET``
     - 4 cycles in the store buffer runs (fill write, merged-load hold, one
       cycle behind the other snoop), 5 in the atomics run (a lock of up to
       4 cycles taken while the snoop had waited less than
       ``STOP_WAIT``)
     - a hold budget of 24 cycles within an answer time of 40
   * - ``SNOOP_LIMIT``
     - 1
     - 4
   * - ``SB_DEPTH``
     - 2 (store buffer runs), 1 (atomics run)
     - 16
   * - ``RESPONSE_HOLD_WAIT``
     - 0 (from the first cycle a snoop waits)
     - from the cycle the snoop's hold budget is spent until its lookup and
       line read are done

Rules settled by the models
---------------------------

The architecture did not fix the rules below, and the models failed
without them or needed them to be decided. Each is the smallest change
that made the model pass.

.. list-table::
   :header-rows: 1

   * - rule
     - reason
   * - An L1 sends the WriteBack or Evict of a line only after the L2 has
       accepted its snoop response for that line, and the L2 applies a
       snoop response before any request it accepts later.
     - Without it the L2 can take the Evict before the snoop response S,
       record the L1 as a sharer of a line it has dropped, and then see a
       ReadShared from a recorded sharer (case MSG-1).
   * - An L1 that holds a line in E answers SnpToInvalid with its clean
       data. An owner that answers invalid without data therefore always
       has a WriteBack or Evict on its way, and the L2 waits for it.
     - Without it a clean E line and a line in the tracker give the same
       answer, and the L2 waits forever for a WriteBack that never comes
       (case MSG-2).
   * - Victim selection and the flush engine treat the store-buffer entry
       that the drain stage selects in the same cycle as draining.
     - Without it a miss evicts the line in the cycle its entry is
       selected, and the entry then writes a line it no longer owns (case
       PIPE-1).
   * - Victim selection skips the line of the snoop served in the same
       cycle.
     - Without it the victim copy of an M line goes to the writeback
       buffer while the snoop answers with the data, and the L2 gets a
       WriteBack for a line it no longer records (case PIPE-2).
   * - Ready snoops are served oldest first, and the snoop time outside the
       holds must cover waiting behind the other outstanding snoops (up to
       three) for the coherence port and the response channel.
     - With any other order a snoop that has used its hold budget can lose
       the port to a younger snoop (case PIPE-3).
   * - The drain stage does not select an entry whose line has a snoop
       waiting, except the next entry of a line written in the same cycle,
       before the snoop's stop of new entries (case WR-2 of the design
       review).
     - Decided while writing the model. The snoop has priority on the
       coherence port, and without this a chain of entries to one line
       could hold a snoop without bound.
   * - The L2 accepts WriteBack and Evict whatever transaction the line has
       open, acknowledges an Evict from an L1 it no longer records as a
       holder, and treats a WriteBack from an L1 that is neither the owner
       nor awaited as an error.
     - Decided while writing the model. The Evict of an S copy can cross
       the SnpToInvalid that invalidated it.
   * - An error response to an Upgrade leaves the S copy as it is.
     - Decided while writing the model. The directory keeps its record, so
       both sides agree.
   * - When an owned bit is set and cleared in the same cycle, the clear
       wins.
     - Decided while writing the model. A set from an E grant or an
       ownership check must not survive an eviction in the same cycle.

The models also use the rules of the specification review as given: a miss
or ownership request to a line in the writeback buffer or tracker is held
until the acknowledge, the new tag is written at allocation with state I
and the state becomes valid only after the last beat, a snoop to a line in
the writeback buffer or tracker is answered invalid without data, and an LR
reservation and the merged-load hold after a fill each hold a snoop for a
bounded time.

Counterexamples and directed tests
----------------------------------

Each counterexample found while the models were written is a directed test
of ``make test`` on the one-LSU bench, named in the table below. Cases
MSG-1 to PIPE-3 failed the models before the rule above was added. Cases
PROBE-1 to PROBE-3 were run on modified copies of the models in the build
folder (deliberate test changes, never part of the models) to confirm that
the models catch the loss of a rule the specification already has. Case
PROBE-4 failed a first form of the line lock model that lacked such a
rule, before the rule was added. In the pipeline cases, enable one way of the
set through the way mask so that the victim is forced.

.. list-table::
   :header-rows: 1

   * - case
     - trace summary
     - test
   * - MSG-1
     - L1 A holds X in E. L1 B sends ReadShared, and the L2 sends
       SnpToShared to A. A answers S, then evicts X and sends Evict. The L2
       takes the Evict first, then the response S, and records A as a
       sharer. A misses on X again, and its ReadShared comes from a
       recorded sharer.
     - test_l2_evict_after_snoop_response
   * - MSG-2
     - L1 B gets X in E through ReadShared. L1 A sends ReadUnique, and the
       L2 sends SnpToInvalid to B. B answers invalid without data from
       clean E. The L2 waits for a WriteBack from B that never comes.
     - test_l2_snoop_invalid_clean_exclusive
   * - PIPE-1
     - A store commits to X and gets E. The drain stage selects its entry.
       In the same cycle a store commit to Y allocates the MSHR and takes X
       as victim. In the next cycle the entry writes X, which is no longer
       present.
     - test_mshr_victim_vs_drain_select
   * - PIPE-2
     - X is in M. SnpToShared to X is served in the cycle a load miss to Y
       takes X as victim. The snoop response carries the data with state S,
       and a WriteBack of X follows.
     - test_mshr_victim_vs_snoop
   * - PIPE-3
     - With two snoops outstanding, the snoop to X waits through the fill
       write and the merged-load hold. In the cycle it could be served, the
       younger snoop to Y wins the coherence port, and the snoop to X
       exceeds its budget.
     - test_snoop_oldest_first_budget
   * - PROBE-1
     - Copy without the hold behind a writeback. L1 B holds X in S, evicts
       it and sends Evict, then misses on X. Its ReadShared reaches the L2
       before the Evict, from a recorded sharer.
     - test_mshr_miss_held_behind_writeback
   * - PROBE-2
     - Copy without the merged-load hold. A load misses on X. After the
       last beat and the array write, SnpToInvalid to X is served before
       the merged load replays, and the replay misses again.
     - test_mshr_fill_hold_reader_progress
   * - PROBE-3
     - Copy without the line lock hold-off, atomics run. An AMO of X is
       taken while X is in M, in the cycle the last beat of a fill of
       another set is taken. The L2 presents a second fill of another set
       in the next cycle, and the L1 takes both of its beats. The last beat
       is written into the way in the third cycle after the take, while the
       AMO's read still waits. Found after 65,396 states in 11 s.
     - ``snoop_sc_read_fill_burst``
   * - PROBE-4
     - Form without the closing of the port to atomic ops. A load misses on
       X, and the fill is written in E with the load merged. A SnpToShared
       of X waits for the merged load, and in that cycle an LR of X is
       taken. A fill of another set is written into the way in the next two
       cycles, the LR reads X in the third and sets the reservation in the
       fourth, so the snoop is held for a fifth cycle, past its budget of
       four cycles at the time.
     - ``snoop_share_stack`` (the rule, not this trace)

What the models leave out
-------------------------

The message model has no data beats, no L1 timing and no MSHR merging, and
it has one MSHR per L1 and line. The three-L1 run has one line, so the
writeback buffer and tracker are never shared between lines. The two-line
run has two L1s, a writeback buffer and tracker of one entry each, and no
error responses. With error responses that run explored 5,919,910 states in
213 s, too close to the limit on a loaded machine. An earlier form of the
model with a tracker of two entries took 360 s. Three L1s with two lines
were not run. The directory is blocking per line, and every data value is
0 or 1.

The pipeline model leaves out these parts of the L1:

* the load pipes, the load queue and its snoop and eviction CAM, so
  load-load ordering and the replay on invalidation are not checked;
* store-buffer combining, fences and epochs (RVWMO runs as one epoch), and
  the forwarding search;
* the ALU of an AMO, the result and fault paths of atomic ops, and CBO
  line operations;
* error responses, which only the message model checks;
* more than one way and more than one live MSHR. Fills of other sets into
  the way are sent only around an atomic op, one for each op;
* reconfiguration other than disabling and enabling the one way, which
  stands for one pass of the flush engine;
* the L2's snoop data beats, and a second outstanding snoop;
* an other agent that keeps a line in M (it writes back at once).

No run has the store buffer of two entries together with atomic ops. The
two store buffer runs have no AMO, LR, SC or reservation expiry, so the
order of two buffered stores is checked without a reservation, and the
atomics run checks the line lock and the reservation beside a store buffer
of one entry. Every pipeline run keeps one snoop outstanding, so ``make
model`` does not reach a snoop that waits behind another one for the
coherence port, and the oldest-first rule of case PIPE-3 is checked only by
``test_snoop_oldest_first_budget`` and the top-level tests. The bounds are
scaled as listed above.

The pipeline model predates the hold budget of the specification. Each
hold in it has its own limit and the snoop wait is checked against
``SNOOP_BUDGET`` as a whole, but there is no shared budget that the holds
draw on, no force flag and no store buffer busy line beyond the draining
entry. The closing of the port to atomic ops and the stop of new store
buffer entries before a budget is spent are stood for by ``STOP_WAIT``.
With a store buffer of two entries no more than two entries of one line can
follow each other, so the store buffer runs pass with the stop of new
entries and without it (516,096 states either way). The forced lookup, the word write that
may still send it back, and the budget cut short by other held snoops are
checked only in simulation (``a_snoop_bound``, ``a_forced_refused_once``
and the tests that sweep them).

The line lock is modeled from the take to the word write. Its read waits
for fill beats only, and takes one cycle. These parts of the specification
are left out:

* the short lock of a read that does not find the line in E or M, which
  the model replaces by an ownership request without a lock;
* the after-fill hold of an MSHR that an atomic op waits on, so a snoop can
  take the line between the op's fill and its take, and the op then
  requests ownership again;
* a merge write that waits for fill beats, and the refusals of the word by
  line reads on its way or macro group, which the specification counts in
  the 12 cycles;
* more than one fill of another set for each op, although the hold-off
  keeps any number of them out of the lock after its second cycle.

The message model takes each response by a rule of its own, after any
delay, so a hold-off is one of its orders. In the pipeline model the
response channel is held off when the lock requires it and may be held off
while a snoop waits, but the L1 never holds it off in the cycle after a
first beat. The model takes that rule as given and does not check it. The
model has no count of the cycles a response waits, so the
largest response wait of the specification (93 cycles) and the L2's rule
that defers new snoops while a response has waited 40 cycles are not
checked. Neither model has an L2 that queues other responses or snoops
behind a held beat, or a snoop whose lookup or line read takes more than
one cycle.

Of the design review rows SB-2, HB-14 to HB-18 and WR-1 to WR-6, WR-6 and
WR-2 change rules at the level of the models, and both are modeled. The
line lock of WR-6 is described above. For WR-2, the drain may start the
next entry of a snooped line in the cycle the earlier entry is written, as
the RTL does, where the model used to wait until the snoop was served. The
others are left out for these reasons:

* SB-2, HB-14, HB-15, WR-1, WR-3 and WR-4 concern words, rows and single
  cycles of a write under way or a line read, which the model writes in
  one cycle. The model's drain writes only a line that is present and
  owned, which is the rule of WR-3 at its level.
* HB-16 concerns the cycle in which the hold budget is spent, which the
  model does not have.
* HB-17 and WR-5 concern a stream of snoops from an L2 that keeps four
  outstanding, and the model keeps one.
* HB-18 concerns a reset of the L1, which neither model has.

The deadlock check finds states that cannot reach quiescence once new work
stops. Neither model checks fairness while work keeps arriving. The
pipeline model reaches a snoop taking a line from a store that is waiting
to write it. The architecture holds a just-filled line only for merged
loads, so a store-buffer head whose line is snooped away after each fill
could wait without bound under a steady writer on another hart. This is
not checked.
