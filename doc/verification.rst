Verification
============

The top-level testbench drives one or four ``sfl_lsu`` instances from
behavioral models of the core, the coherent L2 and the page-table walker, and
checks every result against one transaction-level reference model. It is
written from the interface specification and the shared package only. Expected
values never come from the design.

Testbench
---------

The testbench top (``sfl_tb_top``) holds four RTL LSUs and four behavioral
LSUs, plus four loopback ports without an LSU that the L2 model self-check
uses. The command line chooses how many harts a test runs (``+HARTS=<n>``,
default 1) and whether they are the RTL or the behavioral LSUs (``+IDEAL``).
Only the chosen LSUs are clocked, so the others cost no simulation time. Each
LSU sees its ports through one interface (``sfl_lsu_if``), which also carries
the port assertions listed below. The
models are plain SystemVerilog classes in ``sfl_tb_pkg``.

Every cycle, each model drives its inputs just after the falling clock edge and
samples the outputs just before the rising edge, so a transfer is counted when
valid and ready are both high at that sample. One loop in ``sfl_tb_env`` calls
the models in a fixed order, which keeps a run deterministic for a seed.

.. list-table:: Models
   :header-rows: 1

   * - class
     - role
   * - ``sfl_tb_core``
     - Dispatches up to three micro-ops a cycle in program order with ROB index
       (random gaps), LQ and SQ positions and PC, and respects
       ``dispatch_ready_o``. Issues load, store-address and store-data ops out
       of order after random or fixed delays, holding each until accepted. A
       test can hold a load-port op to one load pipe.
       Commits up to two completed stores a cycle in order, moves the load
       retire pointer, kills on random mispredictions (inclusive or not, then
       the same or a new path) and, on ``replay_rob_o``, kills from that load
       and dispatches it again.
   * - ``sfl_tb_l2``
     - Directory with MESI state per line for up to four L1s. Serves
       ReadShared, ReadUnique, Upgrade, WriteBack (two beats) and Evict,
       snoops owners and sharers with data return, acknowledges WriteBack and
       Evict, keeps at most four snoops open per L1, and sends a snoop for a
       line only after the last beat of that line's response was accepted.
       Latency (30 cycles by default), backpressure on the request and snoop
       response channels (bounded runs of stalls) and error responses are
       settable. It takes ``l2_rsp_ready_o`` as backpressure: a held beat
       stays with its payload, and the second beat of a response follows in
       the cycle after the first was accepted. Every cycle in which the L1
       holds the channel off is checked against the hold-off rule, in which
       an AMO, LR or SC between its dispatch and its result or kill counts as
       a possible line lock. Two knobs, off by default,
       bunch the fills. ``fill_burst`` keeps ready responses back until that
       many have gathered or the oldest has waited ``fill_burst_wait``
       cycles, and then queues them together, so that up to 24 beats go back
       to back. ``fill_after_snoop_pct`` presents a snoop of a line in the
       cycle in which the line's data response is queued (never for an
       Upgrade or an error), with the staged fills behind it. The model
       frees the line for other requests only when that snoop is answered,
       and an answer of I without data tells it that the L1 served the
       snoop before the fill, so the directory keeps the granted copy. The snoop injector picks lines that the L1 holds, is
       filling, is writing back, or does not hold. In the first cycle in
       which an L1 is in reset, the directory forgets every line of that L1
       and counts each snoop the L1 had accepted as answered I without data,
       as the Reset section of the interface specification requires. It
       also drops every response beat that it still owed that L1 (held off,
       being presented, or a second beat), closes every request of the L1,
       drops a WriteBack cut between its beats, and presents no response
       while the L1 is in reset. A beat owed before a reset and accepted
       after it is an error. The model presents no new snoop to an L1 while
       a response to it has waited 40 cycles or more, and fails a response
       that is not accepted within 93 cycles of its first presentation. The
       largest response wait is reported at the end of the run.
   * - ``sfl_tb_walker``
     - Sv39 and Sv48 walker over sparse memory, with page mapping per ASID,
       A and D updates in memory and fills in any order after a settable
       latency. It also drives the translation inputs (satp mode, ASID,
       privilege, SUM, MXR, PMP, PMA and SFENCE.VMA) and holds the translation
       reference that gives each op its physical address, fault and ``tval``
       at dispatch. Each part of a split access is translated on its own. A
       test that turns translation on without this reference fails at its
       first dispatch. In coherent mode the page tables live in the L2 memory,
       and before a walk reads a PTE line that an L1 holds, the walker takes
       it back with SnpToInvalid, as a walker behind the L2 would.
   * - ``sfl_tb_memory``
     - Sparse byte memory whose unwritten words hold a pattern derived from
       the address.
   * - ``sfl_tb_refmodel``
     - The reference model described below.
   * - ``sfl_tb_l1_agent``
     - Behavioral L1 used only to check the L2 model.

Reference model
---------------

Every store is recorded at dispatch in program order, removed by a kill, and
marked committed in order. The value of a load is fixed at its dispatch: each
byte comes from the youngest older store of the same hart, or from memory. In
a single-hart run the writeback must equal that value exactly. In a multi-hart
run (aligned doublewords with a unique value per store) the load may instead
return a store of another hart that had committed by the writeback cycle.

Data that leaves an L1 (WriteBack beats and snoop data) is checked byte by byte
against the committed history of that byte. A value that no committed store
wrote, or an older version after a newer one was seen, is an error. This is
the check that no uncommitted store is ever seen by another agent. At the end
of a test the testbench waits for the L2 channels to go quiet, recalls every
line with SnpToInvalid, and compares the L2 memory with the last committed
value of every stored byte, so each committed store must have reached memory.

AMO, LR and SC are checked when their result arrives. By then the op is the
ROB head, so the value it must return is the newest committed value of its
bytes. The AMO's new value, or the data of a successful SC, is then entered as
a committed store placed ahead of every younger store. A load dispatched while
an AMO, LR or SC is in flight takes its expected value when it retires, which
for a single hart is again the newest committed value. CBO.ZERO is a 64-byte
store of zeros. The core model never kills a committed op. A random kill that
would reach the committed AMO, LR or SC at the head starts after it instead.

The core model keeps the hart's reservation as seen at the ports. It is set
by an LR result and cleared by an SC, a model change, a CBO of the line, or a
WriteBack or Evict of the line, and it is left open when such an event comes
while a committed SC is performing. A kill leaves it valid, because the LR
that set it has been committed and a kill never covers a committed op. A snoop to the reserved line
ends the reservation at some point between its acceptance on the snoop port
and its response, so the core model sees it in two steps:

.. list-table:: SC outcomes around a snoop to the reserved line
   :header-rows: 1

   * - SC result seen
     - allowed outcome
   * - before the snoop is accepted
     - success (failure only where the window or a kill allows it)
   * - from the acceptance up to the response
     - failure, and success only for an SC committed before the acceptance
       or for a snoop accepted within 64 cycles of the LR result, which the
       window may hold until the SC has performed
   * - after the response
     - failure

An SC that succeeds without a reservation for its line is an error, and so is
an SC that fails with a reservation that nothing cleared (turned off in random
tests). Faults
are compared by cause and ``tval``. An op that takes the fault the reference
expected traps: it is dropped and the younger ops are dispatched again. An AMO
whose fault arrives after its commit is retired and everything younger is
killed.

Multi-hart runs are checked against the axioms of the active memory model.
Every store writes a value whose every byte differs from the initial byte and
from every other store to that byte, so each byte that a load, LR or AMO
returns names the store it came from (reads-from). The model records each
hart's retired loads, committed stores, fences, AMOs, LR and successful SC in
program order, and then checks the run in three steps:

1. Coherence, per byte. Each hart's accesses to a byte in program order give
   coherence edges (read after read from different stores, read after own
   write, write after read, write after write), and so does the order in
   which the L2 saw the byte's versions leave an L1 (WriteBack and snoop
   data). The initial value comes first. A cycle means that the byte has no
   single coherence order.
2. Preserved program order. The edges of the active model, together with
   external reads-from, coherence and from-read edges, must form no cycle.
   For TSO the preserved order is every pair except a store before a later
   load, and an AMO or a fence with ``w`` before and ``r`` after orders
   everything. For RVWMO it is the part the LSU is responsible for: any
   access before a later store to an overlapping byte, two loads of one byte
   that return different stores, a load that reads the own hart's AMO or SC,
   FENCE (``FENCE.TSO`` as its two parts), acquire, release and the LR/SC
   pair. Dependencies are left out, because the core model issues no
   dependent operations.
3. Atomicity. No store of another hart may fall between the read and the
   write of an AMO, or between an LR and its successful SC, in the coherence
   order of any byte, and no two such pairs may read the same write of a
   byte.

The coherence order is derived, not observed, so the check finds only
cycles that every order consistent with the trace would contain. An AMO is
one event that both reads and writes. A multi-hart load of any size is also
checked at retirement byte by byte: each byte comes from the own youngest
older store or from a committed write of another hart.

In a multi-hart run the value that an AMO or LR returns is checked like a
load. The AMO's new value and the data of a successful SC are entered as a
committed write of the hart, dated by the cycle in which the core committed
the op, so that loads of other harts may return them. For doublewords in runs
without byte values, the read and the write also join the hart's coherence
trace of the word as a pair that no other write may split, and the
reference model reports a write that falls between them and two pairs that
read the same write. Another hart can
read an atomic's value before that atomic's result reaches the core model,
so a value that no write has yet been entered for is checked again once no
committed atomic is left without its result. An AMO that leaves its
doubleword unchanged adds no version.

The test ``tb_axioms_check`` feeds the checker 22 hand-written traces, 15 of
which break one rule each (relaxed MP, SB with fences, LB and IRIW under
TSO, MP with fences and with release and acquire, IRIW with fences, 2+2W,
CoRR on one byte of a doubleword, CoRR against the L2's order, an unwritten
value, a store inside an AMO and inside an LR/SC pair, two AMOs that read
the same write). Each must give the
violation named, and the seven allowed traces (for example SB without fences
in both models, MP and LB without fences in RVWMO, and SB with FENCE.TSO)
must give none. Three more traces enter AMOs into the reference model
through the calls that the core model uses. In one, a store of another hart
falls between the AMO's read and its write, and in another, two AMOs of
different harts read the same value. The reference model's coherence check
must report both. In the third, the AMO reads the other hart's store, and no
violation may be reported.

Running the tests
-----------------

The top-level benches share one build, which selects the test with
``+TEST=<name>`` and the seed with ``+seed=<n>`` (or ``+SEED=<n>``). A bench
folder other than ``dv/tests/lsu`` holds only what sets its shape: a
``plusargs`` file, or for ``lsu_min`` the LSU parameters, which select the LSU
library that the build is linked with and reach the testbench as plusargs
(``+LQ_DEPTH``, ``+SQ_DEPTH``, ``+MSHR_COUNT`` and ``+NUM_WAYS``).

.. list-table:: Benches
   :header-rows: 1

   * - bench
     - shape
     - use
   * - ``dv/tests/lsu``
     - one LSU, default parameters
     - every single-hart LSU test
   * - ``dv/tests/lsu4``
     - four LSUs, default parameters (``+HARTS=4``)
     - every multi-hart and litmus test
   * - ``dv/tests/lsu_min``
     - one LSU with LQ 16, SQ 12, 4 MSHRs and 4 ways, from its own library
     - ``lsu_min_random``
   * - ``dv/tests/ideal``
     - one behavioral LSU (``sfl_tb_ideal_lsu``), no RTL (``+IDEAL``)
     - model self-checks and tests of the testbench itself
   * - ``dv/tests/ideal4``
     - four behavioral LSUs sharing one memory (``+IDEAL +HARTS=4``)
     - multi-hart tests of the testbench itself

The behavioral LSU performs loads in program order against a single memory,
forwards from older stores, names a load on ``replay_rob_o`` when an older
store to its bytes resolves after it performed, and writes memory at commit.
A load waits while an older fence is still in the store queue, and AMO, LR
and SC perform when the core commits them. A write by one hart ends the
reservation that another hart holds on the line, as a snoop would. It exists
only to check the core model and the reference model, and the ``tb_ideal_*``
tests run LSU tests against it.

``make test`` builds the benches with ``--x-assign unique --x-initial unique``
and runs each test with ``+verilator+rand+reset+2`` on its fixed seed. To run
a subset, use ``make test ONLY="lsu_random dr05_reader_writer"``. ``make
litmus`` runs the litmus tests with 2,500 iterations per form and mode, outside
CI (set ``LITMUS_ITERATIONS`` for another count).

A test prints its progress every 5,000 cycles, its measurements on lines that
begin with ``MEASURE``, and ends with ``TEST PASSED`` or a line that begins
with ``TEST FAILED``. Each error line names the cycle, the hart, the operation
with its ROB index and address, the expected value and the value seen. A load
may write back a wrong value that the LSU then corrects with a replay, so a
load value is checked when the load retires. A hart that has work left and
neither dispatches nor completes anything for 3,000 cycles (1,000 in
``dr05_reader_writer``) stops the test with a ``WATCHDOG`` line naming both
cycles and the oldest op, followed by the open L2 transactions.

Port assertions
---------------

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``a_ready_low_in_reset``
     - every ready output is low during reset and in the first cycle after it
   * - ``a_valid_low_in_reset``
     - no valid output is high during reset and in the first cycle after it
   * - ``a_std_ready``
     - ``std_ready_o`` is high from the second cycle after reset
   * - ``a_rsp_ready_second_beat``
     - ``l2_rsp_ready_o`` is high in the cycle after a response beat with
       ``last`` low was accepted
   * - ``a_rsp_hold_off_snoop``
     - ``l2_rsp_ready_o`` is low from the second cycle after reset only when
       a snoop was held in the cycle before
   * - ``a_dispatch_count``
     - ``dispatch_ready_o`` is at most 3
   * - ``a_l2_req_hold``, ``a_snp_rsp_hold``, ``a_walk_req_hold``
     - an LSU valid stays high with a stable payload until accepted
   * - ``a_wb_known``
     - valid outputs are never unknown after reset

The core model also checks that ``dispatch_ready_o`` is zero in a kill cycle
and the cycle after it, that no result names an op outside the window, that a
load writes back exactly once and only after its issue, that the replay output
names an unretired load and is gone in the cycle after its kill, and that
dispatch is never accepted beyond the queue depths. The L2 model checks the
request rules: transaction IDs in their ranges and not reused while open, no
read for a line whose WriteBack or Evict is unacknowledged, no read from the
recorded owner or a sharer (unless a snoop that took the copy is still open),
no Upgrade for a line that the directory does not record in S at that LSU
(unless a snoop took the S copy after the LSU chose the Upgrade, which the
Upgrade's data response covers), no WriteBack or Evict first presented while a snoop of its line that the LSU
accepted in an earlier cycle has no accepted last response transfer,
contiguous WriteBack beats, the snoop outcome table, and a snoop answer within
40 cycles.

The answer time is counted as the interface specification counts its bound.
It runs from the cycle in which the snoop is first presented on the snoop
channel, whether or not the LSU takes it then, to the cycle in which the L2
model accepts the answer's last transfer (the second beat of an answer with
data). Cycles in which the model holds off the snoop response channel
(``l2_snp_rsp_valid_o`` high and ``l2_snp_rsp_ready_i`` low) are left out for
every snoop that is open at the time. The model checks every answer of every
test this way, and each test that reports a snoop answer takes the figure
from the model.

The L2 model also checks the response hold-off from the channels alone, as
the Response hold-off section of the interface specification allows. In every
cycle *t* it works out, for each snoop that the L1 holds and whose response is
not yet presented, the answer-time cycle *c* (with the snoop response stalls
before cycle *t* left out), the count *n* of other snoops held, whether a
snoop is accepted in cycle *t* (*a*), and whether the budget is spent
(*c* + 6 *n* at least 23 in this or an earlier cycle). A low
``l2_rsp_ready_o`` in cycle *t* + 1, from the second cycle after reset, is an
error unless one such snoop has its budget spent or *c* + 2 + 6 (*n* + *a*) at
least 23 in cycle *t*, and it is always an error in the cycle after a beat
with ``last`` low was accepted. Where the specification leaves a count open,
the model takes the reading that allows the hold-off: a snoop whose last
transfer is accepted in cycle *t* is still held in cycle *t*, and a stall in
cycle *t* is not yet left out of *c*. The end of the test reports the cycles
held off, those with a beat waiting, and the cycles in which the channel
stayed open although the condition allowed a hold-off.

Tests
-----

The status is that of one run of each test on its fixed seed against the RTL
of the working tree at the time of writing (``dv/tests/lsu`` built from it),
and of the self-checks on the behavioral LSU.

.. list-table::
   :header-rows: 1
   :widths: 22 48 10 20

   * - test
     - what it checks
     - review row
     - status
   * - ``tb_refmodel_check``
     - The reference model against hand-written sequences: program order,
       kills, commit order, uncommitted and stale data at the L2, the final
       compare, another hart's uncommitted store, coherence order and a store
       inside an AMO pair.
     -
     - passes
   * - ``tb_l2_check``
     - The L2 model serving four behavioral L1s for 30,000 cycles with
       injected snoops and responses held off at random: every fill returns
       the last written data, at most one owner per line, every request type
       used, a held beat stays stable and a second beat follows its first at
       once.
     -
     - passes
   * - ``tb_ideal_random``, ``tb_ideal_store_load_gap``, ``tb_ideal_reset``,
       ``tb_ideal_mh_random``, ``tb_ideal_reader_writer``
     - ``lsu_random``, ``dr02_store_load_gap``, ``reset_mid_traffic``,
       ``mh_random`` and ``dr05_reader_writer`` against the behavioral LSU.
     -
     - pass
   * - ``reset_only``
     - Reset held for 30 cycles with random valids on every input, then 200
       idle cycles with no output valid, then a short random run.
     -
     - passes
   * - ``reset_first_access``
     - Dispatch, issue and a snoop presented in the first cycle after reset.
     -
     - passes
   * - ``reset_mid_traffic``
     - Two or three resets of 1 to 12 cycles in random traffic. The L2 drops
       the hart's lines and the reference model restarts from L2 memory.
     -
     - passes
   * - ``lsu_hit_miss``
     - Misses on 32 lines, then hits on both pipes with every size. Measures
       load-to-use on a hit against 4 cycles.
     -
     - passes
   * - ``lsu_forward``
     - Forwarding from the SQ (a cold miss ahead keeps the stores
       uncommitted) with full overlap, a load inside a store, partial overlap,
       two stores, late store data, and from the SB. Measures load-to-use on a
       forward against 5 cycles.
     -
     - passes
   * - ``lsu_forward_younger``, ``lsu_forward_younger_seed2`` to ``_seed5``
     - 160 groups in RVWMO, then 160 in TSO. Each group is a load with an
       optional older store (same bytes, covering word, one byte, or late
       data), then a younger store to some or all of its bytes at the SQ
       position that the load's pointer names. The younger store's address
       and data issue in its dispatch cycle and the load 0 to 10 cycles
       later. Filler stores place the younger store at the last SQ entry and
       at entry 0 every few groups, and a cold miss ahead keeps most groups in
       the SQ. The load must return the older store's or the memory's value.
     -
     - passes on seeds 1 to 5
   * - ``lsu_split``
     - Misaligned loads and stores across words, lines and 4 KiB pages, with
       forwarding.
     - DR-11
     - passes
   * - ``dr02_store_load_gap``
     - An older store's address issued 4 cycles before to 4 cycles after an
       overlapping load, eight times per gap. Each gap must be reached.
     - DR-02
     - passes
   * - ``lsu_kill``
     - Random mispredictions (4% of cycles) over misses on 200 lines and
       split accesses.
     -
     - passes
   * - ``lsu_macro_conflict``
     - 400 load pairs issued together to one bank, at different rows or the
       same row.
     -
     - passes
   * - ``lsu_random``
     - Random traffic with FENCEs, kills, snoops, ReadShared error responses
       and backpressure on every port.
     -
     - passes on seeds 1 to 5; failed on earlier RTL with loads that
       retired with wrong values
   * - ``lsu_snoop``
     - Snoop injection at 8% of cycles plus SnpToInvalid right after 20% of
       fills. Reports the largest snoop response time against 40.
     -
     - passes
   * - ``dr03_snoop_sb_nonhead``, ``dr03_snoop_sb_nonhead_seed2``,
       ``dr03_snoop_sb_nonhead_seed5``
     - Stores to 24 lines committed without delay while the injector snoops
       lines the hart holds or is filling, on seeds 1, 2 and 5.
     - DR-03
     - passes on seeds 1, 2 and 5; seeds 1 and 2 stopped making progress on
       earlier RTL
   * - ``dr03_thrash_during_drain``
     - Loads to 16 lines of one set while stores to that set and others
       drain.
     - DR-03
     - passes on seeds 1 to 5
   * - ``dr06_replay_storm``
     - 85% loads over 600 lines with issue every cycle on both pipes, so miss
       wake-ups meet new issue.
     - DR-06
     - passes
   * - ``dr11_split_late_store``
     - Split loads (some crossing a line) whose older store to either part
       resolves 11 cycles late, with and without a younger older store
       forwarding the first part.
     - DR-11
     - passes
   * - ``lsu_throughput``, ``lsu_throughput_way0``
     - 20,000 cycles of non-aliasing L1-hit traffic per figure, described
       under Throughput below.
     -
     - passes
   * - ``dr05_reader_writer``
     - Two harts of the four-hart build. One stores a word every 35 cycles,
       the other loads it every 12 cycles; the L2 sends the writer's
       SnpToInvalid in the cycle after the reader's fill. The watchdog bounds
       the reader at 1,000 cycles. Coherence order is checked at the end.
     - DR-05
     - passes
   * - ``mh_random``
     - Four harts on 12 shared lines with unique store values, kills and
       snoops; coherence order per word.
     -
     - passes on seed 1; dispatch of one hart stopped on earlier RTL
   * - ``lsu_min_random``
     - ``lsu_random`` on the smallest build.
     -
     - passes
   * - ``sr1_refetch_during_writeback``
     - A dirty line is made the victim by 12 loads to its set while the L2
       delays WriteBack acknowledges by 60 to 260 cycles. Four loads of the
       line, held until then, issue in the cycle after its WriteBack reaches
       the L2, and in every second round a store to the line issues with
       them. The loads must return the youngest store, and the L2 model
       reports any read of the line before the acknowledge. Six rounds.
     - SR-1
     - passes
   * - ``sr2_stale_tag_fill``
     - A ninth line misses in a full set. Once its read and the victim's
       release reach the L2, two loads of the victim are placed in every
       cycle from 4 before to 4 after the last fill beat, which the L2 model
       fixes at the read latency. Every load must read the victim again from
       the L2 and return its value. Six rounds, every offset must be reached.
     - SR-2
     - passes
   * - ``sr3_corr_unresolved``
     - RVWMO. Two loads of one doubleword in a clean line. The younger issues
       at once, and after its writeback the L2 sends SnpToInvalid and then
       writes a new value to the line as another agent would. The older load
       issues 0 to 11 cycles after the snoop. The older load must never read
       the new value while the younger one keeps the old.
     - SR-3
     - passes
   * - ``dr02_snoop_stage``
     - TSO, applied through the register port. A load hitting a clean line
       issues while an older load to another line is held back, and
       SnpToInvalid for the line is presented 0 to 3 cycles after the issue
       (E1 to E4), four rounds each. The L2 then holds a new value, and the
       older load issues after the snoop answer, so the younger load must
       retire with the new value.
     - DR-02
     - passes
   * - ``test_l2_snoop_invalid_clean_exclusive``
     - Sixteen lines loaded once (granted E, clean), then SnpToInvalid to each.
       Each answer must be I with data. The L2 model also reports an owner
       that answered I without data and sent no release within 64 cycles.
       The lines are then loaded again.
     - PM-2
     - passes
   * - ``cfg_smoke``
     - With the L2 at 30 cycles, one way is made the only enabled way and
       128 lines, one per set, are stored into it. The way is then disabled
       and the cycles from the apply request to the acknowledge are counted,
       with 128 WriteBacks expected. A second round repeats this with
       SnpToInvalid to every third line of the way during the flush. Two mode
       switches, to TSO and back to RVWMO, are then applied while twelve
       committed stores wait for ReadUnique, and the acknowledge is timed
       from the last ownership fill.
     - DR-07
     - passes
   * - ``tb_axioms_check``
     - The axiom check against 22 hand-written traces, and the reference
       model's AMO pair check against three more (Reference model).
     -
     - passes
   * - ``tb_ideal_litmus_mp``, ``_sb``, ``_lb``, ``_iriw``, ``_2p2w``,
       ``_corr``
     - The plain and fenced litmus forms on four behavioral LSUs.
     -
     - pass
   * - ``tb_ideal_litmus_*_atomic``
     - The atomic litmus forms on four behavioral LSUs.
     -
     - pass
   * - ``litmus_mp``, ``litmus_sb``, ``litmus_lb``, ``litmus_iriw``,
       ``litmus_2p2w``, ``litmus_corr``
     - Litmus tests, plain and fenced, in RVWMO and TSO (Litmus tests).
     -
     - pass (75 iterations per form and mode; ``make litmus`` in Litmus
       tests)
   * - ``litmus_*_atomic``
     - The same shapes with AMOSWAP, LR and the AQ and RL bits.
     -
     - pass (75 iterations per mode, no relaxed outcome and no axiom
       violation; ``make litmus`` in Litmus tests)
   * - ``replay_<program>``
     - Program replay (Program replay).
     -
     - ``fence``, ``forward``, ``sort``, ``memcpy_misaligned``,
       ``memset_misaligned``, ``sizes_ext``, ``transpose``, ``list_walk``
       and ``atomic_amo`` pass; ``atomic_lrsc`` fails on the merged RTL (an
       SC fails where the log has it succeed, known issue)
   * - ``err_read_shared``, ``err_read_unique``, ``err_upgrade``
     - Error responses on ReadShared, ReadUnique and Upgrade with crossing
       snoops (L2 errors).
     -
     - pass; every ReadUnique and Upgrade error gave one bus error
   * - ``err_writeback``, ``err_evict``, ``err_mixed``
     - Error responses on WriteBack and Evict, and on every type at once.
     -
     - pass (tree ``cdd5903``), ``err_mixed`` on seeds 1 to 5. On earlier RTL
       no bus error followed a WriteBack or Evict error
   * - ``test_l2_evict_after_snoop_response``,
       ``test_mshr_miss_held_behind_writeback``,
       ``test_mshr_victim_vs_drain_select``, ``test_mshr_victim_vs_snoop``,
       ``test_snoop_oldest_first_budget``,
       ``test_mshr_fill_hold_reader_progress``
     - The protocol model counterexamples MSG-1, PROBE-1, PIPE-1, PIPE-2,
       PIPE-3 and PROBE-2 (Protocol models, "Counterexamples and directed
       tests"). The eviction cases run with one way enabled, and each case
       sweeps the snoop or the second request across a window of cycles.
     - PM
     - pass
   * - ``snoop_bound_stack``, ``snoop_bound_stack_seed2`` to ``_seed5``
     - Every hold that may delay a snoop, stacked on one new line per round:
       merged load misses, store buffer entries that wait for the fill, an
       LR shortly before, an SC or AMO on the line, an LR whose SC waits
       behind a store to another line, and a line first held in S that
       needs an Upgrade. Twelve combinations, in RVWMO and TSO by turns,
       with the L2 at its default latencies. The snoop of the line is sent
       at an offset from the line's first request (every fourth cycle up to
       8 cycles before the fill, then every second cycle up to about 60
       cycles after it), behind 0 to 3 snoops to other held lines. Odd and
       even seeds take alternate offsets and the snoop kind changes with
       the seed, so the five seeds send both SnpToShared and SnpToInvalid at
       every offset from 22 cycles on. Each answer must come within 40
       cycles and follow the snoop outcome table for the state the L2
       recorded (data from an M or E owner on SnpToInvalid, S for a held
       copy on SnpToShared). The reference model checks the snoop data, the
       loads and the final memory, and the core model checks every SC result
       against the reservation. Reports the worst answer with its case.
     - DR-05, PM-4
     - seeds 1 to 5 pass (tree ``cdd5903``), worst answers 37, 37, 36,
       37 and 33 cycles. Seed 4 failed for a time after the SQ to store
       buffer hand-off was registered: the AMO + load + SB round under
       RVWMO that sends its SnpToInvalid 44 cycles after the line's first
       request did not finish, and the round limit fired in cycle 17,984
   * - ``snoop_bound_stack_mh``, ``snoop_bound_stack_mh_seed2`` to
       ``_seed5``
     - Four-LSU bench. Hart 0 runs eleven of the same combinations in
       aligned doublewords (the S-copy case is left out), and hart 1 loads
       or stores a word of the line 0 to 99 cycles after the round starts,
       every fourth cycle with seeds 1 to 4 taking the four phases. The L2
       then sends SnpToShared or SnpToInvalid to the owner itself, before,
       across and after hart 0's fill. Every snoop of the line, to either
       hart, must be answered within 40 cycles. The L2 model checks the
       answers, and the reference model checks the values and the
       coherence order. The stricter outcome check of
       ``snoop_bound_stack`` is not made here.
     - DR-05
     - pass on seeds 1 to 5 (tree ``cdd5903``); worst answer 33 cycles
       (seeds 1 to 3)
   * - ``snoop_stack_random_mh``, ``snoop_stack_random_mh_seed2`` to
       ``_seed10``
     - Four-LSU bench. Every hart runs 1,200 ops in groups on three shared
       lines: two to six loads of one line (merged misses), one to four
       stores, an LR with a store to another line or a load between it and
       its SC, an AMOSWAP or AMOADD with a load behind it, and a miss to one
       of twelve cold lines, six of which share a set with a hot line. Every
       hart runs at an MSHR limit of 1, two harts in TSO and two in RVWMO,
       and every 250 to 600 cycles one hart after another disables a random
       set of ways (a way flush under traffic) or enables all of them again.
       The L2 adds injected snoops (3% of cycles) and a SnpToInvalid right
       after a quarter of the fills, so snoops meet the after-fill hold, the
       store buffer, the reservation and the line lock of the same lines.
       The L2 model checks every answer against the bound, the reference
       model checks the values, the AMO and LR/SC pairs and the coherence
       order, and the configuration monitor checks the MSHR limit. Reports
       the largest answer with its snoop.
     - DR-05, PM-4
     - pass on all ten seeds (tree ``cdd5903``), largest answer 38 cycles on
       every seed. Before the snoop hold budget was merged, every seed stopped
       on ``a_snoop_bound`` with a SnpToInvalid of a hot line unanswered 41
       cycles after it was taken (seed 1: hart 1, line 0x3d00000, presented in
       cycle 449 during a way disable of that hart), and seed 5 also had an SC
       that succeeded after a snoop of its line, accepted before its LR's
       result, was answered (hart 3, cycle 12,053)
   * - ``snoop_fill_storm_mh``, ``snoop_fill_storm_mh_seed2`` to
       ``_seed5``
     - Four-LSU bench, two harts in TSO and two in RVWMO. The seed picks two
       hot sets, each with two hot lines and ten more lines. Hart 0 runs
       1,500 ops in groups: three to seven byte, halfword and word stores to
       words 0 to 3 of a hot line (store buffer entries of partial words),
       six to twelve loads of fresh lines, a quarter of them in a hot set
       and the rest spread over every set (fills into the data macro of
       every way, and victims in the hot sets), two to four doubleword
       stores to the other lines of the hot sets (ownership checks and dirty
       lines), and doubleword stores to words 4 to 7 of a hot line. Harts 1
       to 3 store to and load words 4 to 7 of the hot lines and the other
       lines of the hot sets, so the L2 snoops hart 0 up to four times at
       once, and they miss on fresh lines of their own. The L2 runs at 12
       cycles, gathers fills into bursts of up to twelve responses, presents
       a snoop of the line with 30% of data fills, a SnpToInvalid after 20%
       of fills, and injected snoops in 4% of cycles. The L2 model checks
       every answer against the bound and every held-off cycle against the
       hold-off rule, and the reference model checks the values and the
       coherence order. The test fails unless hart 0 answers at least 200
       snoops and holds four at once, a run of at least 16 response beats
       goes through, and at least 20 fills follow a snoop of their line. It
       reports the largest answer, the answers past cycle 23 and the cycles
       held off.
     -
     - passes on seeds 1 to 5 against the RTL of this tree, which never
       holds off the response channel. Largest answers 33, 28, 29, 30 and 28
       cycles, with 136, 105, 119, 106 and 122 answers past cycle 23 (of
       4,074, 3,148, 3,960, 3,168 and 4,127 snoops). Hart 0 held four snoops
       at once in 272 to 470 cycles of each run, the longest run of
       response beats was 19 to 24, and 853 to 1,093 fills followed a snoop
       of their line
   * - ``snoop_two_sb_lines``, ``snoop_two_sb_lines_seed2``
     - One LSU. Each round stores all eight words of two lines, one entry
       per line or alternating entries, into cold lines (the entries wait
       for their ReadUnique fills) or into lines already owned in M. Both
       lines are then snooped 0 to 23 cycles after both fills (or after the
       first commit of an owned line), in TSO and RVWMO, with SnpToInvalid
       and SnpToShared swapped between the two seeds. Both snoops must be
       open at once in at least half of the rounds, and each must be
       answered within the bound.
     -
     - pass on seeds 1 and 2; both snoops were open at once in all 48
       rounds of each seed, worst answer 20 cycles
   * - ``lrsc_progress_mh``
     - Four-LSU bench. Every hart runs 40 constrained LR/SC loops that add
       one to a shared doubleword (LR, then SC of the value read plus one,
       and again after a back-off of 1 to 8 cycles when the SC fails), and
       between loops stores to its own word of the same line. Two harts run
       in TSO and two in RVWMO. Every loop must finish within 2,000 failed
       SCs, the counter must end exactly 160 above its start value, and the
       reference model checks each LR/SC pair. Reports the SC failure rate.
     -
     - passes: all 160 loops finished, the counter ended exactly 160 higher,
       7 of 167 SCs failed (4.2%), at most one retry in a loop, largest
       snoop answer 37 cycles
   * - ``lq_snoop_older_result``
     - One LSU, RVWMO and then TSO. An older load waits for its address
       while a younger load of the same word, of another word of the same
       line, or both, performs. The older load is then released and hits,
       and a SnpToInvalid of the line (which the L2 then writes) is
       presented from 8 cycles before the older load's issue to 10 cycles
       after it, a cycle apart. The replay output must never name a younger
       load once it has retired, a younger load of the same word must not
       return the old value when the older one returned the new one, both
       values must be the old or the new one, and a younger load must be
       replayed (named itself, or behind an older one that was named) when
       the snoop was answered before the older load wrote back.
     -
     - passes on seed 1 (114 rounds, the snoop presented at every offset from
       5 cycles before to 6 cycles after the older load's writeback in each
       model). No round named a retired load, so the race of an older
       load's result meeting the snoop was not reproduced on this RTL.
   * - ``snoop_sc_after_refusal``, ``_seed2``, ``_seed3``
     - One LSU. An LR reserves a line, either owned in M beforehand or
       filled by the LR's own ReadUnique, and its SC waits for its store
       data. The L2 snoops the line right after the LR's result or right
       after the fill, behind 0 to 3 snoops of other owned lines that
       shorten its hold budget. The SC's data is then released 0 to 35
       cycles after the snoop, so that the SC's lookup reaches the
       coherence port before the reservation's refusal, between the refusal
       and the forced lookup, and after it. Every snoop of a round must be
       answered within the bound, and the core model checks the SC result
       against the reservation. Reports the largest answer and the SC
       results by the number of snoops ahead.
     - HB-4
     - passes on seeds 1, 2 and 3, largest answer 38 cycles on each. Before
       the forced snoop path was changed, all three seeds failed in the same
       round: on seed 1, in round 243 of 288 (a line filled by the LR, two
       snoops ahead, SC data released 25 cycles after the snoop),
       SnpToInvalid of line 0x3c0021f was answered after 41 cycles and
       ``a_snoop_bound`` stopped the run.
   * - ``snoop_three_sb_lines``, ``_seed2``, ``_seed3``
     - One LSU. Each round stores all eight words of three lines, taking
       turns between the lines or one line after another, into owned or
       cold lines, and snoops the three lines 0 to 27 cycles after the
       first commit (owned) or after the three fills (cold), in TSO and
       RVWMO. With two other snoops held, each budget is 16 cycles, so a
       line whose entries keep it busy for longer is looked up forced.
       All three snoops must be open at once in at least half of the
       rounds, and each must be answered within the bound.
     - HB-5
     - passes on seeds 1, 2 and 3: all three snoops were open at once in 56
       of 56 rounds of each seed, worst answer 26, 26 and 22 cycles over 168
       snoops each on the merged tree (24, 24 and 22 before the forced snoop
       path changed) (seed 1: RVWMO, cold lines, alternating entries, snoops 2
       cycles after the fills)
   * - ``snoop_forced_set_eviction``, ``_seed2``, ``_seed3``
     - One LSU with two ways enabled. An LR reserves a line, and a dirty
       line of the same set waits to leave. The L2 snoops the reserved line
       behind three snoops of other owned lines, so that its budget (12
       cycles) can run out while the reservation still resists it. From 6
       cycles before to 34 cycles after the snoop, the dirty line leaves
       either as the victim of a load miss to a third line of the set, or
       through a flush of way 0 that holds it. The flush rounds use set 0,
       which the flush reaches first, with the reserved line in way 1. Every
       snoop must be answered within the bound, and the victim must leave
       in at least half of the rounds.
     - HB-2
     - passes on seeds 1, 2 and 3 (82 rounds each, the victim left in 76);
       worst answer 19 cycles on each seed on the merged tree (34 before
       the coherence port kept its read stage for spent snoops)
   * - ``snoop_late_partial_entry``, ``_seed2``, ``_seed3``
     - One LSU, in both modes. Each round builds a store buffer entry of
       five to eight partial words on an owned line and snoops that line
       behind zero to three snoops of other owned lines, so that the entry
       starts writing from before to after the end of the snoop's budget.
       Every snoop must be answered within the bound.
     - HB-9
     - passes on seeds 1, 2 and 3, largest answer 21 cycles on each over
       820 snoops. The test does not count how often a forced lookup met
       an open entry, and it was not run on the tree before the store
       buffer stop
   * - ``snoop_share_stack``, ``_seed2``, ``_seed3``
     - One LSU, RVWMO and then TSO, or the other way round by seed. Each
       round owns four fresh lines in M. An LR reserves one of them, and its
       SC waits for its store data. Right after the LR's result the L2
       snoops the reserved line and then the three other lines, so that
       three other snoops are held when the reserved line's budget runs out.
       The SC's data is released 0 to 15 cycles into the reserved line's
       answer time. Every snoop must be answered within the bound. From the
       answer times on the channels the test works out the cycle in which
       the reserved line's budget was spent, and an SC whose data came in
       or after that cycle must fail, because the coherence port takes no
       atomics request from the cycle before until the forced lookup has
       taken the line. Reports the largest answer.
     -
     - passes on seeds 1, 2 and 3 (32 rounds and 128 snoops each): the
       budget was spent in cycle 5 in every round, every SC failed, 22 SCs
       per seed came after the spent budget, and the largest answer was 21
       cycles (the reserved line 16). Row M036 passes it (see Mutants)
   * - ``snoop_upgrade_amo``, ``_seed2``, ``_seed3``
     - One LSU, in TSO and then RVWMO, or the other way round by seed. Each
       round reads a fresh line in E and lets a SnpToShared leave it in S.
       An AMO.D on one of its words (every operation, with and without aq
       and rl) and a load of that word follow. The AMO at the SQ head sends
       an Upgrade. From 0 to 27 cycles after the Upgrade reaches the L2, the
       L2 presents SnpToInvalid of the line and answers the Upgrade only
       after the snoop's response, as it would for another hart's
       ReadUnique. It places that hart's new value in the word when the
       snoop takes the line, so the Upgrade is answered with data. The
       Upgrade must still be waiting when the snoop is presented, and the
       snoop must be answered I without data within the bound and before the
       AMO's result. The AMO must return the other hart's value, and the load
       must return the AMO's result.
     - HB-11
     - passes on seeds 1, 2 and 3: the snoop met the waiting Upgrade in 56
       of 56 rounds of each seed, worst answer 6 cycles, no value error
   * - ``snoop_upgrade_lr``, ``_seed2``, ``_seed3``
     - As ``snoop_upgrade_amo``, with an LR and an SC of the word in place of
       the AMO. The LR must return the other hart's value, the SC must
       succeed because no event clears the reservation, and the load must
       return the SC's value.
     - HB-11
     - passes on seeds 1, 2 and 3: the snoop met the waiting Upgrade in 56
       of 56 rounds of each seed, worst answer 6 cycles, every SC
       succeeded
   * - ``reset_held_snoops``, ``_seed2``, ``_seed3``
     - One LSU, 24 rounds on four fresh lines owned in M. In even rounds an
       LR reserves the first line while its SC waits for data, and the L2
       snoops the four lines after the LR's result, so that the reservation
       holds the first snoop. In odd rounds 24 stores to the four lines go
       through the store buffer, and the L2 snoops the lines after the first
       commit and again whenever every snoop has been answered. ``rst_ni``
       goes low 4 to 17 cycles after the snoops (even rounds) or once a
       snoop has been open that long (odd rounds), for 1 to 8 cycles. No
       snoop response may leave the L1 during the reset or in the 100 cycles
       after it, in which no snoop is presented. The L2 model must count
       every snoop that was open as discarded and record none of the hart's
       lines. Loads and stores of the four lines are presented from the
       first cycle after the reset, and random traffic with snoops follows.
       At least 3 resets must find a snoop open for 11 cycles or more.
     - HB-12
     - passes on seeds 1, 2 and 3: 80, 76 and 76 snoops were open at the
       resets (20, 23 and 24 of them for 11 cycles or more, in 11, 13 and
       13 resets), all counted as discarded, and no stale response
   * - ``snoop_next_entry_way``, ``_seed2``, ``_seed3``
     - One LSU with one way enabled (way 2, 3 or 4 by seed), so that every
       line of a round sits in the same way. Each round owns line X and line
       Z of another set in M. An LR reserves X and its SC waits for data, so
       the reservation sends the snoop of X back for up to 8 cycles, and two
       or three snoops of other owned lines presented just ahead of it
       spend its budget in cycle 11 or 5. Five to eight byte stores to X get
       their data 8 to 0 cycles before that cycle, so that their entry
       starts writing around the budget end, and zero to two PREFETCH.R of
       cold lines, sent ahead of the LR, have their fills presented 3 and 1
       cycles before it into the same way to refuse its words. Eight stores
       to Z follow in order (behind a store fence in RVWMO), so the entry of
       Z is owned and ready to start when the forced lookup is repeated. The
       prefetches stand in for load misses, because a load that misses
       behind stores whose data is held did not send its read. Both modes,
       ten rounds each. Every answer must be within the bound. Reports the
       largest answer by mode and snoops ahead, and the answers above 30
       cycles. The test cannot see from the ports whether a forced lookup
       was sent back.
     - HB-14, HB-15
     - pass on seeds 1, 2 and 3, about 8,500 cycles each, on the RTL before
       the hold-off and the write priority and on the merged hold-off and
       write priority RTL (a scratch merge of both changes): largest answer
       31 cycles on every seed, with 2, 4 and 2 answers above 30 cycles. On
       the hold-off RTL the largest response wait was 16 cycles
   * - ``snoop_late_accept_fill``, ``_seed2``, ``_seed3``
     - One LSU. An LR reserves an owned line X while its SC waits for data,
       and a load misses on a cold line W, whose fill the test holds in the
       L2. SnpToInvalid or SnpToShared A of X is then sent back by the
       reservation until its budget is spent. Snoop B of another owned line
       is presented in A's cycle 16, 17 or 17 plus the seed, so that B,
       counted from the cycle after its acceptance, spends A's budget, and
       the first beat of W's fill is presented one cycle before B, with B,
       or one cycle after it. Both modes, nine rounds each. The test fails
       a round in which B or the first beat is not presented in its planned
       cycle, and every answer must be within the bound. Reports how often
       the fill was held off.
     - HB-16
     - pass on seeds 1, 2 and 3, about 5,000 cycles each, on the RTL before
       the hold-off and on the merged hold-off and write priority RTL: B and
       the first beat came in their planned cycles in 18 of 18 rounds,
       largest answer 24 cycles. The hold-off RTL held the fill off in 6, 6
       and 4 rounds, and the largest response wait was 4 cycles
   * - ``snoop_sc_read_fill``, ``_seed2``, ``_seed3``
     - One LSU with one way enabled (way 5, 6 or 7 by seed), so that every
       line of a round sits in the same way. An LR of a cold line X reserves
       it while its SC waits for data, and a lone SnpToInvalid or
       SnpToShared of X is presented as soon as X's fill is done, so the
       after-fill hold and the reservation send it back until its budget is
       spent in cycle 23. The SC's data comes 0 to 35 cycles after the
       snoop. In three of four groups of 36 rounds, the fill of a
       PREFETCH.R of a cold line, sent ahead of the LR, is presented so that
       its last beat is written into the way in cycle 22, 23 or 24, where it
       can hold up the SC's line read. Every answer must be within the
       bound. Reports the largest answer by group. A byte store between the
       LR and the SC, meant to leave a merge write waiting in the way, was
       tried and dropped, because it delays the SC past the reservation's 8
       cycles and every such SC failed, so the held merge of the worst case
       is not reached.
     - WR-1
     - passes on seeds 1, 2 and 3, about 22,000 cycles each: largest answer
       39 cycles with the last fill beat in cycle 23 (SC data 17 to 19
       cycles after the snoop), and 38 with it in cycle 22 or 24 or with no
       fill
   * - ``snoop_sc_read_fill_burst``
     - As ``snoop_sc_read_fill`` on seed 1, with three fills presented back
       to back in each group instead of one, their last beat written in
       cycle 22, 15 or 8 of the snoop's answer time, so that an SC read
       earlier in the budget waits for six beats. Every answer must be
       within the bound, and the RTL's assertions run as in every test.
     - WR-6
     - passes on seed 1, about 19,000 cycles: largest answer 38 cycles
       (37 with the last beat in cycle 8), largest response wait 15 cycles.
       Before the line lock held off the response channel, ``a_lock_bound``
       in ``sfl_amo`` fired in the first round, at cycle 1919
   * - ``snoop_worst_answer``
     - One LSU with one way enabled (way 3 on seed 1), in TSO and then
       RVWMO. The test aims at the 40-cycle case of the worst-case snoop
       answer, in which fill beats and a held merge keep an AMO's line read
       waiting until a lone snoop's budget is spent. A store buffer entry of
       a cold line X holds a byte in word 0 and a byte in word 4, and an
       AMO.D of X follows. The snoop of X is presented as soon as the
       entry's MISS_OWN fill is done. The fills of eleven prefetched cold
       lines are then written into the way back to back, starting 0 to 7
       cycles after X's fill, so that the entry's write stays under way and
       sends the snoop back. Two free cycles in cycle 13, 14 or 15 of the
       answer time let the entry's second word in, after which the AMO is
       taken, and the beats after them run until the response hold-off ends
       them. Every answer must be within the bound, and the test fails when
       no answer reaches 40 cycles. Reports the largest answer by pattern,
       the count of each answer time from 30 cycles on, and in how many
       rounds the AMO took its line ahead of the snoop.
     - WR-1
     - fails on seed 1 (48 rounds, 13,970 cycles), listed in
       dv/known_failing.txt: largest answer 34 cycles under RVWMO and 31
       under TSO, none over 40, and the forced lookup took the line before
       the AMO in every round (tree 0849565). With four data macros per way
       the largest answer was 39 cycles. The
       AMO then took its line ahead of the snoop in 13 rounds, and in each of
       them the answer came 9 cycles after the AMO's result. In the 39-cycle
       rounds the line lock held the fill beats off from cycle 22, so the
       AMO was taken one cycle earlier than the 40-cycle case needs. In the
       other 35 rounds the forced lookup took the line before the AMO
   * - ``snoop_worst_answer_wide``
     - As ``snoop_worst_answer``, with one to three free cycles anywhere
       from cycle 12 to cycle 20. It adds rounds in which an LR of a cold
       line X, a byte store to X or to another owned line, and an SC or AMO
       of X follow each other, with the store's data 4 to 12 cycles after
       the snoop and the fill beats placed around a free cycle in cycle 17,
       19 or 21, or running without one. It runs only with ``SLOW=1``.
     - WR-1
     - fails on seed 1 (1,008 rounds, 238,099 cycles), listed in
       dv/known_failing.txt: largest answer 35 cycles in each mode, none
       over 40 (tree 0849565). The answer times from 30 cycles on were 30
       (458 answers), 31 (82), 33 (93), 34 (61) and 35 (9). The AMO took
       its line after the snoop in all 432 rounds behind a partial entry.
       All 288 SCs after an LR and a byte store failed, because the store's
       drain ends after the reservation has let the snoop go, and those
       rounds and the 288 with an AMO after the store reached 33 cycles at
       most. The run took 587 s, 377 s of processor time, beside layouts
       on seven of the eight cores, and a first run stopped at the former
       600 s limit at about cycle 187,000. With four data macros per way
       the largest answer was 39 cycles, and the AMO took its line ahead of
       the snoop in 28 of 432 rounds
   * - ``lock_set_snoops``, ``_seed2``, ``_seed3``
     - One LSU, in both modes. Line X is placed in way 2 of set 5 behind two
       loaded lines and owned, and two lines are loaded into ways 0 and 1 of
       nine other sets. In each round four other lines of set 5 are held in
       S, and an AMO.D of X, or an SC of X after an LR, gets its data in a
       set cycle. Three or four SnpToInvalid of the S lines are presented
       one a cycle, the first from 3 cycles before to 8 cycles after the
       lock's predicted first cycle *R*, without fills or with the fills of
       three PREFETCH.R of cold lines of the other sets, which go to way 2
       and so to X's macro groups, presented back to back up to *R*. A
       calibration round without snoops or fills sets *R* for each op and
       mode. A low ``l2_rsp_ready_o`` in cycle *t* + 1 is counted for the
       lock only when no held snoop met the hold-off condition in cycle *t*
       (as the L2 model computes it). The lock held its line in every cycle
       before such a cycle, so the span from the first to the last of them
       is at most the lock's length, and the test fails when it exceeds 12
       cycles (a lock in *R* to *R* + 11 holds the channel off in *R* + 1 to
       *R* + 12). It also fails a round without such a cycle, a channel
       that opens between them and an SC that fails.
     - MG-3
     - pass on seeds 1, 2 and 3, 292 rounds each: longest lock hold-off 8
       cycles (AMO and SC with fills, in both modes), every SC succeeded, no
       round undecided, and the largest snoop answer 13 cycles. Before the
       line lock let the word through lookups of its set (tree
       ``d14180c``), ``a_lock_bound`` fired in the 13th cycle of the lock
       in the round with three snoops presented from *R* + 3 and no fills,
       on every seed
   * - ``lock_set_snoops_three``
     - One LSU, RVWMO. Line X is the first line of an untouched set and is
       owned. Three other lines of the set are loaded and left in S by
       SnpToShared, and an AMO.D of X gets its data at the ROB head. Three
       SnpToInvalid of the S lines are presented one a cycle from *R* + 3,
       and in a second round from *R* + 2. *R*, the hold-off measure and the
       failing conditions are those of ``lock_set_snoops``, and the test
       also fails when the first snoop is not presented in its planned
       cycle.
     - MG-3
     - pass on seed 1: the longest lock hold-off is 7 cycles and the
       largest snoop answer 8 cycles. Before the line lock let the word
       through lookups of its set (tree ``d14180c``), ``a_lock_bound`` fired
       in the 13th cycle of the lock, with the snoops presented from
       *R* + 3, and the channel was held off for 13 cycles. The run takes
       about 1 s
   * - ``lock_set_pressure``
     - One LSU, both modes, the AMO.D and the SC after an LR, 48 rounds
       each after a calibration round. The first snoop is presented from
       *R* - 2 to *R* + 9, with 1 to 4 snoops of other lines of X's set one
       a cycle. The lines are in S, E or M and get SnpToInvalid or
       SnpToShared in turn, so that some answers carry data. Each round has
       no fill, the held fill of a PREFETCH.R of the first line of an
       untouched set (which goes to X's way, as X was placed the same way),
       the held fill of a PREFETCH.R of another line of X's set, or a
       PREFETCH.R younger than the op in X's full set, which evicts a
       victim. The fill or the prefetch is timed from *R* - 3 to *R* + 2.
       The hold-off measure and the failing conditions are those of
       ``lock_set_snoops``, and every snoop answer must be within 40 cycles.
     - MG-3
     - pass on seeds 1, 2 and 3 (seed 1 in CI): the longest lock hold-off
       is 8 cycles on each seed and the largest snoop answers are 19, 20 and
       20 cycles. Before the line lock let the word through lookups of its
       set (tree ``d14180c``), ``a_lock_bound`` fired in the round of RVWMO,
       AMO and four snoops from *R* + 3, and with the assertion stop lifted
       one round of each op and mode passed 12 cycles (up to 14), with four
       snoops, with an eviction and with a fill into X's way. A victim left
       in 37 of the 48 eviction rounds of seed 1, and in the others a snoop
       had freed a way first. The run takes about 20 s
   * - ``lock_longest``
     - One LSU, both modes, the AMO and the SC after an LR, 256 rounds
       around the specification's longest lock: a fill beat written into
       the op's macro group in the lock's first cycles and a snoop of an M
       line in the op's way or in the way that shares its macro groups,
       whose line read can refuse the word. The response hold-off of the
       lock must stay within 12 cycles and every snoop answer within 40.
       The test fails only on a rule broken, not when a case is not met.
     - MG-3
     - pass on seed 1: the 11-cycle case without a held merge (hold-off
       from *R* + 2 to *R* + 11 after a first beat in *R*) was reached in 28
       rounds, the longest hold-off was 10 cycles and the largest snoop
       answer 12 cycles. The 12-cycle case with a held merge was not
       reached, because the merge ended before the lock began in every
       round. The test also passes, with the same figures, on the tree
       before the word went through lookups, because its snoops are of
       other sets
   * - ``lock_way_flush``
     - One LSU, both modes, 65 rounds. A way flush of the op's way, or of
       the way that shares its macro groups, streams line reads of several
       dirty lines while an AMO or an SC after an LR to a line of that way
       or of another way performs. The hold-off bound, the op's result and
       memory against the reference model, the end of the flush and every
       snoop answer within 40 cycles are checked.
     - MG-3
     - pass on seed 1: the longest lock hold-off was 8 cycles and the
       largest snoop answer in the rounds 13 cycles. It also passes on the
       tree before the flush stopped overlapping its lookups during a lock,
       with a longest hold-off of 10 cycles, because the flush writes back
       a dirty line only every 3 to 4 cycles, so it does not catch that
       fault
   * - ``snoop_holdoff_stream_mh``, ``_seed2``, ``_seed3``
     - Four-LSU bench, two rounds. Every hart first writes 40 lines of its
       own, so that it holds them in M, and then misses on 8 cold lines,
       whose reads the L2 keeps. The L2 then keeps one SnpToInvalid of the
       hart's M lines queued behind the four outstanding, so that a new one
       is presented in the cycle a slot frees, until all 40 are answered,
       and it presents the 8 fills from 12 to 68 cycles into the stream.
       The reads are kept back because the L1 sends no miss while the
       stream keeps its coherence port busy. Two
       harts run in TSO and two in RVWMO, swapped between rounds. Every
       hart must have four snoops open in at least 40 cycles. The L2 model
       defers new snoops while a response has waited 40 cycles and fails a
       response not accepted within 93 cycles and an answer above 40.
       Reports the largest response wait and the largest answer.
     - HB-17
     - pass on seeds 1, 2 and 3, about 2,400 cycles each. On the RTL
       before the hold-off no response waited and the largest answer was 27
       cycles. On the merged hold-off and write priority RTL the largest
       response wait was 65 cycles (limit 80), the L2 deferred a snoop in
       480 cycles, and the largest answer was 27 cycles. With the line lock
       hold-off the three seeds give the same figures (limit 93)
   * - ``reset_rsp_in_flight``, ``_seed2``, ``_seed3``
     - One LSU, twelve resets of 1 to 4 cycles. A third of the resets come
       while the L2 streams SnpToInvalid of 16 owned lines and presents the
       fills of eight misses, once a response beat has been held off for 1
       to 4 cycles (or, where no hold-off comes, once a first beat is
       presented after the stream). A third come in
       the cycle after the first beat of one of four fills was accepted.
       The rest come while twelve fills, held in the L2 and then released
       together, go back to back, after 0 to 19 of their beats. The L2 model
       must present no response during the reset and owe nothing after it,
       and a beat owed before a reset must never be accepted after it. From
       the first cycle after each reset a load misses on a fresh line, and
       the lines whose fills were cut are loaded again. Each of them must be
       read from the L2 again, and the reference model checks every value.
     - HB-18
     - pass on seeds 1, 2 and 3, about 4,500 cycles each. On the RTL before
       the hold-off no beat was ever held off, so those four resets came
       after a first beat; 70, 66 and 62 beats were dropped. On the merged
       hold-off and write priority RTL four resets of each seed came with a
       beat held off, and 74, 70 and 66 beats were dropped
   * - ``sb_join_at_pick``, ``_seed2``, ``_seed3``
     - One LSU in RVWMO. Seeds 2 and 3 run only with ``SLOW=1``, because
       each takes about 170 s. Each round owns lines X and Y of two sets in M.
       Entry A (X, words 0 and 1) and entry C (Y, words 2 and 3) wait behind
       a store to a cold line and a store fence, and the test releases that
       line's fill, so A and C start in one pick about 19 cycles later. A
       store to X word 6, whose data is held, commits 8 to 26 cycles after
       the release, so it joins A before, at or after the pick. From 3
       cycles before to 1 cycle after that commit the L2 snoops Y itself or
       another line Z of the set of Y, so that the lookup meets the offer
       after the pick, then SnpToInvalid of X 1 to 4 cycles later and two
       snoops of other owned lines, which spend the budget of X in cycle 5
       of its answer time. Z is owned on seeds 1 and 3 and not present on
       seed 2, and seed 3 stalls 10% of the snoop responses. Every snoop
       must be answered within the bound, and the final memory must match
       the reference model. Counts the rounds in which the data of X
       returned by its snoop holds words 0 and 1 and not word 6. The ports
       do not show which words the drain offers or the data cache accepts.
     -
     - pass on seeds 1, 2 and 3, 760 rounds and 3,040 snoops each, largest
       answer 21, 22 and 21 cycles, no assertion fired. The data of X held
       words 0 and 1 without word 6 in 288, 280 and 288 rounds, all with the
       store to word 6 committed 18 to 25 cycles after the release, where
       it took an entry of its own. Up to 17 cycles it always went with A,
       and X came back with all three words or with none of them. So the
       join in the pick cycle lies at 17 or 18 cycles. The ports do not
       show whether any round had A accepted and C refused in one offer, so
       it is not known whether the test reached that case
   * - ``mshr_release_reuse``, ``_seed2``, ``_seed3``
     - One LSU, four passes: RVWMO and TSO with one way enabled, then TSO
       and RVWMO with two ways, 12 rounds each. Each round makes a line X
       dirty and takes it out by CBO.FLUSH, CBO.CLEAN, or a load or store
       to its set. Two loads of X (issued in one cycle, so on both pipes),
       a store and an AMO of X are held until the WriteBack of X reaches the
       L2 and then issued 1 to 4 cycles later. On even rounds the AMO comes
       first in program order and the store last, on odd rounds the other
       way round. Two rounds in three draw every release acknowledge at
       random from 150 to 400 cycles and snoop X 0 to 12 cycles after the
       reuse ops issue. The third uses one latency of 1 to 16 cycles, swept
       over the rounds. With one way and a short latency a load takes X out
       instead of a store (see ``mshr_sb_one_way``). The L2 model fails any
       read of X before the acknowledge, the reference model checks every
       load and AMO result, and the cycle watchdog checks progress. The
       test counts, from the ports, the ops of X presented while its release
       was outstanding whose result came after the acknowledge, and fails
       if any kind was never seen.
     -
     - pass on seeds 1, 2 and 3, 48 rounds each: 117, 118 and 118 loads
       and 20, 21 and 20 AMOs presented during a release with their results
       after the acknowledge, 26 to 27 load pairs in one cycle, 19 to 20
       stores committed during a release, 32 snoops of lines being released
       (answered in 3 cycles). The longest AMO commit to result was 452, 458
       and 428 cycles. Also passes on seeds 1, 2 and 3 with the MSHR
       allocation change of tree 422d684, with the same counts within 2
   * - ``mshr_amo_same_cycle``, ``_seed2``, ``_seed3``
     - One LSU. The delays from the address issue of an AMO and of a load
       to their reads are measured on absent lines first (19 and 11 cycles
       with the L2 request channel never stalled). Under RVWMO, at MSHR
       limits of 4 and 12, cold loads of other lines hold all MSHRs but one
       or two, with their fills kept in the L2 until X is read. An AMO of an
       absent line X is then issued, and one load of another doubleword of
       X is issued so that its miss would reach the MSHRs 12 cycles before
       to 3 cycles after the AMO's, or two loads from 3 before to 3 after,
       or eight loads one a cycle from 4 before, or eight loads of other
       cold lines, so that the AMO competes for an MSHR. The miss cycle is
       not seen at the ports, so the test counts the loads whose estimated
       miss cycle equals the AMO's and fails if there are none. It also
       reports, by offset, whether the first read of X was ReadShared or
       ReadUnique. Under TSO an AMO holds younger loads, so one round per
       shape checks progress and data only. The store buffer case of the
       same cycle cannot be driven, because an AMO performs only with the
       store buffer empty and no younger store commits before its result.
     -
     - pass on seeds 1, 2 and 3, 16 loads on each seed with the estimated
       miss in the AMO's cycle. The first read of X was ReadShared only
       with the load 11 or 12 cycles ahead, and ReadUnique from 10 cycles
       ahead on, so the load's miss joins the AMO's read across that whole
       range. The longest AMO commit to result was 67 cycles. The same
       figures on seeds 1, 2 and 3 with the MSHR allocation change of tree
       422d684
   * - ``mshr_release_random``, ``_seed2``, ``_seed3``
     - One LSU, 16 lines in four sets, two ways enabled and an MSHR limit of
       4, 800 random loads, stores, AMOs (random ``aq`` and ``rl``), LR/SC
       pairs, CBO.CLEAN and CBO.FLUSH and prefetches per pass, RVWMO then
       TSO. Every release acknowledge is drawn from 1 to 400 cycles, and the
       snoop injector tries a snoop in 3% of cycles, mostly of lines being
       released. Counts ops of a line presented during its release with
       their results after the acknowledge, and fails if loads or AMOs were
       never seen. A read of the line within 100 cycles of the acknowledge counts
       as one that waited.
     -
     - pass on seeds 1, 2 and 3 with the release order check: 122, 148
       and 108 loads and 36, 33 and 32 AMO, LR or SC presented during a
       release with their results after the acknowledge, 38, 55 and 53
       stores committed during a release, largest snoop answer 22, 32 and
       23 cycles over 1,389, 1,466 and 1,404 snoops
   * - ``mshr_sb_one_way``, ``_seed2``, ``_seed3``
     - One LSU with one way enabled, RVWMO then TSO, 48 rounds each. Line A
       is dirty, a store to line B of the same set is committed, and a
       store to A follows, either at once or issued in the cycle after the
       WriteBack of A reaches the L2. Acknowledges come after 1 to 24
       cycles by round. Both stores must be written and the L2 channels
       must go quiet within 5,000 cycles of the round's start.
     -
     - passes on seeds 1, 2 and 3 with the victim selection change of
       design review row MS-2 (tree 422d684), with at most 2 owner requests
       of the two lines in a round. On tree 9c64905, before that change, it
       failed on seeds 1, 2 and 3 in the second round (RVWMO, acknowledge
       after 1 cycle, store to A after its WriteBack): the two lines were
       read with ReadUnique in turn, each fill evicted before its entry
       wrote, 113 to 114 owner requests in 5,000 cycles. An earlier form of
       the test saw the same alternation in TSO with the two stores
       committed back to back
   * - ``release_after_snoop``
     - One LSU with one way enabled and the L2 answering reads in 12
       cycles. Line A is read in E, and a load of line B of the same set
       misses, so A is the victim. A SnpToShared or SnpToInvalid of A is
       presented from 4 cycles before to 40 cycles after the load issues,
       90 rounds. The L2 model fails a WriteBack or Evict of A presented
       while the snoop is unanswered, and the test fails unless a round has
       the snoop answered I without data and the Evict of A after the
       answer.
     -
     - passes on seed 1 (about 18,400 cycles): in 10 rounds the snoop of A
       is answered I without data and the release of A follows the answer,
       in 62 the snoop comes after the release, in 9 it is answered S before
       the Evict, and in 9 it takes A with data. Largest snoop answer 27
       cycles
   * - ``cbo_upgrade_race``
     - One LSU in TSO with the L2 answering reads in 12 cycles. Line A is
       held in S, and a store to line X, a CBO.FLUSH or CBO.INVAL of A and a
       store to A are committed in that order. X is owned, so that the line
       operation starts at once, or in I, so that it starts after the fill
       of X. The store data for A is given 0 to 10 (X owned) or 0 to 32 (X
       in I) cycles after the CBO commits, and in half of the rounds three
       other S lines are snooped at that time to keep the coherence port
       busy, 176 rounds. The requests of A in a round must be one of two
       orders. Either the store to A sends an Upgrade while A is in S, the
       release of A follows the Upgrade's response and matches the granted
       state (WriteBack for M, Evict for E), and a ReadUnique of A follows,
       or A is released from S with an Evict and a ReadUnique follows. Any
       other order fails the round, among them an Upgrade presented after
       the release, when A is in I, a second Upgrade, another request of A
       ahead of the release, or no ReadUnique after it. After each round the
       directory must record the LSU as owner of A, and a SnpToInvalid of A
       must return data. The test fails unless rounds of both orders are
       reached.
     -
     - passes on seed 1 (68,319 cycles): in 134 rounds the release of A
       follows the Upgrade's response, and in 42 the store to A asks with
       ReadUnique after the release. No Upgrade came after a release
   * - ``write_under_way_merge``
     - One LSU in TSO with one way enabled, release acknowledges after 150
       to 400 cycles and the request channel ready in 60% of cycles, no
       snoops, 64 rounds. Entry E1 holds one partial word of line P in bank
       *b* (row 0 or 1), and entry E2 of line Q, another set of the same
       way, holds a full word in bank *b* + 1 and partial words in bank *b*
       of both rows. The ReadUnique of P is kept in the L2 until the four
       stores have been committed and answered 0 to 7 cycles later, so that
       E1 and E2 are offered together after the fill. The data cache's
       ``a_write_under_way_ends`` checks the end of the write under way.
       The test does not count the rounds in which E2 starts a write under
       way behind the partial word of E1, because the drain offer and its
       ranks are not seen at the ports, and the load slot probe gives only
       the bank and way of a drain word, not its entry or rank.
     -
     - passes on seed 1 (64 rounds, 13,791 cycles)

Litmus tests
------------

The litmus tests run on the four-LSU bench. IRIW clocks all four LSUs, and
the other shapes clock two of them (``dv/tests/lsu2``, ``+HARTS=2``),
because an LSU that runs no thread would only answer snoops and would cost
about 40% of the simulation time. Each iteration places the two locations x
and y in new lines and warms random copies of them with loads, which go out
while the previous iteration runs. The iteration starts 10 cycles after
every thread has retired the previous one, but no sooner than 60 cycles
after the previous start (``+LITMUS_PERIOD``). The writing threads start
within 12 cycles of that point and the reading threads of MP, IRIW and CoRR
within 40, so that loads often meet the stores in flight. The core models
keep their random issue delays and 1% mispredictions, and the L2 snoops the
lines of the running round in 3% of cycles. A test runs a block of 75
iterations in each form and mode: RVWMO first, then TSO applied on every
hart through the MODEL register. The relaxed outcome of each iteration is
counted, and the relaxed outcome in a form that the mode forbids fails the
test.

A block runs in rounds of at most 250 iterations (``+LITMUS_ROUND``). Each
round is drained, its lines are recalled from every L1, and its events are
checked against the axioms of the mode on their own. Every iteration has
lines of its own and every thread runs the iterations in order, so no
ordering cycle can span two iterations, and the rounds together check what
one check of the whole block would. The fence, acquire and release edges of
the check grow with the square of the events checked together (797,336
edges for one fenced MP block of 400 iterations), so a block of 2,500
iterations is not checked at once.

.. list-table:: Litmus shapes
   :header-rows: 1

   * - test
     - threads
     - relaxed outcome
     - forbidden in
   * - ``litmus_mp``
     - st x; st y || ld y; ld x
     - y new, x old
     - TSO in every form, RVWMO with ``fence w,w`` and ``fence r,r`` or with
       AMOSWAP.RL and LR.AQ
   * - ``litmus_sb``
     - st x; ld y || st y; ld x
     - both old
     - both modes with ``fence w,r`` or with AMOSWAP.AQRL for the stores
   * - ``litmus_lb``
     - ld x; st y || ld y; st x
     - both new
     - TSO in every form, RVWMO with ``fence r,w`` or with AMOSWAP.RL
   * - ``litmus_iriw``
     - st x || st y || ld x; ld y || ld y; ld x
     - the readers see the stores in opposite orders
     - TSO in every form, RVWMO with ``fence r,r`` or with LR.AQ first
   * - ``litmus_2p2w``
     - st x=1; st y=2 || st y=1; st x=2
     - final x=1 and y=1
     - TSO in every form, RVWMO with ``fence w,w`` or with AMOSWAP.RL
   * - ``litmus_corr``
     - st x || ld x; ld x
     - new, then old
     - always

Each test name runs the plain and fenced forms, and ``<test>_atomic`` runs the
form with AMOs, LR and the AQ and RL bits. The ``tb_ideal_litmus_*`` tests
run every form on the behavioral LSU, so they check the tests and the axiom
check rather than the LSU.

The outcome counts of each test, form and mode are printed on ``LITMUS``
lines, with the number of runs, how often the relaxed outcome was seen and
whether the mode forbids it.

``make litmus`` runs every litmus test with 2,500 iterations per form and
mode, outside CI. It splits each test into 10 shards of 250 iterations on
seeds 1 to 10 (``litmus_mp_shard1`` and so on, set by ``LITMUS_ITERATIONS``
and ``LITMUS_SHARDS``), which ``make -j`` runs side by side in seed order.
``scripts/litmus_table.sh`` then adds up the shards' ``LITMUS`` lines per
test, form and mode and writes the sum to
``build/tests/litmus_outcomes.txt``. The target fails when a shard fails or
has no result, when a shard reports fewer blocks than its test runs, or when
a forbidden outcome was seen. A shard without a result adds nothing to the
table, so the script also sums a run that was stopped early. With ``make -j4 litmus`` four shards run at
a time.

Run time
~~~~~~~~

An iteration has no reset of its own. A test resets the harts once, and a
block writes the MODEL register on every hart before it starts. The table
gives the cost of one iteration as measured on tree 6ecc112, before the
rounds and the start on retirement, with ``+LITMUS_ITERATIONS=20`` on seed
1, from the binary of ``make test`` on five cores that other jobs shared.

.. list-table:: Where the time of a litmus iteration goes
   :header-rows: 1

   * - item
     - measured
   * - simulated cycles of one iteration, fixed 120-cycle schedule
     - 120, plus about 100 cycles before a round and 600 to 1,150 cycles of
       drain and line recall after it
   * - simulated cycles of one iteration, started on retirement
     - about 75 in plain SB and 160 in fenced SB (``litmus_sb``, 75
       iterations)
   * - processor time per simulated cycle, four LSUs / two LSUs clocked
     - 0.76 ms / 0.45 ms (``litmus_mp``, 12,596 and 12,317 cycles)
   * - share of processor time (``perf``, two LSUs)
     - 75% in the LSU model, 18% in the testbench classes, the rest in the
       simulator's scheduling
   * - printing
     - one progress line every 5,000 cycles and one line per outcome and
       block, too little to measure
   * - growth with the block length, before the rounds
     - ``litmus_mp`` with 400 iterations per block took 1.5 ms per cycle,
       twice the cost with 20 iterations (316 s for 210,574 cycles, 541 MB),
       because the snoop injector scanned every line of the test and the
       axiom check held every fenced block at once

Wall time on the shared machine was four to six times the processor time,
which accounts for the earlier figure of 2.3 s per iteration. The two-LSU
shape, the rounds and the start on retirement took the CI run of
``litmus_mp`` (75 iterations per form and mode) from 29.9 s to 17.2 s of
processor time and ``litmus_mp_atomic`` from 14.8 s to 10.2 s. The IRIW
tests still clock four LSUs, and waiting for all four threads made them
slower: ``litmus_iriw`` from 28.2 s to 32.0 s and ``litmus_iriw_atomic``
from 14.9 s to 21.2 s. The twelve litmus tests of CI took 159.7 s of
processor time together, one run each on the loaded machine.

With the fixed 120-cycle schedule of the earlier tests, the threads of the
fenced and atomic forms drifted apart. Their iterations took longer than
120 cycles, so every thread ran late by an amount that grew over the block,
and the threads no longer met. In 250 iterations per form and mode (tree
42f01d9, seed 1) fenced SB under RVWMO ended r0=0 r1=1 in 241 runs, atomic
SB ended r0=1 r1=0 in 245, and atomic MP, IRIW and 2+2W in both modes and
atomic LB under TSO ended with one outcome in 241 to 250 runs. The relaxed
outcome of such a form was barely tried. An iteration now starts only when
every thread has retired the one before, and the fenced SB of the CI run
above ended r0=0 r1=1 in 9 runs, r0=1 r1=0 in 8 and r0=1 r1=1 in 58.

Outcomes
~~~~~~~~

The table sums the 120 shards of a complete ``make -j2 litmus`` run (seeds
1 to 10 of every test, 2,500 iterations per form and mode, all passed) on
tree 0849565. The run was started under ``nice -n 19`` beside layouts on
seven of the eight cores and took 6,702 s from start to end. The shards
took 7,249 s of processor time. For about 19 minutes of that time both
shards were stopped, and for about 18 more minutes one was, while the
protocol models and the snoop sweeps ran, so the wall times of
``litmus_sb_shard3`` and ``litmus_sb_atomic_shard3`` (1,301 and 2,330 s)
include the stop. The complete runs on trees 62b2e60 and 6de135d also saw
no forbidden outcome. The forbidden column counts the relaxed outcome in a
form that the mode forbids.

.. list-table:: Litmus outcomes of ``make litmus``
   :header-rows: 1
   :widths: 18 8 8 7 8 9 42

   * - test
     - form
     - mode
     - runs
     - relaxed
     - forbidden seen
     - outcomes
   * - ``litmus_mp``
     - plain
     - RVWMO
     - 2,500
     - 420
     - 0
     - flag=0 data=0: 947; flag=0 data=1: 574; flag=1 data=0: 420; flag=1 data=1: 559
   * - ``litmus_mp``
     - fence
     - RVWMO
     - 2,500
     - 0
     - 0
     - flag=0 data=0: 933; flag=0 data=1: 1461; flag=1 data=1: 106
   * - ``litmus_mp``
     - plain
     - TSO
     - 2,500
     - 0
     - 0
     - flag=0 data=0: 992; flag=0 data=1: 936; flag=1 data=1: 572
   * - ``litmus_mp``
     - fence
     - TSO
     - 2,500
     - 0
     - 0
     - flag=0 data=0: 1006; flag=0 data=1: 1379; flag=1 data=1: 115
   * - ``litmus_mp_atomic``
     - atomic
     - RVWMO
     - 2,500
     - 0
     - 0
     - flag=0 data=0: 271; flag=0 data=1: 1786; flag=1 data=1: 443
   * - ``litmus_mp_atomic``
     - atomic
     - TSO
     - 2,500
     - 0
     - 0
     - flag=0 data=0: 648; flag=0 data=1: 1688; flag=1 data=1: 164
   * - ``litmus_sb``
     - plain
     - RVWMO
     - 2,500
     - 1,435
     - 0
     - r0=0 r1=0: 1435; r0=0 r1=1: 459; r0=1 r1=0: 459; r0=1 r1=1: 147
   * - ``litmus_sb``
     - fence
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=1: 280; r0=1 r1=0: 268; r0=1 r1=1: 1952
   * - ``litmus_sb``
     - plain
     - TSO
     - 2,500
     - 1,441
     - 0
     - r0=0 r1=0: 1441; r0=0 r1=1: 462; r0=1 r1=0: 449; r0=1 r1=1: 148
   * - ``litmus_sb``
     - fence
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=1: 296; r0=1 r1=0: 252; r0=1 r1=1: 1952
   * - ``litmus_sb_atomic``
     - atomic
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=1: 257; r0=1 r1=0: 256; r0=1 r1=1: 1987
   * - ``litmus_sb_atomic``
     - atomic
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=1: 237; r0=1 r1=0: 272; r0=1 r1=1: 1991
   * - ``litmus_lb``
     - plain
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 2020; r0=0 r1=1: 255; r0=1 r1=0: 225
   * - ``litmus_lb``
     - fence
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 2478; r0=1 r1=0: 10; r0=0 r1=1: 12
   * - ``litmus_lb``
     - plain
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 2180; r0=0 r1=1: 143; r0=1 r1=0: 177
   * - ``litmus_lb``
     - fence
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 2476; r0=0 r1=1: 13; r0=1 r1=0: 11
   * - ``litmus_lb_atomic``
     - atomic
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 1971; r0=0 r1=1: 279; r0=1 r1=0: 250
   * - ``litmus_lb_atomic``
     - atomic
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 2030; r0=0 r1=1: 278; r0=1 r1=0: 192
   * - ``litmus_iriw``
     - plain
     - RVWMO
     - 2,500
     - 43
     - 0
     - x,y=00 y,x=00: 432; x,y=00 y,x=01: 203; x,y=00 y,x=10: 128; x,y=00 y,x=11: 243; x,y=01 y,x=00: 182; x,y=01 y,x=01: 73; x,y=01 y,x=10: 131; x,y=01 y,x=11: 147; x,y=10 y,x=00: 111; x,y=10 y,x=01: 132; x,y=10 y,x=10: 43; x,y=10 y,x=11: 95; x,y=11 y,x=00: 192; x,y=11 y,x=01: 131; x,y=11 y,x=10: 102; x,y=11 y,x=11: 155
   * - ``litmus_iriw``
     - fence
     - RVWMO
     - 2,500
     - 0
     - 0
     - x,y=00 y,x=00: 112; x,y=00 y,x=01: 234; x,y=00 y,x=11: 156; x,y=01 y,x=00: 254; x,y=01 y,x=01: 398; x,y=01 y,x=11: 402; x,y=11 y,x=00: 175; x,y=11 y,x=01: 440; x,y=11 y,x=11: 329
   * - ``litmus_iriw``
     - plain
     - TSO
     - 2,500
     - 0
     - 0
     - x,y=00 y,x=00: 308; x,y=00 y,x=01: 202; x,y=00 y,x=11: 297; x,y=01 y,x=00: 229; x,y=01 y,x=01: 107; x,y=01 y,x=10: 24; x,y=01 y,x=11: 315; x,y=10 y,x=01: 25; x,y=10 y,x=11: 10; x,y=11 y,x=00: 273; x,y=11 y,x=01: 287; x,y=11 y,x=11: 415; x,y=11 y,x=10: 7; x,y=10 y,x=00: 1
   * - ``litmus_iriw``
     - fence
     - TSO
     - 2,500
     - 0
     - 0
     - x,y=00 y,x=00: 121; x,y=00 y,x=01: 247; x,y=00 y,x=11: 173; x,y=01 y,x=00: 255; x,y=01 y,x=01: 370; x,y=01 y,x=11: 401; x,y=11 y,x=00: 164; x,y=11 y,x=01: 438; x,y=11 y,x=11: 327; x,y=01 y,x=10: 1; x,y=10 y,x=01: 2; x,y=11 y,x=10: 1
   * - ``litmus_iriw_atomic``
     - atomic
     - RVWMO
     - 2,500
     - 0
     - 0
     - x,y=00 y,x=01: 33; x,y=00 y,x=11: 87; x,y=01 y,x=00: 19; x,y=01 y,x=01: 182; x,y=01 y,x=11: 508; x,y=11 y,x=00: 82; x,y=11 y,x=01: 469; x,y=11 y,x=11: 1120
   * - ``litmus_iriw_atomic``
     - atomic
     - TSO
     - 2,500
     - 0
     - 0
     - x,y=00 y,x=01: 32; x,y=00 y,x=11: 80; x,y=01 y,x=00: 22; x,y=01 y,x=01: 209; x,y=01 y,x=11: 495; x,y=11 y,x=00: 80; x,y=11 y,x=01: 492; x,y=11 y,x=11: 1090
   * - ``litmus_2p2w``
     - plain
     - RVWMO
     - 2,500
     - 279
     - 0
     - x=1 y=1: 279; x=1 y=2: 738; x=2 y=1: 792; x=2 y=2: 691
   * - ``litmus_2p2w``
     - fence
     - RVWMO
     - 2,500
     - 0
     - 0
     - x=1 y=2: 457; x=2 y=1: 790; x=2 y=2: 1253
   * - ``litmus_2p2w``
     - plain
     - TSO
     - 2,500
     - 0
     - 0
     - x=1 y=2: 829; x=2 y=1: 739; x=2 y=2: 932
   * - ``litmus_2p2w``
     - fence
     - TSO
     - 2,500
     - 0
     - 0
     - x=1 y=2: 555; x=2 y=1: 776; x=2 y=2: 1169
   * - ``litmus_2p2w_atomic``
     - atomic
     - RVWMO
     - 2,500
     - 0
     - 0
     - x=1 y=2: 196; x=2 y=1: 215; x=2 y=2: 2089
   * - ``litmus_2p2w_atomic``
     - atomic
     - TSO
     - 2,500
     - 0
     - 0
     - x=1 y=2: 348; x=2 y=1: 327; x=2 y=2: 1825
   * - ``litmus_corr``
     - plain
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 1381; r0=1 r1=1: 1116; r0=0 r1=1: 3
   * - ``litmus_corr``
     - fence
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 1084; r0=0 r1=1: 14; r0=1 r1=1: 1402
   * - ``litmus_corr``
     - plain
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 1442; r0=1 r1=1: 1057; r0=0 r1=1: 1
   * - ``litmus_corr``
     - fence
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 1084; r0=0 r1=1: 21; r0=1 r1=1: 1395
   * - ``litmus_corr_atomic``
     - atomic
     - RVWMO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 1493; r0=1 r1=1: 1006; r0=0 r1=1: 1
   * - ``litmus_corr_atomic``
     - atomic
     - TSO
     - 2,500
     - 0
     - 0
     - r0=0 r1=0: 1530; r0=1 r1=1: 969; r0=0 r1=1: 1

No forbidden outcome was seen, and every round passed the axiom check of
its mode. MP never relaxed under TSO, in any form, nor in the fenced and
atomic forms under RVWMO. Plain MP under RVWMO relaxed in 420 of 2,500
runs. RVWMO allows that outcome without a fence, and the test counts it as
allowed, so the requirement that MP never relax is read as MP with fences
or AMOs in either mode and every MP form under TSO. Plain SB relaxed in both
modes (1,435 and 1,441 of 2,500), which both modes allow, and never with a
fence or AMOs. Plain IRIW and 2+2W relaxed only under RVWMO, which allows
them (43 and 279 of 2,500). LB never relaxed, although RVWMO allows it
in the plain form, and CoRR never relaxed.

Program replay
--------------

The test ``replay_<program>`` reads ``dv/tests/cases/<program>.trace``
(Programs and traces), places the trace's initial doublewords in the L2 and
in the reference model, and hands the operations to the core model of the
one-LSU bench in program order. The core model issues them out of order with
random delays of up to 12 cycles, mispredicts in 2% of cycles (the killed
operations are dispatched again, as after a refetch), and the L2 snoops the
program's lines in 2% of cycles. Every load value, AMO old value, LR value
and SC result must equal the trace, and every load of the trace must retire.
The reference model checks the same loads against its own program-order
view.

The trace records one pass through each LR/SC retry loop, so the replay
cannot run a failed SC again, and every SC must succeed where the trace has
it succeed. A snoop to the reserved line may end the reservation under the
interface specification (Reservation): a snoop accepted before the LR's
result, a snoop still refused when its 8-cycle hold runs out, and any snoop
after the 64-cycle window. The injector therefore never snoops the line of
an LR from the cycle in which the core model fetches the LR until the
reservation ends with an SC or the next LR, and the core model fetches an LR
only after every snoop to its line has been answered. Every other line is
snooped as before. The test reports how many snoop draws lost a line in this
way. ``replay_atomic_lrsc`` runs on seeds 1 to 5.

L2 errors
---------

The L2 model can answer each request type with an error, at a rate set per
type, and its snoop injector then favors lines that are filling or being
released, so that snoops cross the erroring requests. It checks the outcome
that the interface specification gives for each type. An error response
keeps the opcode the request would have received and has no data. A
WriteBack that ends in an error loses its data in the L2. Every error on a
ReadUnique, Upgrade, WriteBack or Evict must be followed by exactly one pulse
of ``bus_err_valid_o`` with its line within three cycles of the response,
and a pulse that no error response owes is an error. A load may fault only
on a line that had an error response. The reference model stops checking the
values of a line once the bus error for it is seen. The L2 model also checks
that a line keeps the state the error left it in: a read from the L1 of a
line that the directory still records as shared (after an Upgrade error) is
an error.

.. list-table:: Error tests
   :header-rows: 1

   * - test
     - traffic
     - errors on
   * - ``err_read_shared``
     - 75% loads over 40 lines
     - 15% of ReadShared
   * - ``err_read_unique``
     - 70% stores over 96 lines
     - 20% of ReadUnique
   * - ``err_upgrade``
     - lines loaded, made shared by SnpToShared, then stored to
     - 25% of Upgrade
   * - ``err_writeback``
     - 60% stores over 24 lines of one set
     - 20% of WriteBack
   * - ``err_evict``
     - 95% loads over 24 lines of one set
     - 20% of Evict
   * - ``err_mixed``
     - random traffic with fences and mispredictions
     - 3% of every request type

Each test fails when no error of its type was sent.

Seeds
-----

Random top-level tests run on five fixed seeds in ``make test``: seed 1 under
the test's own name and seeds 2 to 5 as ``<test>_seed<n>``. The list is
``SEEDED_TESTS`` in ``dv/tests.mk``. The litmus tests run on seed 1 only
in ``make test``, because each already runs 75 iterations per form and mode
with random timing, and ``make litmus`` runs them on seeds 1 to 10. A seed
on which a test once failed stays
in the suite under its own name (``dr03_snoop_sb_nonhead_seed2`` and
``dr03_snoop_sb_nonhead_seed5``; seed 1 of ``lsu_random`` and ``mh_random``).

Build and run times
-------------------

The top-level benches do not compile the LSU together with the testbench.
Verilator first builds ``sfl_lsu`` alone as a library (``--lib-create``) from
``dv/tests/model/model.f``, once for each set of LSU parameters that the
bench's ``-G`` lines and the test's ``VFLAGS`` give. The testbench is then
verilated and compiled once, in ``dv/tests/lsu``, and instantiates the
library's wrapper through a shell with the ports and parameters of
``sfl_lsu``, which ``dv/tests/model/shell.awk`` generates from
``rtl/top/sfl_lsu.sv`` into the build folder, so the shell cannot drift from
the top. The one-LSU, four-LSU and behavioral benches run that one binary.
``dv/tests/lsu_min`` copies its compiled objects and links them with the
library of the smallest build. This works because the library's ports are
package types that no LSU parameter changes, so every library has the same
wrapper. Verilator draws the wrapper's check value at random on every run,
so each library takes the value of the default library before it is
compiled. The LSU has no timing constructs, so only the testbench is built
with ``--timing``. A hierarchical build (``hier_block``) is not used, because
Verilator 5.052 refuses it together with ``--timing``.

The top's enables are set at time 0 from the plusargs, and every clock is the
clock source gated by one of them, the loopback ports' clock included. An LSU
that a test does not use therefore sees no clock edge and costs no
simulation time. The LSUs, their port bundles and the loopback ports are
all clocked through the same kind of gate, so none of them sees its edge a
step before the others.

The library contains the design's assertions and the bound performance
probe, and it is built with the same ``--assert``, ``--x-assign unique`` and
``--x-initial unique`` settings as before. A failing assertion in the library
stops the test with ``%Error`` and ``$stop``. This was tried with an
assertion that fails on the first store completion, added to a copy of the
tree, which stopped ``lsu_hit_miss`` in cycle 279. The log of ``lsu_random``
on seed 1 from the library bench matches, line for line apart from run
times, the logs of benches that compile the LSU with the testbench.

The C++ is built at ``-O1`` (``SIM_OPT``), with the run-once construction
code at ``-O0`` and long functions split. Compiles go through ``ccache`` when
it is installed (``.ci/run`` installs the Debian package), with the cache in
``$(BUILD)/ccache``. A rebuild after a change of one RTL line therefore
compiles only the generated files that changed, unless the change alters the
model's header, which all files include. Under ``make -j N`` the C++ compiles
take the job slots of make, so N bounds the whole run; without ``-j`` each
build takes ``SIM_JOBS`` compile jobs.

Where the build time of the one-LSU bench goes was measured on a bench that
compiled the LSU with the testbench, at three compile jobs: the Verilator run
took 50 s on one thread, and the 193 C++ files took 1,560 s of compile time
in all (design 835 s, testbench classes 581 s, Verilator's runtime 39 s).
The design alone generates about 62 MB of C++. Compiling one design file
at ``-O0`` instead of ``-O1`` saved a quarter of its time and one testbench
file half. ``-O0`` was not taken up, because the tests would run slower. On
the behavioral bench, a testbench class file compiled in 12 s at ``-O0``
against 27 s at ``-O1``, but ``tb_ideal_random`` then took 4.7 s of processor
time instead of 0.5 s, and ``tb_ideal_lsu_throughput`` 84 s instead of 9 s.

The figures below are processor time (user and system), measured with
``/usr/bin/time`` on tree 57b77fb, which builds the testbench once, from an empty
``ccache`` folder, with ``taskset -c 4-7 make -j2`` on the shared eight-core
machine at a load of about 28. Wall-clock times at that load were two to
eight times the processor time, so they are not given.

.. list-table:: Build and run times (processor time)
   :header-rows: 1

   * - item
     - processor time
   * - LSU library at the default parameters, with coverage (125 C++ files)
     - 437 s, of which the Verilator run is 61 s
   * - testbench shared by every top-level bench (206 C++ files)
     - 776 s, of which the Verilator run is 8 s
   * - ``make mutants MUTANT_UNITS=sfl_agu`` (row M016 with its baseline)
     - 167 s, of which 61 s went to verilating the library again for the
       baseline, because the build folder was named differently from the
       earlier build (since fixed)
   * - row M016 alone, every compile served by ``ccache``
     - 71 s, of which the Verilator run is 63 s
   * - ``lsu_random`` run, seed 1
     - 13 s
   * - ``lsu_min_random`` run, seeds 1 and 2
     - 5 s and 4 s
   * - the LSU library compiled at ``-O2`` instead of ``-O1``
     - 442 s of C++ compile against about 376 s
   * - ``lsu_random``, ``dr05_reader_writer`` and ``mh_random`` runs, library at ``-O1`` / ``-O2``
     - 14.6 / 14.2 s, 30.6 / 30.2 s, 13.3 / 11.6 s

The library stays at ``-O1``. At ``-O2`` it compiles 18% longer, while the
three tests ran 1% to 13% faster, one run each on the loaded machine. The
testbench classes, which stay at ``-O1``, take much of each run, and the
two libraries and every mutant row would pay the longer compile, so the
gain is not clear.

Before the testbench was shared, each of the five top-level benches
(``lsu``, ``lsu4``, ``lsu_min``, ``ideal`` and ``ideal4``) compiled the
testbench classes on its own, so the test stage spent about four times the
testbench figure above on compiles that are now made once.

``scripts/elab.sh`` finds combinational loops with Yosys ``check
-force-detailed-loop-check``, which follows each bit through every cell,
instead of splitting every cell into single bits and searching for strongly
connected components. The split took about 70 s of the 94 s that the
smallest build needed, and the check now takes 20 s for that build and 55 s
for the default build (loaded machine). A loop added to a copy of
``sfl_lsu`` was found by the new check. ``make -j2 elab`` runs both builds
at once.

Continuous integration
----------------------

``.ci/run`` runs ``make lint test elab coverage formal mutants``. Lint, test,
coverage and mutants run one after another, each with ``make -j N`` and
``SIM_JOBS=N``, where N is the core count from ``nproc``. The proofs and the
elaboration run beside them from the start, each with a quarter of the job
slots (one slot below eight cores), because each is mostly one long
single-threaded job. It runs with an empty home folder, installs a missing
tool where the package manager can, and prints the wall-clock and processor
time of every stage. A stage that fails does not stop the later ones, and the
run fails at the end if any stage failed. CI on the submitting machine must
finish within 120 minutes, so the run is sized for two cores and 24 GiB.

The stages share work where a check would otherwise run twice:

* The testbench is compiled once for every top-level test (see Build and run
  times). The LSU library at the default parameters is built with line,
  branch and user coverage and the bound cover points of
  ``dv/coverage/cover.f``, so every one-LSU and four-LSU test writes its own
  coverage data. ``make coverage`` merges the data of each test it measures
  whose run is newer than the bench binary and ``dv/tests.mk``, and runs the
  others itself.
* The four-LSU tests start first in the ``make -j`` queue, because each runs
  several times longer than a one-LSU test.
* The baseline runs of ``make mutants`` share the main build, so a bench
  that several catching tests use is built once, and a pass of ``make test``
  on an unchanged binary is kept. A row with a top-level test verilates only
  its own LSU library and relinks the compiled testbench with it. The rows then run one per core
  (``MUTANT_JOBS``), capped at one row per 2 GiB of free memory. The
  Verilator run of a row takes one core, and its C++ compile shares the job
  slots of ``make -j``. A row of an LSU unit changes 5 of the 90 generated
  files of the LSU library (measured on M029), so ``ccache`` serves the rest.

Four of the 16 build lists (``lq64``, ``sq48``, ``mshr12`` and ``ways8``)
give only the default parameters, so lint reads them once, as ``default``.

Lint is mostly Verilator. A ``-Wall`` lint of a full-size build takes 46 s
of processor time, because Verilator runs nearly all of its passes even with
``--lint-only``, while slang takes about a second. The lint jobs already run
in parallel under ``make -j``.

.. list-table:: CI stage times, wall-clock and processor time
   :header-rows: 1

   * - stage (target)
     - tree fd80501, eight cores
     - tree 093ebe6, seven cores
   * - lint (``make lint``)
     - 92 s, 331 s
     - 104 s, 458 s
   * - test (``make test``)
     - 1,507 s, 6,706 s
     - 1,153 s, 6,098 s (303 tests)
   * - elab (``make elab``, beside the others)
     - 107 s, 114 s
     - 675 s, 549 s (eight builds)
   * - formal (``make formal``, beside the others)
     - 1,148 s, 835 s (24 tasks)
     - 1,989 s, 1,529 s (31 tasks)
   * - coverage (``make coverage``)
     - 13 s, 14 s
     - 36 s, 46 s
   * - mutants (``make mutants``, 30 rows)
     - 1,050 s, 3,511 s
     - 650 s, 4,051 s
   * - all (``.ci/run``)
     - 2,662 s, 11,511 s
     - 1,989 s, 12,731 s

The first column is one run of ``.ci/run`` in a fresh clone of tree fd80501
on the eight-core machine, beside a layout and a full-size synthesis. The
second is one run of ``taskset -c 1-7 bash .ci/run`` (seven cores) in a
fresh clone of tree 093ebe6 with an empty home and ``ccache`` folder, beside
a full-size synthesis on the eighth core. In that run the five rows of the
store buffer's mutants whose lines a late change had moved were reported as
line-gone, so the mutant stage failed. The rows were pointed to their new
lines, and ``make mutants MUTANT_UNITS=sfl_sb`` then killed six of the seven
rows and M014 survived as waived. Elaboration has since gone back to the
default and smallest builds, which took 114 s of processor time before.

The testbench is now compiled once instead of once per top-level bench, which
took about 3,100 s off the test stage, but the suite grew by the snoop tests
of this release (about 700 s), seven proof tasks were added (about 700 s),
and the mutant rows took 540 s more. Two cores need at least half of the
processor time, so about 103 minutes for the present tree. That misses the
aim of 75 minutes and is close to the 120-minute limit of one CI run. No run
on two cores was made on this tree. The largest items left are the test runs
(3,797 s, of which the litmus and four-LSU tests take most), the testbench
and LSU library builds (about 1,200 s), the twelve mutant rows with a
top-level test, each of which spends about 63 s in Verilator on its own LSU
library, and the SQ hand-off proof (about 1,100 s).

Translation and atomics tests
-----------------------------

These tests drive translation from the walker model and dispatch AMO, LR, SC,
CBO and prefetch ops. Every one also runs against the behavioral LSU, which
translates through the same reference and performs AMO, LR and SC at commit,
as ``tb_ideal_<test>`` (``sr4_sc_aq_sb`` on the four-LSU behavioral bench).
There the checks of the walker port, the L2 port and the register port are
skipped, so those runs check the tests and models, not a design. Every
``tb_ideal_*`` version passes. The status column gives one run of each test on
seed 1 against the RTL as merged from the integration branch with the DTLB and
the atomics unit (``dv/tests/lsu``), except ``sr4_sc_aq_sb``, whose four-LSU
RTL bench was not built. The failures are in the known-failing list with the
cycle and operation where each first went wrong.

.. list-table::
   :header-rows: 1
   :widths: 22 48 10 20

   * - test
     - what it checks
     - review row
     - status
   * - ``xl_sv39_pages``, ``xl_sv48_pages``
     - S mode with ASID 5. Eight 4 KiB pages on reversed frames, a 2 MiB and
       a 1 GiB page and a second mapping of one frame, random loads, stores
       and FENCEs with kills, walk fills 20 to 50 cycles late in any order.
       No access may fault.
     -
     - pass on seeds 1 to 45
   * - ``xl_permissions``
     - Every access type (load, store, AMO, LR, SC, CBO, prefetch) on pages
       that are read-only, read-write, execute-only, user, RWX, W-only
       (reserved) and invalid, in S mode, S with SUM, S with MXR and U mode.
       Cause and ``tval`` of each fault, and no fault where none is due.
     -
     - passes (tree ``cdd5903``). On earlier RTL a faulting SC got a second
       ``amo_done``
   * - ``xl_split_fault``
     - A split load whose first part forwards from an older store and whose
       second part falls in an unmapped page (page fault, ``tval`` the next
       page) or a read-only page, and split stores into a read-only page.
       Exactly 36 ops must trap.
     - DR-11
     - passes
   * - ``dtlb_smoke``, ``_seed2``, ``_seed3``
     - S mode with ASID 1 over 40 4 KiB leaves and a global 2 MiB leaf, all
       with A and D clear, mapped one to one. Random loads, stores and
       FENCEs with kills, including line and page crossings and loads a few
       bytes below a recent store, so some accesses reach the unmapped pages
       next to the regions. Seven split and single accesses at the edges of
       the mapped pages follow, and exactly six of them must trap with the
       fault and ``tval`` of their first faulting part. Every page touched
       must have A set and none D without A.
     - SR-6
     - passes on seeds 1, 2 and 3, six page-edge accesses trapping on each.
       Seed 1 failed before the walker became the core model's translation
       reference in this test: an 8-byte load at 0x805fffff took the page
       fault (cause 13, ``tval`` 0x805fffff) of its first part, which the
       RTL reports as specified, while the model expected none
   * - ``xl_pmp_pma``
     - M mode under Bare: uncached, read-only and non-atomic PMA regions, a
       locked read-only NAPOT region, an unlocked one and an address above
       48 bits. S mode under Sv39: a TOR boundary inside a 2 MiB page with
       the upper part read-only, then the PMP changed to writable and back,
       each change followed by SFENCE.VMA. Exactly 40 ops must trap.
     - DR-08
     - passes
   * - ``xl_walks``
     - Eight loads of one new page make one walk. Sixteen new pages at once
       must keep all four walk IDs busy. Random traffic over 80 pages, more
       than the 48 entries.
     -
     - passes (at most 4 walks outstanding)
   * - ``xl_sfence_asid``
     - One VA on different frames under two ASIDs and a global page in both.
       SFENCE.VMA by ASID must remove the private entry (one new walk) and
       keep the global one (no walk). Remaps fenced by address and ASID and
       by address. A full fence removes the global entry.
     -
     - passes
   * - ``xl_accessed_on_fault``
     - Sv39 pages with A and D clear, one page per access: loads, stores,
       AMOs, LR and SC on read-only, read-write, execute-only and user pages
       under S without and with SUM or MXR, and under U. After each access
       has retired or trapped, the leaf must have A set when the access was
       permitted and A clear when it took a page fault.
     -
     - passes (tree ``cdd5903``). Before the walk request carried the
       privilege, SUM, MXR and access type and the walker model checked the
       leaf before it set A, A was set in all nine leaves whose access faulted
       (first a store to a read-only page, cycle 167)
   * - ``xl_walk_id_head``, ``xl_walk_id_head_min``
     - Sv39 in S mode over clean pages (V, R, W and A set, D clear) that are
       already in the DTLB. The oldest store issues 12 cycles after its
       dispatch, after younger stores and AMOs to other clean pages have each
       taken a walk ID for their D update: a store, AMO, store and AMO (four
       holders), with a fifth store or AMO in the later rounds. Eight rounds
       put the AMOs on load pipe 0, on load pipe 1 or one on each. The D
       update of the oldest store must be presented while it is the ROB
       head, every op must complete, and every page must end with D set. A
       round that is not done within 2,000 cycles stops the run with the
       cycle watchdog. ``xl_walk_id_head_min`` runs on the smallest build.
     -
     - passes on seed 1 (tree ``cbe292a``): the eight rounds end in cycle
       2,812 with 44 D update requests, and in cycle 2,956 on the smallest
       build. Before a releasing part took the walk ID over, round 0 stopped
       in cycle 2,142 (2,162 on the smallest build) with the oldest store
       never given ``st_done`` and no D update presented
   * - ``xl_walk_id_takeover``, ``_seed2`` to ``_seed5``
     - Sv39 in S mode. A held load is the ROB head. Behind it, two loads
       walk two 4 KiB pieces of one clean 2 MiB page together, and the walk
       of the second piece is held. The leaf is then given D in memory, as
       another hart would do. Three younger stores hit clean pages and take
       walk IDs for their D updates, so all four IDs are busy when the
       oldest store hits the 2 MiB entry with D clear. The held fill, with D
       set, is presented from 2 cycles before to 13 cycles after the store
       is released, one offset a round. After each round, four loads to new
       pages are issued together with every fill held, and all four walk
       IDs must be requested within 64 cycles, because no op is in flight.
       The run stops at the first round that fails. At the end, 520 loads
       are run one at a time so that ``rob_head_i`` names each of the 512
       ROB indices, and no D update may be presented. The walker model also
       checks every D update against the ROB head (a store, AMO, SC or
       CBO.ZERO of that page). The test does not run against the behavioral
       LSU.
     -
     - passes on seeds 1 to 5 (tree ``07fa8e8``): on seed 1 all 16 rounds
       walk both pieces, 9 D updates of the oldest store are presented, and
       every probe gets four walk IDs. Before an unsent D update was dropped
       when its owner executes again without needing D, round 2 (fill in
       the store's issue cycle) failed on every seed: the store completed 9
       cycles after its issue without a D update, the probe got three walk
       IDs (cycle 1,600 on seed 1), and a D update of the store's page was
       presented under a load with the store's ROB index (cycle 4,958)
   * - ``xl_walk_id_wait_younger``
     - Sv39 in S mode, walker at 20 cycles and L2 at 120 in round 0. Page Q
       has A and D set and is not in the DTLB, and pages P1 to P5 are clean
       (V, R, W and A set, D clear) and were loaded into the DTLB after a
       full SFENCE.VMA. In program order a load H of a new line in Q, stores
       S1 to S3 to P1 to P3, a store S4 to P4 and an AMO A5 to P5 are
       dispatched in two cycles. H issues at once and S1 to S3 four cycles
       after the first dispatch, so H's walk and the D updates of S1 to S3
       hold all four walk IDs. S4 (store pipe) and A5 (load pipe) issue
       together 16 cycles after it. The other 47 rounds sweep the issue of
       S4 from 8 to 30 cycles, A5 one cycle before or after S4, load pipe 0
       or 1, the walker at 16, 20 or 24 cycles and the L2 at 100, 120 or
       140. Each round prints whether S4 and A5 reached E2 inside H's walk
       (``WAIT_WALK``), together after its fill (``WAIT_AFTER_FILL``) or
       apart, from the walk requests, the fill and the issue cycles, and
       at least one round must be ``WAIT_WALK``. Every op must complete
       within 2,000 cycles of its round (the cycle watchdog), each writer
       must have a D update of its page accepted while it is the ROB head,
       no page of S1 to A5 may be walked in the round, every page must end
       with A and D set and its PPN unchanged, and memory must match the
       reference model. The test does not run against the behavioral LSU.
     -
     - fails on seed 1 (tree ``d14180c``): in round 0 S1 to S3 take IDs 1 to
       3, S4 and A5 reach E2 in cycle 254 inside H's walk on ID 0, S1 to S3
       get their D updates in cycles 409, 440 and 471, and S4 never gets
       ``st_done`` and no D update of P4 or P5 is presented, so the round
       stops in cycle 2,233
   * - ``xl_dirty_random``, ``_seed2``, ``_seed3``
     - Sv39 in S mode. Sixteen rounds of 30 random ops over ten clean pages
       (A set, D clear) and three pages with A and D set, all new to the
       DTLB in each round: loads, stores, AMOs, LR followed by an SC to the
       same address, and CBO.ZERO, with issue delays of up to 16 cycles. The
       walker latency is drawn from 8 to 48 cycles and the L2 latency from
       30 to 150 cycles in each round. No op may go 2,000 cycles without one
       retiring (the cycle watchdog), every op must retire without a trap,
       memory must match the reference model, every clean page must end
       with D set when a store, AMO, successful SC or CBO.ZERO to it retired
       and with D clear when none did (a page written only by failed SCs is
       not checked), and the walker model checks every D update against the
       ROB head. The test does not run against the behavioral LSU.
     -
     - fails on seeds 1 and 3 and passes on seed 2 (tree ``d14180c``); of
       seeds 1 to 12, nine stop. Seed 1 stops in round 11 (cycle 34,273)
       with a store at the ROB head that has no D update of its page, and
       seed 3 in round 7 (cycle 16,546) with a CBO.ZERO at the head and
       younger stores, an SC and an AMO waiting behind it, in both with no
       walk outstanding at the walker
   * - ``xl_cbo_perm_mix``
     - CBO.CLEAN, CBO.FLUSH and CBO.INVAL, each alone, on a line that a
       writable alias of the same frame has just made dirty. PMP entry 0
       covers the frame with the case's permissions and entry 1 grants RWX
       everywhere. A read-only page over W-only PMP or over PMP without R
       and W must take a store access fault (cause 7), and an
       execute-only page over RW or W-only PMP a store page fault (cause
       15), each with ``tval`` the address and the line still held. A
       read-write page over R-only PMP, a read-only page over R-only PMP and
       a read-write page over W-only PMP must perform the operation, which
       leaves the hart without the line.
     -
     - passes on seed 1 (tree ``cbe292a``) with the expected outcome for
       all 21 operations. Before a line operation was checked as a load or
       as a store in full, the three operations on the read-only page over
       W-only PMP completed without a fault and released the dirty line
       (first at cycle 156)
   * - ``xl_apply_point``, ``xl_apply_point_seed2`` to ``_seed5``
     - 4,000 random loads and stores over eight pages that two ASIDs map to
       other frames with other permissions. At 70 to 90 random points the
       core model holds dispatch until every older op has retired, then
       changes one of the ASID, the satp mode (Bare or Sv39), the privilege
       (M, S or U), SUM, MXR, PMP entry 0 (a read-only or a closed 32 KiB
       NAPOT region over one group of frames) or one attribute of a PMA
       region, and dispatches the younger ops at once. Each op is expected
       to run under the settings in force at its dispatch, so its fault,
       ``tval`` and physical address (through the load values and the final
       memory) must follow the apply point. Every kind of change must occur
       at least three times. The change is made only after the older ops
       have retired, the timing that the interface specification names for
       a core, because the E2 cycle of an access is not seen at the ports.
     -
     - pass on seeds 1 to 5 (72 to 86 changes, 1,110 to 1,674 trapped ops
       per run)
   * - ``dr10_remap``
     - Coherent page tables. The hart stores a new PTE through a mapping of
       the page table, runs SFENCE.VMA (by address, by ASID or all), and
       loads and stores through the new frame. Ten rounds.
     - DR-10
     - passes
   * - ``sr5_sfence_split_superpage``
     - A 2 MiB page at VA 0x40000000 with a PMP TOR boundary at PA
       0x80004000. Loads of 0x40000000 and 0x40005000, the hart's store of a
       PTE for a new frame, SFENCE.VMA by 0x40000000, then a store to
       0x40005000, which must reach PA 0x80605000 and leave 0x80005000 as it
       was.
     - SR-5
     - passes
   * - ``sr6_speculative_dirty``
     - A store to a clean writable page behind a held cold miss is killed
       before it reaches the ROB head. D must stay clear in memory, and every
       D update must be presented while its store is the ROB head. A
       committed store to another clean page must set D.
     - SR-6
     - passes (8 D updates, 8 killed stores)
   * - ``amo_ops``
     - Every AMO, .W and .D, with aq and rl, after an older store to the word
       and before younger loads of the word and a younger store, in RVWMO and
       then TSO. 144 AMOs.
     - DR-04
     - passes
   * - ``amo_lrsc``
     - LR/SC success, SC without LR, SC to another line, a second LR, LR
       then CBO.FLUSH or CBO.CLEAN, LR then loads that evict its line, aq and
       rl with an own store between, misaligned LR and SC. Then SnpToInvalid
       2 cycles into the window and 84 cycles after the LR, with the SC
       released after it. SC must both succeed and fail, and an SC result
       around a snoop to the reserved line must follow the outcomes of the
       Reference model section.
     - DR-12
     - passes (21 SCs succeed, 27 fail)
   * - ``amo_sc_window_edge``, ``_seed2``, ``_seed3``
     - LR/SC pairs on lines owned in M, with the SC's address released so
       that its result falls at a chosen age of the reservation window,
       measured from the LR's result. Eight SCs are aimed at ages 58 to 65
       with nothing else on the line and must succeed. Six more follow a
       SnpToInvalid of the reserved line, sent 16 cycles into the window,
       which must be answered before the SC, and must fail. The first of
       them measures the shorter latency of a failing SC, and the other five
       are aimed at ages 59 to 63. At least one SC of each kind must land in
       the last four cycles of the window.
     - DR-12
     - passes on seeds 1 to 3: 3 or 4 SCs succeeded and 4 failed in the
       last four cycles of the window (about 2,900 cycles)
   * - ``amo_snoop_lock``
     - 64 rounds on four lines owned in M. Each round runs an AMO (every
       operation, .D and .W) or an LR/SC pair on one word and injects
       SnpToInvalid or SnpToShared of the line 0 to 15 cycles after the op's
       commit, so that the snoops sweep the line lock. The reference model
       checks every result and the final memory, and at least one snoop must
       be presented before the op's result and answered after it.
     -
     - passes (40 of 64 snoops presented before the result and answered
       after it, seed 1)
   * - ``amo_load_pressure``, ``amo_load_pressure_seed2`` to ``_seed5``
     - 22 rounds in RVWMO on four lines owned in M: every AMO operation in
       .D and .W, then four LR/SC pairs. Each round places 16 loads ahead of
       the op and 56 behind it, all to the same doubleword of another of the
       four lines, which the empty cache fills into the op's way, so the
       loads read the op's data macro (bank and macro group) at another
       row. The loads behind the op reach the load pipes one or two
       a cycle from 0 to 9 cycles after dispatch, and SnpToInvalid or
       SnpToShared of the line is sent 0 to 13 cycles after the op's commit.
       The reference model checks every result and load value, each snoop
       answer must stay within 40 cycles, and a round that gives no result
       within 3,000 cycles stops the run with the cycle watchdog.
     -
     - passes on seeds 1 to 5 since the LQ counts an atomic as performed
       once it has left the SQ. It first failed on every seed, because the
       LSU named a retired load on ``replay_rob_o`` (seed 1, cycle 1,793,
       rob 0.175). Every AMO result came within 11 cycles of commit and the
       worst snoop answer was 16 cycles.
   * - ``amo_cbo``
     - CBO.CLEAN, CBO.FLUSH, CBO.INVAL (after a CLEAN) and CBO.ZERO on dirty
       lines: WriteBack seen for CLEAN and FLUSH, a new read after FLUSH and
       INVAL, then 200 CBOs mixed with loads and stores.
     -
     - passes on seeds 1, 2 and 4 (tree ``cdd5903``). On earlier RTL a load
       after a CBO hung
   * - ``amo_prefetch``
     - PREFETCH.R and PREFETCH.W write back zero without a fault, also to an
       unmapped page, a read-only page and a non-canonical address; some must
       reach the L2. Eight more behind twelve misses with a 120-cycle L2.
     -
     - passes
   * - ``amo_random``
     - 2,500 random loads, stores, AMOs, LR/SC pairs, CBOs, prefetches and
       FENCEs per model with kills and snoops, in RVWMO and then TSO. Half
       of the kills also drop the ops behind them, so about a fifth of the
       listed ops retire.
     - DR-04
     - passes (324 AMO results, 84 SCs succeed, 24 fail)
   * - ``dr12_lrsc_way_disable``
     - LR, then WAY_ENABLE set to way 0 only or to every way but 0, then SC.
       The SC result must follow whether the line left the cache.
     - DR-12
     - passes (4 SCs succeed, 4 fail)
   * - ``sr4_sc_aq_sb``
     - Four-LSU bench, harts 0 and 1, 300 rounds on fresh zeroed words. 150
       rounds of LR, SC.aqrl of 1 and a load of the other word, 150 of a
       store of 1, FENCE W,R and a load of the other word. Both loads
       returning 0 is an error (with both SCs succeeding in the LR/SC
       rounds). Runs in ``make test``.
     - SR-4
     - passes on the RTL and on the behavioral bench
   * - ``mh_atomics``
     - Four-LSU bench, four harts, 60 rounds each. A round is an AMOADD.D or
       AMOADD.W of a shared counter, an LR/SC increment of a shared counter
       retried until the SC succeeds, or a load and store increment of a
       counter under a lock taken by LR/SC or by AMOSWAP.AQ and released by
       a store with ``rl``. Each hart counts in its own field, so every
       field must end equal to that hart's completed rounds, and every lock
       must end free. The program waits for the result of each LR, SC, swap
       and guarded load before it dispatches the next op. Lock words and
       counters hold unique values, so the reference model checks every
       value read and the AMO and LR/SC pairs. Also runs on the behavioral
       bench as ``tb_ideal_mh_atomics``.
     -
     - passes on the RTL (10,440 cycles, 49 LR/SC lock
       acquisitions in 156 attempts) and on the behavioral bench

Reconfiguration tests
---------------------

The reconfiguration tests drive the register port and the apply handshake
while the core model keeps dispatching, and a monitor in the test class
checks every apply against the apply point of the interface specification.
The monitor takes cycle *t* as the first cycle with ``cfg_apply_req_i`` high
and no apply in progress, and tags every op accepted on the dispatch port with
the settings it runs under: the old set up to *t*, the new set from the
acknowledge cycle on. It then checks these rules:

.. list-table::
   :header-rows: 1

   * - rule
     - how it is checked
   * - no dispatch from *t+1* to the cycle before the acknowledge
     - any op accepted in that window is an error, except for a rejected
       apply, which never stops dispatch
   * - a rejected apply is acknowledged in *t+1* and changes nothing
     - status, acknowledge cycle, then ACTIVE_*, STATUS and the shadow
       registers read back
   * - a memory model change waits for the LQ, SQ and store buffer
     - no older op may still be in flight in the acknowledge cycle
   * - a reduced LQ or SQ limit waits for occupancy
     - older LQ entries (unretired loads) and older uncommitted SQ ops at the
       acknowledge are at most the new limit
   * - dispatch respects the active limits
     - after every accepted dispatch, unretired LQ ops and uncommitted SQ ops
       are at most the limit of the set in force
   * - the MSHR limit caps misses
     - reads and Upgrades outstanding at the L2 port never exceed the limit in
       force (the larger of the two while an apply is pending), and are at
       most a reduced limit at its acknowledge
   * - a load dispatched with forwarding disabled never forwards
     - at each writeback of such a load, every byte is compared with each
       older own store to that byte that had not committed before the
       writeback cycle. A byte that equals such a store's value and none of
       the values that memory and the committed stores gave the byte from
       the load's issue to the writeback is an error. Where the store's value
       equals one of those, the check cannot tell a forwarded byte from a
       cache read and lets it pass. A load that waited is counted, and
       ``cfg_fwd_random`` and ``cfg_fwd_disable_inflight`` fail if none did
   * - a line leaves the L1 only when no read of it is open
     - a WriteBack or Evict of a line while the same LSU has a read or Upgrade
       of that line outstanding is an error (the flush waits at a live MSHR)

The status in the tables of this section and the ones below is from one run
on seed 1 against the RTL with the reworked configuration controller, store
buffer, dependence predictor, atomics and DTLB merged, built with Verilator at
``-O1``. The four-LSU tests were run on the behavioral four-LSU bench only,
because the four-LSU RTL bench was not built. Every test was also run on the
behavioral LSU where it models what the test needs (the ``tb_ideal_*``
entries of ``dv/tests.mk``), and passes there.

Because the SB drain cannot be seen at the ports, the mode switch time is
measured from the last older store commit or load retirement to the
acknowledge, which includes the drain, so it is an upper bound of the
specified figure.

In ``cfg_way_disable_reservation`` and ``dr12_flush_upgrade_lrsc`` the core
model does not report an SC that fails while it still counts the reservation
as valid. The core model sees a reservation lost only when the WriteBack or
Evict is on the request channel, which can come after an SC that the flush
has already failed, so these tests judge the SC outcome from the cycles
themselves, as the table says. A model change clears the reservation in the
core model in the acknowledge cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - what it does
     - status
   * - ``dr07_way_disable_dirty``
     - Way 0 alone enabled, 128 lines stored (one per set, so way 0 is fully
       dirty), then all ways enabled and way 0 disabled with the L2 at 30
       cycles and no backpressure. Measures *t* to acknowledge against 600
       cycles, checks that each line leaves exactly once with a WriteBack and
       that every line misses when loaded again.
     - passes: 432 cycles
   * - ``cfg_mode_switch_time``
     - Sixteen memory model switches, alternating direction, under L1-hit
       traffic with the L2 at 30 cycles. Measures the acknowledge against
       150 cycles after the last older commit.
     - passes (tree ``cdd5903``): at most 26 cycles (RVWMO to TSO) and 34
       cycles (TSO to RVWMO) after the last older commit, the drain included
   * - ``cfg_mode_random``, ``cfg_fwd_random``, ``cfg_mdp_random``,
       ``cfg_lq_limit_random``, ``cfg_sq_limit_random``,
       ``cfg_mshr_limit_random``, ``cfg_way_random``, ``cfg_all_random``
     - 7,000 random ops over 52 lines (12 of them in one set) with kills,
       fences and snoops, and an apply every 150 to 700 cycles that changes
       the named field (both directions), or up to three fields at once.
     - pass on seed 1 in ``make test`` (tree ``cdd5903``). On earlier RTL
       ``cfg_fwd_random``, ``cfg_lq_limit_random``, ``cfg_sq_limit_random``,
       ``cfg_way_random`` and ``cfg_mdp_random`` failed on the MSHR snoop
       assertion ``a_snoop_bound``, and the other three on a load that was
       issued and never written back. Before the release hold of every
       unanswered snoop, ``cfg_all_random`` failed the L2 model's release
       order check
   * - ``cfg_reject``
     - Seven invalid sets (no way, each limit zero or above the build) and a
       write of unbuilt ways only, under traffic, then a valid apply that
       clears STATUS bit 1.
     - passes (tree ``cdd5903``). On earlier RTL a load was issued and never
       written back, and the watchdog stopped the test, after every rejected
       apply had been acknowledged in *t+1* as specified
   * - ``cfg_back_to_back``
     - Twelve pairs of applies with the request low for one cycle between
       them, then an apply that changes nothing.
     - passes (tree ``cdd5903``). On earlier RTL a load was issued and never
       written back, and the watchdog stopped the test
   * - ``cfg_reset_mid_apply``, ``cfg_reset_mid_flush``
     - A reset during an apply that waits for a model change and an LQ
       limit of 4, or during the flush of a dirty way 0. After reset the
       active and shadow sets must read their reset values, and the same
       apply must then succeed under traffic.
     - pass (tree ``cdd5903``). On earlier RTL a load was issued and never
       written back, and the watchdog stopped the test
   * - ``cfg_flush_snoop_all``
     - Way 0 filled with 64 dirty and 64 clean lines, then disabled, with a
       snoop (SnpToShared or SnpToInvalid) to every one of the 128 lines
       while the flush runs. Reports the worst snoop answer time during the
       flush.
     - passes: worst answer 17 cycles during the flush
   * - ``cfg_flush_sb_owner``
     - TSO, a store buffer head waiting 250 cycles for ReadUnique while 12
       younger entries own lines of way 0, and way 0 disabled meanwhile.
     - passes
   * - ``cfg_way_disable_fill``
     - One way enabled, a load (and a store in odd rounds) missing into it,
       and the way disabled while the read is open. The acknowledge must come
       after the fill, the line must leave once, and with one way left a
       second line of the set must evict the first.
     - passes
   * - ``cfg_way_capacity``
     - Ten way masks. With *k* ways enabled a fresh set keeps *k* lines, and
       line *k+1* releases exactly one of them.
     - passes
   * - ``cfg_fwd_disable_inflight``
     - A forwarded load held unretired behind an older store without an
       address while forwarding is disabled (or enabled), then younger loads
       of the same bytes dispatched under the new setting.
     - passes
   * - ``cfg_mode_switch_busy``
     - A model switch while 24 committed stores to missing lines fill the
       store buffer, the L2 answers in 150 cycles and a SnpToInvalid meets a
       load miss whose read is open. The SC part of this corner case is
       ``cfg_mode_switch_busy_sc``.
     - passes
   * - ``cfg_mode_switch_busy_sc``
     - The same corner case with an SC. An LR, 24 stores to missing lines
       and an SC are run, and once the SC is committed and waits for the full
       store buffer, a younger load misses, its line is snooped while the
       read is open, and the model is switched. The SC must return before the
       acknowledge and, because nothing took its line, succeed. Four more
       rounds switch the model between an LR and its SC, which must then
       fail.
     - passes: the SC waited behind 5 to 11 open reads in each of 6 rounds
       and succeeded, and the switch was acknowledged 161 to 322 cycles
       after the request
   * - ``cfg_switch_sc_snoop_sb_full``, ``_seed2``, ``_seed3``
     - The first corner case inside one apply. Each of four rounds runs an
       LR, 4 stores to missing lines, an SC and 20 younger stores to missing
       lines, with the L2 at 150 cycles. The model switch is requested 4, 8,
       12 or 16 cycles after the SC is committed, and while it is pending
       the line of an older store whose ReadUnique is open is snooped. The
       younger stores fill the store buffer after the SC. The
       SC must return before the acknowledge and succeed, no older op may be
       in flight at the acknowledge, and the snoop must be answered within
       its bound.
     - passes on seeds 1 to 3: every SC succeeded before the acknowledge,
       and the switch was acknowledged 666 to 679 cycles after the request
       (about 4,000 cycles)
   * - ``dr12_flush_during_upgrade``
     - A line made shared in way 0, a store to it that sends an Upgrade, and
       way 0 disabled while the Upgrade is open (L2 at 120 to 260 cycles).
       The LR/SC window part is ``dr12_flush_upgrade_lrsc``.
     - passes
   * - ``dr12_flush_upgrade_lrsc``
     - Way 0 holds a reserved line and a shared line. An LR, a store to the
       shared line (Upgrade answered in 16 cycles) and an SC are run, and
       way 0 is disabled as soon as the LR returns. The flush must not
       release a line while its Upgrade is open, and must not release the
       reserved line ahead of the SC within 64 cycles of the LR's result.
     - passes; in the last run 1 of 8 SCs succeeded, and the others failed
       because the flush took the shared line from its store buffer entry
       after the Upgrade, and the SC then waited past the window for the
       entry's second ReadUnique
   * - ``cfg_way_disable_reservation``
     - Way 0 holds a reserved line. An LR and an SC whose address is issued
       20 cycles (early) or 110 cycles (late) after dispatch are run, and
       way 0 is disabled as soon as the LR returns. The early SC is committed
       inside the window, so the flush must wait for it and the SC must
       succeed. In every round the reserved line must leave exactly once,
       and not ahead of the SC within 64 cycles of the LR's result.
     - passes: the early SC succeeds and the late SC fails in each of the
       four rounds
   * - ``dr01_mode_switch_mp``
     - Four-LSU bench. Hart 0 stores data, switches its model and stores the
       flag, 40 times, alternating the direction. Hart 1, in TSO, loads the
       flag, runs a FENCE and loads the data. A flag from iteration *k* with
       data older than *k* is an error.
     - passes on the behavioral four-LSU bench; not run on the RTL

Store buffer order tests
------------------------

The store buffer tests check the order in which committed stores become
visible to other agents. Each tracked store is an aligned doubleword with a
unique value, and the test gives it an epoch at commit. A FENCE with W in its
predecessor set, FENCE.TSO, an AMO, LR or SC, CBO.CLEAN, CBO.FLUSH,
CBO.INVAL, SFENCE.VMA or a memory model change starts a new epoch, and in TSO
every store has an epoch of its own. A store is seen to be visible when its value reaches the L2
model, in a snoop answer with data or a WriteBack. Once a store of epoch *e*
is visible, every committed store of an earlier epoch must be visible too. The
check is decided whenever the L2 is the coherence point for that store's line
(the hart is not the recorded owner, owes no WriteBack and has none on the
request channel), and the L2 must then hold the store's value or a later
store to the same doubleword. This catches a later epoch draining while an
earlier store still waits for ownership, which is the failure of DR-01. On the
behavioral LSU the memory image is observed every cycle instead.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - what it does
     - status
   * - ``sb_epoch_fence``, ``sb_epoch_fence_tso``
     - Eight rounds alternating RVWMO and TSO, each of 40 groups: stores to
       24 lines that miss (L2 at 60 to 100 cycles), the boundary, then
       stores to 8 owned lines, with snoops to held and filling lines at 6%
       of cycles.
     - pass (1,310 checks decided in ``sb_epoch_fence``)
   * - ``sb_epoch_mode_change``
     - The same groups with no fence, and a model switch applied at random
       points while the stores flow.
     - passes on seeds 1 to 5 (``sb_epoch_mode_change`` and
       ``sb_epoch_mode_change_seed2`` to ``_seed5``, ``make test``). Between
       23 and 33 switches are acknowledged per seed, the longest 1,737 cycles
       after its request (seed 4), and 1,216 to 1,344 visibility checks are
       decided per seed.
   * - ``sb_epoch_amo``, ``sb_epoch_lr``, ``sb_epoch_sc``,
       ``sb_epoch_release``
     - Four rounds alternating RVWMO and TSO, each of 24 groups of the same
       kind, with an AMO (random aq and rl), an LR, an SC after an LR placed
       ahead of the group, or an AMO.rl or SC.rl as the boundary. The
       atomics go to four owned lines that the injector also snoops, and
       stores to those lines are not tracked, because an AMO or SC may
       overwrite them.
     - pass (434, 423, 405 and 431 checks decided)
   * - ``sb_epoch_cbo_clean``, ``sb_epoch_cbo_flush``,
       ``sb_epoch_cbo_inval``
     - The same rounds with a CBO of a random slow or fast line as the
       boundary.
     - pass, after two fixes: a CBO entry of the store buffer takes an
       empty byte mask, so no load forwards stale bytes from it, and
       CBO.CLEAN, FLUSH and INVAL are left out of the SQ forwarding search,
       so a younger load of their line no longer waits for them to drain
   * - ``sb_epoch_sfence``
     - The same rounds. In each group the slow stores commit, the fast stores
       are dispatched and held from issue, and SFENCE.VMA is presented. At
       the handshake no ReadUnique or Upgrade of a slow store's line may be
       open, and the fast stores issue only after it.
     - passes (412 checks decided)
   * - ``sb_tso_order``
     - The same groups in TSO with no boundary, so every store is ordered.
     - passes
   * - ``sb_rvwmo_coalesce``
     - 150 stores alternating between two lines that wait 400 cycles for
       ReadUnique. RVWMO combines them into two entries, so more than the SQ
       depth plus 16 must commit before the first answer; TSO may not
       combine past the youngest entry, so no more than that may.
     - passes: 150 stores in RVWMO, 64 in TSO
   * - ``sb_tso_order_mh``
     - Four-LSU bench, both harts in TSO. Hart 0 stores 8 words in order 60
       times; hart 1 loads them in reverse order 200 times. A later word of
       iteration *k* followed by an earlier word older than *k* is an error.
     - passes on the behavioral four-LSU bench; not run on the RTL
   * - ``dr05_sb_head_writer``
     - Four-LSU bench. Hart 0 runs 150 groups of store, FENCE and load of one
       word while hart 1 stores to it every 35 cycles. The watchdog stops the
       test after 1,000 cycles without progress.
     - passes on the behavioral four-LSU bench; not run on the RTL
   * - ``dr05_sb_head_snoop``
     - One LSU. 80 groups of a store and a FENCE to one word, in TSO and then
       in RVWMO, while the injector sends SnpToInvalid (or SnpToShared in a
       quarter of the cases) 1 to 8 cycles after every fill of the line, as a
       steady writer on another hart would. The oldest store not yet seen at
       the L2 when a fill arrives must be in the answer to the next snoop,
       and every snoop must be answered within 40 cycles. The watchdog stops
       the test after 1,000 cycles without progress.
     - passes (tree ``cdd5903``): 113 fills, at most 2 fills of the line
       before the next store became visible, worst answer 18 cycles. On
       earlier RTL 34 of 147 fills were followed by an answer without the head
       store

A release (rl) is carried only by AMO, LR and SC, which close the epoch
anyway, so ``sb_epoch_release`` runs AMO.rl and SC.rl. The core model sees a
reservation lost only at the snoop answer, which can come after an SC that
the snoop has already failed, so these tests do not report a failed SC.

Load order tests
----------------

``ld_hold_fence_acquire`` checks the holds on younger loads, 84 groups in
RVWMO and then 84 in TSO. Each group has two older stores and an older load
that miss (L2 at 80 cycles), then the holding operation, then three younger
loads of owned lines that issue at once. The release point of a fence is its
commit or the last ReadUnique answer of the older stores, whichever is later,
because a store cannot drain before its line is owned. The release point of
an AMO, LR or SC is its ``amo_done``. A younger load whose first writeback is
not later than the release point is an error where the hold table of the
interface specification asks for a hold. Every kind must have younger loads
issued before the release, so that the hold is exercised. Groups with a
replay are not checked (none occurred on seed 1).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - holding operation
     - hold required
     - result (seed 1, 36 younger loads per kind and model)
   * - FENCE R,R, FENCE R,W, FENCE.TSO, LR.aq, AMO.aq, SC.aq
     - both models
     - every load issued before the release and none wrote back before it
   * - AMO without aq
     - TSO only
     - in RVWMO all 36 wrote back before the AMO's result, in TSO none

``tso_snoop_at_retire`` runs in TSO. An older load of line Y is held from
issue while a younger load of line X performs, and another agent's new value
for X is placed behind a SnpToInvalid of X. The older load then hits, so both
retire five cycles after its issue, and the snoop is presented at a planned
offset from that retire, 17 offsets from 14 cycles before to 2 after, four
rounds each. The outcome is judged from the cycles seen at the ports:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - timing
     - required outcome
   * - snoop answered at least two cycles before the older load writes back
     - the younger load is named for replay and retires with the new value
   * - snoop accepted in or after the retire cycle
     - not named, old value
   * - anything between
     - either, with the new value exactly when the load was named

On seed 1 every offset from 2 cycles before to 2 cycles after the retire was
reached. Offsets of 6 or more cycles before the retire gave a replay and the
new value (11 rounds had to), and 5 cycles before to 2 after gave the old
value (12 rounds had to). The test passes.

Throughput
----------

``lsu_throughput`` warms 512 load lines and 512 store lines (every set and
every way of the cache), then offers two loads and one store in every group of
three for 20,000 cycles, with random and with sequential doubleword
addresses, in RVWMO and then in TSO. The figure is the count of load
writebacks and store completions seen at the ports over three times the cycle
count. Each of the four figures must reach 90%.

``lsu_throughput_way0`` offers the same traffic on lines packed into one or
two ways of an empty cache, because the cache fills the lowest invalid way.
It first warms 64 load lines and 64 store lines, which fill way 0 of every
set, and measures random and sequential addresses. It then empties the cache
with a CBO.FLUSH of every line, warms the load lines again and 32 new store
lines in sets 0 to 31, so the load lines sit in way 0 and the store lines in
way 1, and measures random addresses in RVWMO and then in TSO. Each of the four
figures must reach 90%. With every line in one way, two random loads need
the same data macro one time in eight.

Dependence predictor tests
--------------------------

The predictor tests use a store whose address issues 30 cycles after dispatch
and a load of the same doubleword that issues at once, with fixed PCs, so
every run of the pair is a store-load violation unless the predictor holds
the load. Pairs are dispatched 80 cycles apart, more than the 8 cycles after
``st_done`` that training needs.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - what it does
     - status
   * - ``mdp_pair_trains``
     - Twenty pairs. The first must replay and none after it.
     - passes
   * - ``mdp_disable_traffic``
     - Pairs with other traffic between them: trained, then a pair whose load
       waits while the disable is applied (it must keep its wait), then four
       pairs with the predictor disabled (each must replay), then enabled
       again (the first replays, the rest do not).
     - passes
   * - ``mdp_clear``
     - Pairs every 500 cycles up to 3,000 cycles past the clearing 65,536
       cycles after reset. Exactly one pair around the clearing may replay
       besides the first.
     - passes: one replay around the clearing in cycle 65,545
   * - ``mdp_kill_reuse``
     - A trained pair whose store has no address is killed, and an unrelated
       store takes the same SQ slot with its address 150 cycles late. The
       load of the pair, dispatched again, must not wait for that store.
     - passes
   * - ``mdp_replay_count``
     - One 5,000-op random program whose PCs repeat in a 97-instruction loop,
       run with the predictor on and then off. Reports both replay counts.
     - passes (tree ``cdd5903``): 143 replays with the predictor on and 232
       with it off. On earlier RTL a load was issued and never written back,
       and the watchdog stopped the test

Measurements
------------

The tests print these on ``MEASURE`` lines. The figures below come from the
``make test`` stage of the CI run of tree ``cdd5903`` on the default build.

.. list-table::
   :header-rows: 1

   * - measurement
     - test
     - target
     - measured
   * - load-to-use on an L1 hit, issue accept to writeback
     - ``lsu_hit_miss``
     - 4 cycles
     - 4 cycles
   * - load-to-use on a forward from the SQ
     - ``lsu_forward``
     - 5 cycles
     - 4 cycles
   * - 2-load 1-store throughput, warm cache, random addresses, RVWMO and TSO
     - ``lsu_throughput``
     - 90% of the peak
     - 96.3% and 95.7%
   * - 2-load 1-store throughput, warm cache, sequential addresses, RVWMO and
       TSO
     - ``lsu_throughput``
     - 90% of the peak
     - 97.0% and 97.5%
   * - 2-load 1-store throughput, every line in way 0, random and sequential
     - ``lsu_throughput_way0``
     - 90% of the peak
     - 90.9% and 98.1%
   * - 2-load 1-store throughput, load lines in way 0 and store lines in
       way 1, random addresses, RVWMO and TSO
     - ``lsu_throughput_way0``
     - 90% of the peak
     - 92.0% and 92.1%
   * - one fully dirty way disabled, L2 at 30 cycles, from *t* to the
       acknowledge
     - ``dr07_way_disable_dirty``
     - 600 cycles
     - 432 cycles
   * - memory model switch, from the last older commit to the acknowledge
     - ``cfg_mode_switch_time``
     - 150 cycles after the drain
     - 26 cycles RVWMO to TSO, 34 cycles TSO to RVWMO, the drain included
   * - largest snoop response time during a way flush
     - ``cfg_flush_snoop_all``
     - 40 cycles
     - 25 cycles
   * - replays of one random program, predictor on and off
     - ``mdp_replay_count``
     - reported only
     - 143 and 232
   * - largest snoop response time
     - every passing test with snoops
     - 40 cycles
     - 39 cycles (``snoop_sc_read_fill``, every seed)
   * - largest snoop answer with every hold stacked on one line
     - ``snoop_bound_stack`` (seeds 1 to 5)
     - 40 cycles
     - 37 cycles
   * - largest snoop answer with the holds stacked on one line, snoops
       sent for another hart's load or store
     - ``snoop_bound_stack_mh`` (seeds 1 to 5)
     - 40 cycles
     - 33 cycles
   * - largest snoop answer with the holds stacked at random on shared lines
       of four harts, way flushes and an MSHR limit of 1
     - ``snoop_stack_random_mh`` (seeds 1 to 10)
     - 40 cycles
     - 38 cycles on every seed
   * - largest snoop answer with fill bursts, coherence reads and ownership
       checks aimed at the sets of partly written store buffer entries,
       four harts
     - ``snoop_fill_storm_mh`` (seeds 1 to 5)
     - 40 cycles
     - 31 cycles (seed 1)
   * - largest snoop answer with two store buffer lines held at once
     - ``snoop_two_sb_lines`` (seeds 1 and 2)
     - 40 cycles
     - 21 cycles
   * - largest snoop answer with three store buffer lines held at once
     - ``snoop_three_sb_lines`` (seeds 1 to 3)
     - 40 cycles
     - 25 cycles
   * - largest snoop answer with an SC swept past a reservation refusal
     - ``snoop_sc_after_refusal`` (seeds 1 to 3)
     - 40 cycles
     - 38 cycles on every seed
   * - largest snoop answer beside a victim eviction or way flush in its
       set
     - ``snoop_forced_set_eviction`` (seeds 1 to 3)
     - 40 cycles
     - 19 cycles
   * - SC failure rate of constrained LR/SC increment loops of four harts on
       one line that the others store to
     - ``lrsc_progress_mh``
     - reported only
     - 8 of 168 SCs failed (4.8%), seed 1
   * - one fully dirty way disabled, L2 at 30 cycles, request to acknowledge
     - ``cfg_smoke``
     - 600 cycles
     - 454 cycles
   * - largest snoop response time during a way flush
     - ``cfg_smoke``
     - 40 cycles
     - 27 cycles
   * - memory model switch, from the last ownership fill of a waiting store
       to the acknowledge (an upper bound on the time after the drain)
     - ``cfg_smoke``
     - 150 cycles after the drain
     - 12 cycles in both directions

The earlier RTL, before the reworked units were merged, gave 644 cycles for
the way disable and 69.9% and 68.9% for the way 0 throughput.

Coverage
--------

``make coverage`` measures how much of the RTL the top-level tests run. The
LSU library at the default parameters is compiled with Verilator line and
user coverage, and the one-LSU and four-LSU benches link it, so every test of
``make test`` on those benches writes a coverage data file. ``make coverage``
merges the data files of the passing runs of its test set with
``verilator_coverage``, runs any test of the set whose data is older than the
bench, and reports ``rtl/`` in total and per unit, after the exclusions
below. The report is written to ``$(BUILD)/coverage/summary.txt``, and the
sources annotated with hit counts to ``$(BUILD)/coverage/annotated``. The
testbench files are not instrumented (``dv/coverage/coverage.vlt``).

The points are those of ``verilator_coverage``. A line point is a block of
statements that run together, and a case item is one line point. A branch
point is one arm of an ``if``, including the missing ``else``, or of a
conditional operator. A continuous assignment carries no line point, only the
branch points of its conditional operators. Every instance of a module, and
every specialization that Verilator makes for a parameter value, is folded
into one point per source location, which is hit when any instance runs it.
The 64 LQ entries therefore give one set of points.

Target and failure
~~~~~~~~~~~~~~~~~~

The requirements ask for 90% of the RTL's lines and 90% of its branches, and
for the test plan's cover points. ``make coverage`` fails when:

* the line or branch figure of ``rtl/`` is below 90%;
* a cover point was never hit and is not listed in
  ``dv/coverage/cover_misses.txt``;
* a test that is not in ``dv/known_failing.txt`` fails;
* a step cannot run, for example the bench does not build, a passing test
  wrote no data file, a record or a summary line cannot be parsed, or an
  exclusion matches no point.

A unit below 90% is printed on a ``unit:`` line but does not fail the target,
because the requirement is set for the RTL as a whole. The script
``scripts/coverage_report.py`` only splits the records by file and applies
the exclusions. The merging and the totals come from ``verilator_coverage``,
and the script fails when its own count differs from the tool's summary.

Tests
~~~~~

The set is every test of ``dv/tests/lsu`` on seed 1, which is every
directed test per feature and every random test, except ``lsu_throughput``
and ``lsu_throughput_way0``. These two take the longest and add only L1-hit
traffic. The list is ``COV_TESTS`` in ``mk/coverage.mk``, and you can run
another set with ``make coverage COV_TESTS="<names>"``. A test in the
known-failing list still runs, but its data is left out, because a run that
stopped on a fault is not the stimulus the test describes. In the run below
this left out ``sb_epoch_mode_change``, ``sb_epoch_cbo_clean``,
``sb_epoch_cbo_flush``, ``sb_epoch_cbo_inval`` and
``cfg_way_disable_reservation``. Seeds 2 to 5, the four-LSU bench and the
smallest build are not measured.

Results
~~~~~~~

The figures below come from one run of ``make -j2 coverage SIM_JOBS=2`` on
the tree merged from the integration branch before the store buffer drain
was split into ``sfl_sb_drain``, with 101 of the 106 tests merged (the five
left out are listed under Tests).

On the tree with ``sfl_sb_drain``, ``replay_atomic_lrsc`` failed on the
coverage bench and in ``make test`` alike, so its data is left out of the
merge. It passes since the replay keeps its snoops off reserved lines
(Program replay), and the coverage run has not been repeated since.

.. list-table:: Coverage of ``rtl/`` after exclusions (``make coverage``)
   :header-rows: 1

   * - unit
     - line points hit
     - branch points hit
   * - ``rtl/agu``
     - 100.0% (17 of 17)
     - 96.9% (31 of 32)
   * - ``rtl/amo``
     - 95.1% (58 of 61)
     - 96.5% (83 of 86)
   * - ``rtl/cfg``
     - 97.3% (36 of 37)
     - 100.0% (40 of 40)
   * - ``rtl/common``
     - 100.0% (19 of 19)
     - 97.4% (37 of 38)
   * - ``rtl/dcache``
     - 99.2% (120 of 121)
     - 98.7% (148 of 150)
   * - ``rtl/dtlb``
     - 97.4% (74 of 76)
     - 97.2% (105 of 108)
   * - ``rtl/lq``
     - 100.0% (108 of 108)
     - 100.0% (108 of 108)
   * - ``rtl/mdp``
     - 97.5% (39 of 40)
     - 100.0% (34 of 34)
   * - ``rtl/mshr``
     - 100.0% (132 of 132)
     - 99.1% (224 of 226)
   * - ``rtl/sb``
     - 100.0% (59 of 59)
     - 100.0% (102 of 102)
   * - ``rtl/sq``
     - 100.0% (71 of 71)
     - 98.9% (89 of 90)
   * - ``rtl/`` in total
     - 98.9% (733 of 741)
     - 98.7% (1,001 of 1,014)

Both figures of ``rtl/`` meet the 90% target, and so does every unit.
``rtl/top`` and ``rtl/sfl_pkg.sv`` have no point in the data.

Note that a block point is hit when any statement of the block runs,
continuous assignments are not measured, and no expression, toggle or FSM
coverage is collected. The figures show how much of the procedural code the
tests reach, not that every condition was seen with every value.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion a line: a file pattern, a
line, a range of lines, ``*``, ``synthesis-off`` or a ``/pattern/`` matched
against the source lines of a point, and then the reason.

.. list-table:: Exclusions
   :header-rows: 1

   * - files
     - lines
     - points
     - reason
   * - ``rtl/common/macros/*``
     - every line
     - 23
     - Simulation models of the ASAP7 fakeram and fakeregfile macros, which
       the layout places as hard macros.
   * - ``rtl/*``
     - ``synthesis-off``
     - 34
     - Checks between ```ifndef SYNTHESIS`` and ```endif``. Synthesis never
       sees them, and their failure arms run only when a check fails.
   * - ``rtl/*``
     - case items of the form ``<label>: return``
     - 4
     - Verilator 5.052 never counts a case item whose statement is a
       ``return``, so the point reads zero whatever runs. This was tried on
       a small example outside the project, in which every item ran and
       every count stayed zero (``size_mask`` in ``sfl_agu``).
   * - ``rtl/sq/sfl_sq.sv``, ``rtl/sq/sfl_sq_fwd.sv``
     - the ``if`` arms that return in ``ptr_distance`` and ``offset_match``
     - 2
     - The same tool fault for an ``if`` arm that ends in a ``return``, also
       tried on a small example.

Patterns are used instead of line numbers where they can be, so that an
exclusion follows its code when the file changes. ``make coverage`` fails
when an exclusion matches no point.

Missed points
~~~~~~~~~~~~~

Eight line points and thirteen branch points were never hit. Each was read
in the source and is listed below as unreachable by design (a candidate for
an exclusion, not excluded yet) or as needing a test.

.. list-table:: Missed points (``make coverage``, seed 1)
   :header-rows: 1
   :widths: 28 40 32

   * - place
     - condition never seen
     - verdict
   * - ``sfl_dtlb``, the ``TLB_FAULT_ACCESS`` arm of the E2 fault selection
       and the ``TLB_FAULT_ACCESS`` value of a faulting fill
     - A walk fill with ``access_fault``, and a hit on the entry it leaves.
     - Needs a test. The walker model produces an access fault only for
       pages that a test lists, and no test lists one.
   * - ``sfl_dtlb``, the ``!entry.a`` arm
     - A hit on an entry whose A bit is clear.
     - Needs a test, or a ruling in the interface specification. Every walk
       sets A, so the walker model never fills an entry with A clear.
   * - ``sfl_dtlb``, the load cause of a translated access fault
     - A load under Sv39 or Sv48 that PMP or PMA denies.
     - Needs a test. ``xl_pmp_pma`` denies only stores under translation.
   * - ``sfl_dtlb_walk``, a walk request sent in the cycle a fence is
       accepted
     - ``req_fire`` together with ``fence_accept_i``.
     - Needs a test that places SFENCE.VMA against a new miss.
   * - ``sfl_fifo``, the ``flush_i`` arm
     - A PMP or PMA change seen by the DTLB (``phys_change``), the only
       instance whose flush is not tied low.
     - Needs a test that changes PMP or PMA while walks are queued.
   * - ``sfl_amo``, the retry arm of ``AMO_READ``
     - A coherence port retry answered to an AMO read.
     - Needs a test that meets an AMO with a snoop or a flush of its line.
   * - ``sfl_amo``, the error arm of ``AMO_FILL`` and the access fault it
       gives
     - An L2 error response to the read of an AMO, LR or SC.
     - Needs a test. No test in the set gave an error to such a read.
   * - ``sfl_amo``, ``default`` of the state case
     - A state outside the enumeration.
     - Unreachable by design.
   * - ``sfl_mshr_victim``, the wait for release space when the shared copy
       sits in a way that is leaving
     - A victim in a disabled way while no WriteBack or Evict slot is free.
     - Needs a test that disables a way while the release tracker is full.
   * - ``sfl_mshr_snoop``, the saturation of the input wait counter
     - A snoop held at the input for the counter's full range.
     - Unreachable in a design that meets the 40-cycle snoop bound.
   * - ``sfl_agu``, the clamp of the SQ limit to the build
     - An active SQ limit above the build.
     - Unreachable by design, because ``sfl_cfg`` rejects such a limit.
   * - ``sfl_sq``, the ``'0`` arm of the PC read
     - A PC read of a slot index above the SQ depth.
     - Unreachable by design in the default build, because the predictor
       reads only allocated slots.
   * - ``sfl_cfg``, ``default`` of the register write case
     - A write to an address that holds no register.
     - Needs a test of a write to an unused address.
   * - ``sfl_mdp``, ``default`` of the training state case
     - A state outside the enumeration.
     - Unreachable by design.

Cover points
~~~~~~~~~~~~

The RTL contains only the four cover properties of ``sfl_mdp``. The other
cover points are concurrent cover properties in modules under
``dv/coverage``, which ``bind`` places into the units, so the RTL carries no
testbench hooks. They read only the ports of the unit they are bound into,
and ``sfl_lsu_corner_cover`` also reads a few ports of ``u_sb`` and ``u_amo``
from the top level. The file list is ``dv/coverage/cover.f``, and only the
LSU library at the default parameters compiles it, so the points are counted
in ``make test`` and reported by ``make coverage``.

.. list-table:: Cover modules
   :header-rows: 1

   * - module
     - bound into
     - points
   * - ``sfl_lsu_port_cover``
     - ``sfl_lsu``
     - widths, results, translation, L2 requests, snoops, walks outstanding,
       snoop answer time, reconfiguration
   * - ``sfl_lsu_corner_cover``
     - ``sfl_lsu``
     - a mode switch while an SC waits, a snoop hits a filling MSHR and the
       store buffer is full
   * - ``sfl_lq_cover``
     - ``sfl_lq``
     - store address against an overlapping load, invalidation at retire,
       split load fault after forwarding, forwarding disabled in flight
   * - ``sfl_dcache_cover``
     - ``sfl_dcache``
     - SnpToInvalid in the stages of a hitting load, victim loads around the
       last fill beat, way flush during a fill
   * - ``sfl_amo_cover``
     - ``sfl_amo``
     - SC at the end of the reservation window

A point that no test reaches is listed in ``dv/coverage/cover_misses.txt``
with its reason (its name, or the last component of its name, then the
reason). ``make coverage`` fails on a point that was never hit and is not
listed, and on a listed name that matches no point. A listed point that is
hit is reported so that its line can be removed.

.. list-table:: Cover points (``make coverage``)
   :header-rows: 1

   * - point
     - condition
     - hits
   * - ``c_dispatch_three``
     - Three micro-ops dispatched in one cycle
     - 45,639
   * - ``c_dispatch_held``
     - Dispatch offered and none accepted, outside a kill
     - 268,624
   * - ``c_issue_full_width``
     - Two loads, a store address and store data accepted in one cycle
     - 16,128
   * - ``c_load_issue_held``
     - A load issue held on pipe 0
     - 52,371
   * - ``c_store_issue_held``
     - A store-address issue held
     - 3,447
   * - ``c_two_store_commits``
     - Two store commits in one cycle
     - 26,530
   * - ``c_two_load_writebacks``
     - Two load writebacks in one cycle
     - 21,219
   * - ``c_replay``
     - A replay named
     - 7,584
   * - ``c_replay_with_kill``
     - A replay named in a kill cycle
     - 3,807
   * - ``c_load_page_fault``
     - A load written back with a page fault
     - 86
   * - ``c_load_access_fault``
     - A load written back with an access fault
     - 44
   * - ``c_load_fault_next_page``
     - A load page fault whose ``tval`` is a page start (the second part of a split load)
     - 43
   * - ``c_store_page_fault``
     - A store completed with a page fault
     - 251
   * - ``c_store_access_fault``
     - A store completed with an access fault
     - 119
   * - ``c_amo_done``
     - An AMO, LR or SC result without a fault
     - 1,418
   * - ``c_amo_misaligned``
     - An AMO, LR or SC result with a misaligned fault
     - 9
   * - ``c_sfence``
     - SFENCE.VMA accepted
     - 116
   * - ``c_walk_request``
     - A walk request accepted
     - 862
   * - ``c_walk_request_held``
     - A walk request held by the walker
     - 50
   * - ``c_walk_set_dirty``
     - A walk request that sets D
     - 27
   * - ``c_walk_fill_fault``
     - A walk fill with a page fault
     - 126
   * - ``c_read_shared``
     - ReadShared sent
     - 12,750
   * - ``c_read_unique``
     - ReadUnique sent
     - 11,574
   * - ``c_upgrade``
     - Upgrade sent
     - 1,732
   * - ``c_writeback``
     - A WriteBack beat sent
     - 11,518
   * - ``c_evict``
     - Evict sent
     - 6,517
   * - ``c_request_held``
     - An L2 request held by the L2
     - 5,216
   * - ``c_response_error``
     - An L2 response with an error
     - 775
   * - ``c_bus_error``
     - ``bus_err_valid_o`` asserted
     - 751
   * - ``c_snoop_to_shared``
     - SnpToShared accepted
     - 8,092
   * - ``c_snoop_to_invalid``
     - SnpToInvalid accepted
     - 14,041
   * - ``c_snoop_held``
     - A snoop held at the input
     - 1
   * - ``c_snoop_answer_data``
     - A snoop answer beat with data
     - 25,636
   * - ``c_snoop_answer_held``
     - A snoop answer held by the L2
     - 3,978
   * - ``c_snoop_with_fill_beat``
     - A snoop accepted in the cycle of a fill beat
     - 826
   * - ``c_snoop_with_kill``
     - A snoop accepted in a kill cycle
     - 76
   * - ``c_apply_ok``
     - An apply acknowledged as done
     - 549
   * - ``c_apply_rejected``
     - An apply acknowledged as rejected
     - 8
   * - ``c_apply_with_snoop``
     - A snoop accepted while an apply waits
     - 958
   * - ``c_apply_with_kill``
     - A kill while an apply waits
     - 163
   * - ``c_apply_with_store_commit``
     - A store commit while an apply waits
     - 1,434
   * - ``c_group_store_load``
     - A dependence found on a store of the same dispatch group (``sfl_mdp``)
     - 16,258
   * - ``c_periodic_clear``
     - The periodic clearing while the SSIT holds valid entries (``sfl_mdp``)
     - 1
   * - ``c_train_steals_slots``
     - A training read while dispatch is valid on the training port (``sfl_mdp``)
     - 99
   * - ``c_train_two_writes``
     - A training in its second write, to the store's SSIT entry (``sfl_mdp``)
     - 53

The points below are the cases of the test plan and the requirements that
need unit state. Their hits and tests come from 64 of the 112 coverage tests
on seed 1, each run alone on a coverage bench built from this tree before
the victim points were split by offset. The victim points come from
``sr2_stale_tag_fill``, ``cfg_mode_random``, ``cfg_lq_limit_random`` and
``cfg_way_random`` on the final bench. A full ``make coverage`` was not run
to its end on this tree, so the line and branch figures above are those of
the earlier run. The points that no test reached are listed in
``dv/coverage/cover_misses.txt`` with their reasons.

.. list-table:: Cover points of the test plan's cases that need unit state
   :header-rows: 1

   * - point
     - condition
     - hits
     - tests that hit it
   * - ``c_store_addr_4_before_load``
     - An older store address in E3 four cycles before an overlapping load reaches E3 (``sfl_lq``)
     - 1,175
     - ``dr02_store_load_gap``, ``cfg_fwd_random``, ``cfg_mode_random``, ``cfg_all_random`` and 29 more
   * - ``c_store_addr_3_before_load``
     - The same, three cycles before
     - 1,230
     - ``dr02_store_load_gap``, ``cfg_fwd_random``, ``dr11_split_late_store``, ``cfg_way_random`` and 31 more
   * - ``c_store_addr_2_before_load``
     - The same, two cycles before
     - 1,171
     - ``dr02_store_load_gap``, ``cfg_fwd_random``, ``amo_ops``, ``dr11_split_late_store`` and 28 more
   * - ``c_store_addr_1_before_load``
     - The same, one cycle before
     - 1,186
     - ``dr02_store_load_gap``, ``amo_ops``, ``cfg_fwd_random``, ``cfg_mode_random`` and 30 more
   * - ``c_store_addr_with_load``
     - The same, in the load's cycle
     - 1,049
     - ``dr02_store_load_gap``, ``amo_ops``, ``cfg_fwd_random``, ``xl_pmp_pma`` and 32 more
   * - ``c_store_addr_1_after_load``
     - An older store address in E3 one cycle after an overlapping load
     - 753
     - ``dr02_store_load_gap``, ``amo_ops``, ``cfg_fwd_random``, ``cfg_mode_random`` and 31 more
   * - ``c_store_addr_2_after_load``
     - The same, two cycles after
     - 503
     - ``dr02_store_load_gap``, ``cfg_fwd_random``, ``cfg_way_random``, ``amo_ops`` and 29 more
   * - ``c_store_addr_3_after_load``
     - The same, three cycles after
     - 412
     - ``dr02_store_load_gap``, ``cfg_fwd_random``, ``cfg_mode_random``, ``cfg_mdp_random`` and 22 more
   * - ``c_store_addr_4_after_load``
     - The same, four cycles after
     - 325
     - ``dr02_store_load_gap``, ``dr11_split_late_store``, ``cfg_lq_limit_random``, ``cfg_sq_limit_random`` and 23 more
   * - ``c_victim_load_4_before_last_beat``
     - A load in E3 to the line that a fill replaces, four cycles before the fill's last beat into that set and way (``sfl_dcache``)
     - 4
     - ``cfg_mode_random``, ``cfg_lq_limit_random``, ``cfg_way_random``
   * - ``c_victim_load_3_before_last_beat``
     - The same, three cycles before
     - 7
     - ``sr2_stale_tag_fill``, ``cfg_way_random``
   * - ``c_victim_load_2_before_last_beat``
     - The same, two cycles before
     - 8
     - ``sr2_stale_tag_fill``, ``cfg_mode_random``
   * - ``c_victim_load_1_before_last_beat``
     - The same, one cycle before
     - 10
     - ``sr2_stale_tag_fill``, ``cfg_mode_random``, ``cfg_lq_limit_random``, ``cfg_way_random``
   * - ``c_victim_load_at_last_beat``
     - The same, in the cycle of the last beat
     - 15
     - ``sr2_stale_tag_fill``, ``cfg_lq_limit_random``, ``cfg_way_random``, ``cfg_mode_random``
   * - ``c_victim_load_1_after_last_beat``
     - The same, one cycle after
     - 7
     - ``sr2_stale_tag_fill``, ``cfg_way_random``
   * - ``c_victim_load_2_after_last_beat``
     - The same, two cycles after
     - 6
     - ``sr2_stale_tag_fill``
   * - ``c_victim_load_3_after_last_beat``
     - The same, three cycles after
     - 24
     - ``sr2_stale_tag_fill``, ``cfg_mode_random``, ``cfg_lq_limit_random``, ``cfg_way_random``
   * - ``c_victim_load_4_after_last_beat``
     - The same, four cycles after
     - 6
     - ``sr2_stale_tag_fill``
   * - ``c_snoop_invalid_in_e1_of_hit``
     - A SnpToInvalid accepted at the coherence port for the line of a load in E1, which then hits in E4 (``sfl_dcache``)
     - 1
     - ``lsu_snoop``
   * - ``c_snoop_invalid_in_e2_of_hit``
     - The same, with the load in E2
     - 10
     - ``cfg_back_to_back``, ``dr03_snoop_sb_nonhead``, ``cfg_mode_random``, ``cfg_way_random`` and 4 more
   * - ``c_snoop_invalid_in_e3_of_hit``
     - The same, with the load in E3
     - 19
     - ``dr02_snoop_stage``, ``amo_lrsc``, ``snoop_bound_stack``, ``amo_random`` and 4 more
   * - ``c_snoop_invalid_in_e4_of_hit``
     - The same, with the load in E4
     - 18
     - ``dr02_snoop_stage``, ``amo_lrsc``, ``lsu_snoop``, ``snoop_bound_stack`` and 2 more
   * - ``c_tso_lost_at_retire``
     - Under TSO, a line loss reported in the cycle the retire pointer passes a load that read the line (``sfl_lq``)
     - 11
     - ``tso_snoop_at_retire``, ``snoop_bound_stack``, ``cfg_back_to_back``, ``cfg_mode_random``
   * - ``c_apply_while_sc_waits``
     - An apply starts while an SC waits at the head of the atomics unit
     - 3
     - ``cfg_mode_switch_busy_sc``
   * - ``c_apply_with_sb_full``
     - The store buffer refuses a committed store while an apply waits
     - 2,892
     - ``cfg_mode_switch_busy``, ``cfg_mode_random``, ``cfg_mode_switch_busy_sc``, ``cfg_sq_limit_random`` and 8 more
   * - ``c_apply_with_snoop_on_read``
     - A snoop to a line whose read or upgrade waits for its fill, while an apply waits
     - 84
     - ``cfg_way_random``, ``cfg_mode_random``, ``amo_smoke``, ``cfg_all_random`` and 5 more
   * - ``c_snoop_hits_pending_read``
     - A snoop to a line whose read or upgrade waits for its fill
     - 903
     - ``lsu_snoop``, ``snoop_bound_stack``, ``cfg_all_random``, ``dr03_snoop_sb_nonhead`` and 15 more
   * - ``c_snoop_hits_filling_read``
     - A snoop to a line between the two beats of its fill
     - 0
     - none (listed as a miss)
   * - ``c_apply_sc_snoop_sb_full``
     - An apply acknowledged that started while an SC waited, and during which a snoop hit a waiting read and the store buffer refused a store
     - 4
     - ``cfg_switch_sc_snoop_sb_full``
   * - ``c_apply_sc_snoop_sb_full_same_cycle``
     - All four of these in one cycle
     - 0
     - none (listed as a miss)
   * - ``c_split_forward_then_page_fault``
     - The second half of a split load takes a page fault in E3 after its first half was forwarded (``sfl_lq``)
     - 24
     - ``xl_split_fault``
   * - ``c_way_flush_while_filling``
     - A way flush request for a way that a fill has begun and not yet installed (``sfl_dcache``)
     - 77
     - ``cfg_way_disable_fill``, ``cfg_way_random``, ``cfg_reset_mid_flush``, ``cfg_back_to_back``
   * - ``c_fwd_disable_with_forwarded_load``
     - Forwarding becomes disabled while a load that was forwarded has not retired (``sfl_lq``)
     - 21
     - ``cfg_fwd_disable_inflight``, ``cfg_fwd_random``, ``cfg_all_random``, ``cfg_back_to_back``
   * - ``c_fwd_disable_with_load_in_pipe``
     - Forwarding becomes disabled while a load that took the old setting is in E2 or E3
     - 10
     - ``cfg_fwd_random``, ``cfg_all_random``
   * - ``c_walks_outstanding_3``
     - Three walks outstanding
     - 3,428
     - ``xl_walks``, ``xl_sv39_pages``, ``xl_sv48_pages``, ``xl_pmp_pma`` and 2 more
   * - ``c_walks_outstanding_4``
     - Four walks outstanding
     - 6,606
     - ``xl_walks``, ``xl_pmp_pma``, ``xl_sv39_pages``, ``xl_sv48_pages`` and 1 more
   * - ``c_sc_in_last_window_cycles``
     - An SC result in the last four cycles of the 64-cycle reservation window (``sfl_amo``)
     - 7
     - ``amo_sc_window_edge``
   * - ``c_sc_succeeds_in_last_window_cycles``
     - The same, with the SC successful
     - 3
     - ``amo_sc_window_edge``
   * - ``c_sc_just_after_window``
     - An SC result in the four cycles after the window
     - 10
     - ``amo_random``, ``snoop_bound_stack``
   * - ``c_snoop_answer_at_mid_mark``
     - A snoop answered 24 or more cycles after it was accepted
     - 52
     - ``snoop_bound_stack``, ``lsu_snoop``, ``dr03_snoop_sb_nonhead``
   * - ``c_snoop_answer_at_high_mark``
     - A snoop answered 32 or more cycles after it was accepted
     - 3
     - ``snoop_bound_stack``

Run time
~~~~~~~~

``make -j2 coverage SIM_JOBS=2`` took 855 s from an empty coverage folder
while other jobs kept the eight-core machine at a load of 14 to 24. The
bench build took 373 s (46 s in Verilator, 318 s of C++ with two jobs),
with the ``ccache`` folder of an earlier build of a slightly older tree in
place, and the 106 tests took 482 s with two jobs. The same target with a
cold cache, on the tree before the last merge, took 1,419 s (655 s to build,
764 s to run). The time on an idle machine was not measured. The bench is
rebuilt only when a file under ``rtl``, ``dv/tb``, ``dv/coverage``,
``dv/tests/model`` or the bench folder changes. In CI the bench is built and
the tests are run by ``make test``, and ``make coverage`` only merges and
reports their data (see Continuous integration).

Formal proofs
-------------

Each proof instantiates one unit or primitive at a small size in a harness
under ``dv/formal/<proof>``. The harness drives the inputs as the surrounding
logic does, within the handshakes of the interface specification and the
microarchitecture document, and keeps its own reference of what the outputs
must be. ``make formal`` runs every proof with SymbiYosys (``-j2`` runs two at
a time), prints one line per proof, and fails unless each one ends in PASS.

Yosys accepts only immediate assertions or a clocked ``assert property`` of
one expression, so each harness states its properties in that form under
``FORMAL`` and again as concurrent SVA (``a_*`` assertions, ``m_*``
assumptions) in the other branch. The test ``formal_sva`` in ``make test``
runs every harness at the sizes of its proofs (the replay harness at 8
entries only) in Verilator for 40,000 cycles
with a reset in mid-traffic, under random inputs that meet the assumptions,
which Verilator checks as assertions. The store buffer harness there numbers
its commits with 8 bits instead of 5 and is reset on its own every 700
cycles or more, once the buffer is empty, so that each run ends in a drain
check. It fails when a harness never reaches its corner case (a full
queue, a grant after the longest wait, a pick across the wrap, replays on
both load pipes, an accepted and a rejected apply, an apply acknowledged
after a way flush, a wrapped store hand-off, a kill, watched bytes written
under each mode, a drained store buffer, an owned line lost, an AMO and an
SC write, drain and atomic words written into the data cache, a modified
line taken by a snoop, a lookup of a written line, and a line taken right
after a write).

``formal_sva`` and ``formal_sva_sb_loss_at_accept`` failed once the write
under way took priority, and the cause was their cache ownership harness,
not the cache. It offered drain words at random, so a partly written entry
could go for cycles without its remaining words (``a_write_under_way_ends``
at time 845 of seed 1, cycle 84 of the bench), and it drove the store
buffer busy line at random, so it did not name that entry. A forced snoop
then took the line of the write under way in the cycle in which the cache
accepted a word of it (``a_open_line_kept``, ``a_drain_not_coherence_line``
and the harness's ``a_no_write_at_take``, first at time 1075 of seed 1 with
``+sb_loss_after_accept``). The interface specification forbids both: the
busy line names an entry that has written some of its words and not all,
and the store buffer presents a refused word again in the next cycle. The
harness also wrote atomic words while the store buffer held entries, which
the specification rules out because an AMO, LR or SC performs only with the
buffer empty. The harness now follows each store buffer entry to its last
word, and both tests pass. With the forced snoop's hold on a started entry
removed from ``sfl_dcache_coh`` by hand (and put back), both tests fail
with ``a_open_line_kept`` and ``a_no_write_at_take``, so the harness still
finds a lookup that takes the line of a write under way.

Every clocked harness starts in reset and may be reset again at any step. A cover
task for each harness shows that the assumptions leave its corner case
reachable, and fails when a cover statement is not reached. ``abc pdr``
proves a property for every reachable state, so its proofs have no depth. A
proof that ends in a counterexample is FAIL and is listed, with its reason,
in ``dv/formal/known_failing.txt``, which lists none today. A property whose
unbounded proof is undecided runs as a bounded task with its depth, and the
README's known issues give the miss. An error, an
unknown status or the wall-clock limit fails ``make formal`` whether or not
the proof is listed. The limit is 480 seconds (``FORMAL_TIMEOUT``), 1,800
seconds for ``sq_drain_prove`` (``FORMAL_TIMEOUT_sq_drain_prove``), which
also carries the SQ's copy of its head entry, 3,600 seconds for
``snoop_seq_bound_induction``, and 900 seconds for the store buffer and
data cache tasks, the snoop sequencer's match, alone, pair and cover tasks,
and the write under way tasks.

.. list-table:: Formal proofs (``make formal``)
   :header-rows: 1
   :widths: 14 20 38 10 8 10

   * - proof
     - unit and size
     - property
     - engine
     - depth
     - result and time
   * - ``fifo_depth2``, ``fifo_depth3``, ``fifo_depth4``
     - ``sfl_fifo``, depth 2, 3 and 4, 4-bit entries
     - Every pushed value pops exactly once and in push order. ``count_o``
       equals the reference count, ``push_ready_o`` is low exactly when
       full and ``pop_valid_o`` high exactly when not empty. Flush and reset
       empty the queue.
     - ``abc pdr``
     - unbounded
     - proved, 3, 5 and 5 s
   * - ``rr_arb_ports4``, ``rr_arb_ports5``
     - ``sfl_rr_arb``, 4 and 5 ports
     - The grant is one-hot, requested, and valid exactly when a port
       requests. A port that keeps its request is granted after at most N-1
       grants to other ports, which is N cycles when every grant is taken.
     - ``abc pdr``
     - unbounded
     - proved, 3 and 2 s
   * - ``oldest_pick_entries4``, ``oldest_pick_entries6``,
       ``oldest_pick_entries8``
     - ``sfl_lq_age`` feeding ``sfl_oldest_pick``, 4, 6 and 8 entries
     - With entries allocated at the tail and retired at the head,
       ``older_o`` orders every pair of live entries by allocation and is a
       strict total order over all entries. The pick is the oldest live
       requester.
     - ``abc pdr``
     - unbounded
     - proved, 5, 9 and 14 s
   * - ``lq_replay_entries4``, ``lq_replay_entries8``
     - ``sfl_lq_age`` feeding ``sfl_lq_replay``, 4 and 8 entries
     - The selection takes the oldest live requesters, two when at least two
       request. In the next cycle the two load-pipe replays name exactly the
       selected entries, once each, with the SQ index they had.
     - ``abc pdr``
     - unbounded
     - proved, 5 and 14 s
   * - ``cfg_apply_prove``
     - ``sfl_cfg``, LQ 16, SQ 12, 4 MSHRs, 4 ways, every way kept enabled
     - A rejected apply is acknowledged in *t+1* with ``APPLY_REJECTED`` and
       never stops dispatch. An accepted apply holds ``dispatch_stop`` until
       its acknowledge, which carries ``APPLY_OK`` and the shadow set sampled
       in *t* as the active set. MODEL, CTRL and the queue limits change only
       at an acknowledge. Once the LQ, SQ and store buffer are empty and no
       MSHR is in use, the acknowledge comes within the specification's 150
       cycles. No flush request is made while no way leaves.
     - ``abc pdr``
     - unbounded
     - proved, 66 s
   * - ``cfg_apply_ways``
     - the same, with any way mask written, the coherence port answering
       flush lines (with retries) and the atomics unit asking for the port
     - The properties above, and: the way mask moves only in the cycle after
       *t*, to the sampled mask when a way leaves, or at the acknowledge. A
       flush request names a way that was enabled before the apply and is
       disabled in the sampled set, and only while the apply waits. At an
       ``APPLY_OK`` acknowledge every line of a leaving way (one watched set
       and way, chosen freely) has been answered without retry and none is
       still in the L1.
     - ``smtbmc boolector``
     - 16 steps
     - no counterexample, 154 s
   * - ``sb_drain_prove``
     - ``sfl_sb`` at 2 entries (``SFL_SB_DEPTH``), stores and fences to two
       lines, both modes
     - Two watched bytes, one in each line, carry the commit's sequence
       number as data. Every value written into the data arrays for a
       watched byte was committed to it, and the values of one byte are
       written in increasing order, so no commit is written twice or out of
       order. Once the buffer is empty, the last value written to each byte
       is its last committed one. Under TSO no value of one line is written
       while an older commit to the other line is unwritten. A word of the
       watched line is written only while the L1 holds the line: it answered
       the entry's ownership check with E or M, or the entry's own miss
       filled, and the line was not lost since.
     - ``smtbmc bitwuzla``
     - 12 steps
     - no counterexample, 106 s
   * - ``cache_own_prove``
     - ``sfl_dcache`` at 4 ways, two lines of one set, the data macros cut
       out
     - After the L1 has answered a SnpToInvalid or a SnpToShared without
       retry, or a ``COH_EVICT`` that released the line, no lookup finds the
       line in E or M and no drain or atomic word of it is written, until the
       MSHRs install it again. No word of a line is written in the lookup
       cycle of a snoop or eviction that takes it from E or M, nor in the
       cycle after. A word is written only while the store buffer or the
       atomics unit was last told that the line is in E or M, and a lookup
       after the write finds the line in M. The port takes one request a
       cycle and answers every client but the flush engine in order.
     - ``smtbmc bitwuzla``
     - 10 steps
     - no counterexample, 57 s
   * - ``amo_own_prove``
     - ``sfl_amo``, AMO, LR and SC on two lines
     - The unit writes a word only into the line that the L1 last answered
       as held in E or M for its own lookup, and only while no loss of that
       line has been reported since.
     - ``abc pdr``
     - unbounded
     - proved, 42 s
   * - ``sq_drain_prove``
     - ``sfl_sq``, 4 entries, aligned doubleword stores
     - Every committed store reaches ``sb_write`` exactly once, in program
       order, with its word address, full mask and data, and never before
       its commit. A store removed by a kill never reaches it.
       ``sq_drain_evt`` follows the hand-offs in order. ``st_done`` comes
       once per live store, after its address.
     - ``abc pdr``
     - unbounded
     - proved, 453 s with the head copy, on a loaded machine
   * - ``bit_pick_bits12``, ``bit_pick_bits16``
     - ``sfl_bit_pick`` (lowest and highest), ``sfl_bit_pick_from`` and
       ``sfl_onehot_encode``, 12 and 16 bits
     - Each pick is one-hot and names the lowest, the highest, or the first
       set bit at or after the start (wrapping). ``found_o`` is exact and
       the encode returns the picked index.
     - ``abc pdr``
     - unbounded
     - proved, 4 and 4 s
   * - ``snoop_seq_match``
     - ``sfl_mshr_snoop``, 2 MSHRs, four snoop slots, two lines; the
       coherence port, the holds, the writes under way, the fills and the
       tracker are free inputs within their limits
     - Every snoop is accepted in the cycle in which it is presented, and
       every response names a held snoop. Each held snoop sits in the
       sequencer slot of its ID number with the harness's answer time
       count, budget state and line, and the port's answers in flight
       follow the sequencer's lookups in flight, oldest first. The first
       group of invariants under Snoop sequencer proofs holds as well.
     - ``smtbmc bitwuzla``, k-induction
     - unbounded (induction length 4)
     - proved, 475 s of wall-clock time on a loaded machine with the atomic
       write limit of the alone task
   * - ``snoop_seq_order``
     - the same, four snoops
     - The second group of invariants under Snoop sequencer proofs, given
       the match and the first group.
     - ``smtbmc bitwuzla``, k-induction
     - unbounded (induction length 4)
     - proved, 9 s of processor time
   * - ``snoop_seq_alone``
     - the same, one snoop outstanding at a time
     - Every snoop is answered within the specification's 40 cycles,
       counted from its presentation to the acceptance of its last
       transfer, less the later cycles in which the L2 holds off the snoop
       response channel.
     - ``abc pdr``
     - unbounded
     - proved, 219 s of wall-clock time on a loaded machine with an atomic
       write reported up to *c* + 7. Up to *c* + 8 it ends in a
       counterexample at step 63.
   * - ``snoop_seq_holdoff``
     - the same, four snoops
     - ``response_holdoff_o``, which drives ``l2_rsp_ready_o`` low in the
       next cycle, is high in cycle *t* only while a snoop held in *t*
       whose response was not presented by *t* has its budget spent or
       *c* + 2 + 6 (*n* + *a*) >= 23.
     - ``abc pdr``
     - unbounded
     - proved, 7 s of processor time on the RTL with the hold-off
   * - ``snoop_seq_pair``
     - the same, two snoops outstanding at a time
     - The answer bound of ``snoop_seq_alone``, with the invariants of the
       third group under Snoop sequencer proofs.
     - ``smtbmc bitwuzla``, k-induction
     - unbounded (induction length 8)
     - proved, 27 s of processor time
   * - ``snoop_seq_bound_induction``
     - the same, four snoops
     - The answer bound of ``snoop_seq_alone``, with the invariants of the
       third group under Snoop sequencer proofs.
     - ``smtbmc bitwuzla``, k-induction
     - unbounded (induction length 8)
     - proved, 649 s of processor time (660 s on a loaded machine)
   * - ``snoop_seq_cover``
     - the same, four snoops
     - A forced lookup is sent back, and a snoop is answered in cycle 30 or
       later.
     - ``smtbmc boolector``
     - 36 steps
     - reached in steps 8 and 33, 123 s of processor time
   * - ``write_bound_prove``
     - ``sfl_dcache`` at 4 ways, two lines of set 0, the data macros cut
       out; loads, fill beats, lookups, ownership checks, atomics lookups
       and one snoop at a time are free inputs within their limits
     - A write under way takes its words in at most the 4 cycles after its
       first word, not counting cycles with a fill beat, so it is over 5
       such cycles after the first word. It is also over once the
       response channel has been held off for 6 cycles when its first word
       came before the hold-off. A forced lookup of one snoop is sent back at
       most once. ``writing_o`` names the line of every store buffer entry
       that has written some of its words. The younger entry takes a word
       only in a cycle in which the older one is done, or under RVWMO when
       it is taken whole (``a_drain_order``). The harness invariants of the
       table below hold as well.
     - ``smtbmc bitwuzla``, k-induction
     - unbounded (induction length 2)
     - proved, 30 s on a loaded machine. On the
       RTL before the write priority the bounded form of this proof ended
       in a counterexample at step 14
   * - ``write_bound_cover``
     - the same
     - A write under way lasts 3 cycles after its first word, the younger
       entry starts behind the older one, a forced lookup is sent back, the
       same snoop is then served, a load of the other line reaches E3
       beside a write under way, and a younger entry of the other line
       starts behind the older one.
     - ``smtbmc boolector``
     - 22 steps
     - reached in steps 13, 11, 14, 18, 11 and 14, 99 s of processor time
   * - ``write_bound_prove_partner``
     - as ``write_bound_prove``, with line 1 in way 2, which shares the data
       macro groups of way 0
     - the properties and invariants of ``write_bound_prove``
     - ``smtbmc bitwuzla``, k-induction
     - unbounded (induction length 6)
     - proved, 57 s on a loaded machine. Length 2 does not close here (see
       below)
   * - ``write_bound_cover_partner``
     - the same
     - the cover points of ``write_bound_cover``
     - ``smtbmc boolector``
     - 22 steps
     - reached in steps 13, 11, 14, 18, 11 and 14, 177 s of processor time
   * - ``fifo_cover``, ``rr_arb_cover``, ``oldest_pick_cover``,
       ``lq_replay_cover``, ``cfg_apply_cover``, ``sq_drain_cover``,
       ``sb_drain_cover``, ``amo_own_cover``, ``cache_own_cover``
     - the harnesses above (FIFO depth 3, 5 ports, 6 and 8 entries)
     - The corner cases named above are reachable under the assumptions,
       among them a watched flush line answered during a way flush, both
       watched bytes written under each mode, a finished store buffer entry,
       a byte written twice, both store buffer lines written under TSO, a
       drained buffer, an AMO and an SC write, and a drain word written into
       the data cache.
     - ``smtbmc``
     - 12 steps, 10 for the data cache, 13 for the store buffer, 14 for the
       atomics unit, 16 for the configuration and 20 for the SQ
     - reached, 7 to 84 s, 60 s of processor time for the data cache and
       56 s for the store buffer

The times of the SQ, FIFO, arbiter, age and bit-pick proofs are wall-clock
seconds of one ``make formal BUILD=<folder> -j2`` run, which took 286
seconds in all while other jobs kept the eight-core machine at a load of
about 24, so they are upper bounds for an idle machine. The SQ proof sets
the total, because it runs beside all the others. The times of the
configuration, store buffer and atomics proofs come from a later
``make -j2 formal`` run at a load of 50 to 60. In that run
``sq_drain_prove`` ran into its 1,800-second limit, so that run failed, and
``sb_drain_prove``, still in the list then, ran into its 900-second limit.
The times of ``sb_drain_prove`` and the data cache tasks are processor
seconds of single runs on the eight-core machine at a load of 20 to 30,
where each run got a fifth to a half of a core (``sb_drain_prove`` took 106
seconds of processor time in 323 seconds, ``cache_own_prove`` 57 in 348).

The harnesses leave these cases out:

* The SQ proof uses an SQ of 4 entries, below the smallest build (12), and
  only aligned doubleword stores. It has no AMO, LR, SC, fence, CBO, split
  store or DTLB miss, and the harness issues no address in a cycle in which
  the SQ presents a replay. A kill starts at a live store and comes in a
  cycle without dispatch, address issue or store data. At 12 entries the same harness did not
  finish within 600 seconds (one of its four properties was proved), so that
  size is not in ``make formal``. Attempts to cut its processor time did
  not succeed, so the proof stays one task at 4 entries. At 3 entries the
  harness keeps 450 of its 503 flops after ``opt``, and the LQ depth
  parameter changes neither figure, so a smaller queue was not run. With
  the hand-off order property alone in a task and plain ``abc pdr`` (no
  anytime schedule), the proof had no result after 669 seconds of
  processor time (frame 14). The other three properties alone had two
  proved and one open after 125 seconds.
* ``cfg_apply_prove`` keeps every way enabled. ``cfg_apply_ways`` lets the
  way mask change, but it is bounded. A way flush sweeps 128 sets, so within
  its depth no apply that flushes a way reaches its acknowledge, and the
  acknowledge properties of a flush are checked only in ``formal_sva``,
  where flush applies run to their end. With the mask changing, ``abc pdr``
  had not finished after about nine minutes on the loaded machine and was
  stopped, so the changing mask has no unbounded proof. Both count the wait bound only from
  a cycle with every queue drained and no way leaving. It writes no register in
  the cycle *t* in which the apply is sampled, because the interface
  specification does not say whether a write accepted in that cycle joins the
  apply. An apply request in the first cycle after reset is taken in the
  second, because no port accepts a transfer in the first.
* The LQ age harness drives ``head_idx_i`` from its own head register and
  checks the allocation order only between live entries, so the proof does
  not fix whether the matrix follows the head in the same cycle or one cycle
  later. It does not cover how ``sfl_lq`` produces the head or uses the
  matrix. The replay harness drives ``entry_i`` with free values and checks
  only the selection, the LQ index and the SQ index of each replay, not its
  address, half or bus error.
* The arbiter harness advances only while a grant is offered.
* The store buffer proof runs at 2 entries, which the package takes from
  ``SFL_SB_DEPTH``, so the buffer is never full of more than two lines and
  the 12-entry urgency level is never reached. With 2 entries the cover
  task reaches the first watched write in step 9, a second write of one
  byte and both lines written under TSO in step 10, a finished entry in
  step 11 and a buffer drained after writes to both lines in step 12. The
  proof takes 12 steps (0 to 11), which hold the first finished entry and
  every case of the order properties, and the cover task takes 13. A
  13-step proof ran into a 1,500-second limit on the loaded machine in its
  last step. A buffer drained after writes to one line is reached in step
  11. The cover task uses boolector, which reached every cover in 56
  seconds of processor time, against 383 seconds for bitwuzla. The harness numbers its commits with 4 bits, which is more
  than 13 steps can use. ``formal_sva`` runs the same harness at the
  build's 16 entries, where its seed-1 run wrote watched bytes 238 times
  and checked 35 drained runs. The harness takes no CBO, fill error or
  load.
  It follows ownership through the answers that the store buffer sees at
  its ports, so it shows that the buffer writes only what the L1 reported
  as held. The data cache proof covers the other side. Under RVWMO it checks the
  order of each byte, not the order that fences and epochs impose across
  lines. The environment keeps at most one MSHR per line for the buffer's
  own misses, accepts whole ranks, under TSO only after whole finished
  earlier ranks, and reports no loss of the line that ``busy_line_o``
  names, nor of a line in the cycle in which a word of it is accepted or in
  the cycle after, as the interface specification states for the data cache
  (the cache asserts it with ``a_no_accept_in_lookup`` and
  ``a_no_accept_of_lost_line``). ``formal_sva_sb_loss_at_accept`` aims the
  losses at the earliest legal cycle and passes.
* The atomics proof takes no CBO, fill error or kill, and holds the store
  buffer empty. Like the store buffer proof it trusts the L1's answers.
* The data cache proof cuts the cache at its ports to the MSHRs, the store
  buffer and the atomics unit. It runs ``sfl_dcache`` at 4 ways with the
  data macros replaced by free outputs, and every request names one of two
  lines of set 0 (tags chosen freely). The other sets keep their reset
  state, and Yosys removes their state and tag flops before the proof
  (``opt`` after ``flatten``). Set 0 is chosen because the set registers of
  the coherence port then also keep their reset value. The load pipes and the flush engine stay idle, because the flush
  client is the one answered out of order. The harness plays the MSHRs: an
  allocation sends ``COH_EVICT`` by way with the new tag for a line that is
  in no way, into a way no other allocation holds, fill beats go only into
  an allocated way, and the install follows the eviction's answer in that
  way, or upgrades the line in place when it was not installed in E or M
  since it was last taken. No line is installed in the cycle in which a
  snoop or eviction of it is looked up, because the snoop unit holds such a
  snoop, and the cache asserts the rule (``a_install_not_coherence_line``).
  The store buffer presents drain words, one entry per rank and a non-empty
  mask, only for a line that its last ownership check found in E or M, in
  that way, until ``line_lost`` names the line. The entry that has begun to
  write is the busy line and offers its words in every cycle at the lowest
  rank, with every refused word presented again unchanged. Otherwise the
  first entry offered is the busy line. The buffer offers nothing while an
  atomic op asks for its line or holds it. The atomics unit writes only
  under the line lock of its ``COH_ATOMIC`` once the answer was E or M.
  Requests are held until taken. The atomics unit's busy line, the
  reservation and the forced flag of snoops are free. The proof does not
  show that the answers of loads, the victim choice or the flush engine
  keep ownership.
* The data cache proof is bounded at 10 steps. Within them the cover task
  reaches the first drain word written (step 9), and a separate cover run
  reached a line in E or M taken by a lookup in step 8. An atomic write, a
  lookup of a written line and a take right after a write need more steps
  (a cover run had reached none of them by step 9), so these cases are
  checked only in ``formal_sva``. Its
  seed-1 run wrote drain words in 1,194 cycles and 53 atomic words, took
  1,704 modified lines, looked up 860 written lines and took 556 lines
  right after a write (``formal_sva_sb_loss_at_accept``: 1,186, 59, 1,655,
  855 and 553). The store buffer starts no entry in one window of 200
  cycles out of three, so that it empties and atomic ops can go. It offers
  the other line's entry behind a write under way, but the cache takes
  such an entry rarely (in 2 cycles of the seed-1 run and 1 with
  ``+sb_loss_after_accept``), so the run reports the count and does not
  require it.

The age-order and replay harnesses share one queue environment
(``dv/formal/common/formal_lq_queue.sv``). It holds the head and count
registers, the age matrix and the assumptions that keep the queue within its
depth, and each harness adds only the requests it drives.

Snoop sequencer proofs
~~~~~~~~~~~~~~~~~~~~~~

The sequencer proofs (``dv/formal/snoop_seq``) drive ``sfl_mshr_snoop``
alone, at 2 MSHRs and the build's four snoop slots, with every address one
of two lines. The coherence port, the holds, the writes under way, the MSHR
entries, the WriteBack tracker and the fill completions are free inputs, and
the harness assumes only the limits in the table below. The harness counts
each snoop's answer time itself: from the cycle after its acceptance it
holds the cycle of the answer time less one, which it does not advance in a
cycle in which the L2 holds off the snoop response channel, and it works out
from that count when the budget is spent. The L2 presents each snoop under
the lowest snoop ID with none outstanding. The sequencer never looks at the
ID, so this loses no case, and each ID then sits in the slot of its own
number.

.. list-table:: Rules of the sequencer harness
   :header-rows: 1

   * - rule
     - source
   * - No snoop is presented before the second cycle after reset, and only
       under an ID with none outstanding.
     - interface specification, Reset and Coherent L2 port
   * - The port takes one request a cycle, the snoop client first. A lookup
       is answered two cycles after the take, or five cycles after it when
       it returns data, and the port then takes nothing for three cycles.
       Victim, flush and atomics requests are taken only while
       ``urgent_o`` is low, ownership checks at any time.
     - interface specification, Snoop answer time
   * - A lookup with budget left may be sent back in any cycle. A forced
       lookup is sent back only when a write under way of its line is
       reported in its lookup cycle, and at most once while snoops of its
       line are held.
     - interface specification, Forced lookups
   * - No store buffer entry or merge of a line is reported under way from
       cycle *c* + 5 of a held snoop of the line, and no atomic write from
       cycle *c* + 8 in the match and alone tasks or from *c* + 7 in the
       others, where *c* is the cycle in which the budget is spent.
     - interface specification, Forced lookups (Word writes that delay a
       forced lookup)
   * - No MSHR of the line is in a fill phase from cycle *c* + 3 of a held
       snoop of the line.
     - interface specification, Fills that meet a snoop
   * - After-fill holds, the tracker, line writes and the MSHR entries are
       otherwise free, and the L2 may hold off the snoop response channel
       in any cycle.
     - interface specification, Snoop answer time

The harness starts in reset and may be reset again in any cycle.
``snoop_seq_match`` proves by k-induction (length 4, from any state for the
induction step) that the harness and the sequencer agree: each held snoop
sits in the slot of its ID with the same count, budget state and line, the
port's answers in flight follow the sequencer's lookups in flight, and every
snoop is accepted when presented. The other tasks assume these facts, so
each rests on that proof. ``snoop_seq_alone`` then proves the 40-cycle
answer bound with abc pdr for every reachable state when the L2 keeps one
snoop outstanding. As a check that the proof is not vacuous, the same task
with a bound of 30 cycles ends in a counterexample at step 34, and a cover
run of one snoop reached an answer in cycle 34 at step 37.
``snoop_seq_holdoff`` proves with abc pdr that the sequencer asks for the
response hold-off only as Response hold-off in the interface specification
allows. With a rule one cycle tighter (*c* + 1 + 6 (*n* + *a*)) the task ends
in a counterexample at step 6. The task needs the ``response_holdoff_o``
port. The sby file connects it when the RTL has it, and without it the task
checks a constant and passes trivially. The fill side of the hold-off, that
``l2_rsp_ready_o`` is never low in the cycle after a first beat, is checked
only by the RTL's own assertions in simulation.

With more than one snoop outstanding, abc pdr does not decide the bound (it
ran 25 minutes on four snoops and 30 minutes on two without a result), so
the bound of two and of four snoops is proved by k-induction. Plain
k-induction fails its induction step because the L2 may hold off the snoop
response channel for any number of cycles. The counts then stand still
while the sequencer goes on, so a state that cannot be reached, such as a
snoop at count 35 that still waits for its lookup, is the start of an
induction step of any length. Note that three snoops with the same count
can be reached: two snoops presented in cycles in which the L2 holds off
the channel keep count 0 together.

The harness therefore carries the invariants in the table below, each an
assertion proved in the task that the table names. The first group is
proved in ``snoop_seq_match``. The second group is proved in
``snoop_seq_order`` by k-induction of length 4, which assumes the match
facts and the first group. The third group is proved with the bound. The
tasks that check the deadline (``snoop_seq_pair`` and
``snoop_seq_bound_induction``) assume the first two groups. The cover task
does not, because with the first group it took 575 s of processor time in
one run. The harness also counts the cycles since each budget was spent at
full width, so that the age at which a budget was spent is known exactly.

.. list-table:: Invariants of the sequencer harness
   :header-rows: 1

   * - invariant
     - holds in every reachable state
     - task
   * - ``slot_at_rest``
     - A free ID has its count, budget state and cycles since the budget
       was spent at zero.
     - match
   * - ``spent_by_count``
     - A held snoop's budget is spent once its count plus 6 for every other
       held snoop but one reaches 23, and only once its count plus 18
       reaches 22.
     - match
   * - ``since_by_count``
     - The cycles since the budget was spent are 0 while it is not, at most
       the count less 4, and at least the count less the age by which the
       snoops held now must have spent it (m snoops held from age *y* on
       spend it by *y* when *y* + 6 m reaches 22).
     - match
   * - ``refusal_noted``
     - A snoop whose forced lookup was sent back has its line marked as
       refused, so it is not sent back again.
     - match
   * - ``behind_older``
     - A snoop waits behind another only when that one's count is at least
       3 higher.
     - match
   * - ``output_consistent``
     - The response register's beat, last and data flags agree with the
       slot it holds.
     - match
   * - ``input_unused``
     - The sequencer's input wait count is 0.
     - match
   * - ``stages_consistent``
     - The request register and every snoop answer in flight name the line
       of their slot, an answer sent back is I, and a forced lookup sent
       back has its line marked as refused.
     - match
   * - ``behind_spent``
     - From the second cycle after its acceptance, a snoop waits behind
       another one only while that one's budget is spent, and that budget
       has been spent for at least as many counted cycles as the waiting
       snoop's own count.
     - order
   * - ``behind_unpicked``
     - A snoop that waits behind another one has no lookup under way.
     - order
   * - ``spent_in_order``
     - A held snoop whose count is at least that of another held snoop has
       its budget spent whenever the other one has.
     - order
   * - ``refusal_early``
     - Only an answer without data sends a lookup back, and the answer that
       sends a forced lookup back reaches the sequencer by the seventh
       counted cycle after the budget was spent.
     - order
   * - ``only_configured``
     - Only the IDs that the task lets the L2 use are held.
     - bound
   * - ``retry_forced``
     - A lookup sent back three or more counted cycles after the budget was
       spent carried the force flag.
     - bound
   * - ``placed_behind``
     - A snoop accepted after another one's budget was spent waits behind
       it while that one waits for its lookup. So does a snoop accepted in
       the cycle before the spend, unless the budget was spent during a
       response hold-off that followed the acceptance. In that case the
       count at the spend plus 6 for the new snoop and for each older one
       still held is below 22.
     - bound
   * - ``deadline_kept``
     - For every held snoop whose budget is spent, the count plus the
       cycles it may still need at worst is below 40.
     - bound

The cycles that ``deadline_kept`` counts follow the snoop's phase. In the
response register they are its beats left. Once its answer is due they are
the answer latency and its beats, after the answers that the sequencer
sends first. It sends the oldest answer ready, so every older answer ready
no later than this one goes first. A younger answer ready earlier goes first
only if it is picked before this one is ready, so it holds the channel at
most until that cycle plus its second beat. An older snoop whose answer is
not yet due, or is due later, can still be ready before this one is picked
(from the tracker, or while the L2 holds off the channel), so each such
snoop adds 2 beats. Those beats are left out of the count of an answer in
front, because each of those snoops is older than this one or goes first
only before this one is ready.

A snoop that still needs the port waits for a fill of its line (to cycle
*c* + 3 of the budget), for the write under way after a forced lookup was
sent back (to *c* + 7) and for the lookup of every snoop it was placed
behind. Its lookup is then taken when the port is free, and a lookup that
reads the line gives the last beat 8 cycles after the take. A lookup that
can still be sent back adds the refusal and the end of the write. From
*c* + 7 on no write under way of the line is left, so no lookup is sent
back. Every older snoop whose budget is spent and that still needs the port
adds its port work (6 cycles, or 4 once none of its lookups can be sent
back). A lookup already in the request register is taken when the port is
next free, so a snoop still waiting for its lookup is taken no earlier than
4 cycles after that, and a snoop whose lookup is under way adds 4. An older
snoop's lookup in the request register counts the same way once it cannot
be sent back. A snoop placed behind others counts the port work that all of
them counted only once, unless its own waits end later. The cycle counts of
the deadline are 10 bits wide to keep the solver's arithmetic small. No
count in a chain of four snoops comes near 1,023, even from a state that
cannot be reached.

``snoop_seq_pair`` proves the bound with two snoops outstanding and
``snoop_seq_bound_induction`` with four, both by k-induction of length 8
(``smtbmc bitwuzla``), so the bound holds for every reachable state. The
bound itself (``over_bound``) is asserted beside the deadline in both
tasks. The four-snoop task needs about 11 minutes of processor time, nearly
all of it in the induction step. Beside a loaded test run it took 1,760 s,
so its limit is 3,600 seconds. An induction of length 6 fails its step, so
the length cannot be cut to save time.

``formal_sva_snoop_seq`` and ``formal_sva_snoop_seq_stacked`` in ``make
test`` run the harness for 60,000 cycles with a reset in mid-traffic, the
second with four snoops held most of the time and most lookups sent back.
Their inputs keep the limits, which Verilator checks as the assumption
``m_limits_kept``, and the RTL's own assertions and the harness's
invariants, deadline included, run there as well. The
longest answer times on seed 1 were 35 and 30 cycles. When the RTL has the
response hold-off, the Verilator file list needs ``+define+SNOOP_HOLDOFF``
so that the harness connects it.

Write under way proofs
~~~~~~~~~~~~~~~~~~~~~~

The data cache proofs (``dv/formal/write_bound``) drive ``sfl_dcache`` at 4
ways with the data macros cut out. Every request names one of two lines of
set 0. Line 0 is installed only in way 0, and line 1 only in way 1, or in
way 2 in the partner tasks. Ways 0 and 2 share their data macro groups, so
only the partner tasks let loads, coherence reads and the younger store
buffer entry of one line meet a write under way of the other line on the
same macros. The harness plays the store buffer, the MSHRs, the atomics unit and the snoop
sequencer:

* The store buffer holds two entries. The older is offered as rank 0 with
  every word that is left, the lowest row of each bank first. The younger
  follows as rank 1 on the banks that the older leaves free, only when the
  older fits whole into the offer, and under RVWMO only when it fits whole
  itself. An entry is taken in only on a line that the last ownership check
  found in E or M and that was not lost since, and is offered only while
  that holds. An entry that has written a word is offered in every cycle,
  which is what the bound of a write under way takes from the store buffer.
* An eviction by way writes the line's tag into the empty way of that
  line, and the install follows. Fill beats come two in a row, only into
  a way that holds no line, and each is written in the cycle after it is
  accepted. No first beat is accepted while the response channel is held
  off, and the channel is never held off in the cycle after a first beat.
  The hold-off starts and ends at will.
* Loads on both pipes read set 0 at will, each with its tags read two
  cycles before E3. Ownership checks and atomics lookups are held until
  taken. An atomics lookup is made only with the store buffer empty, and no
  entry starts from its request until its line lock ends.
* One snoop at a time is looked up. Its lookup is forced once a free input
  spends its budget, ``snoop_stop_i`` and ``snoop_urgent_i`` rise in the
  cycle before, and a forced lookup that is sent back is presented again
  only once ``writing_o`` names no write of its line.

A write under way runs from an entry's first word until its last word, or
the merge write of its last partial words, is written. When the younger
entry takes its first word in the cycle in which the older one is done, the
count starts again from that word. The harness starts in reset and may be
reset again in any cycle.

``write_bound_prove`` proves the properties for every reachable state by
k-induction of length 2. The properties alone are not inductive, because the
induction step may start from a state that no run from reset reaches. Before
the invariants were added, such steps began, for example, with the snoop's
forced flag set and a refusal recorded while its budget was not yet spent,
with a write count of 4 while fill beats went into the entry's own way, or
with fill beats going into a way whose line was valid. The harness therefore
asserts the invariants of the table below, which hold in every reachable
state, so the induction step starts only from states that keep them. They
are proved with the properties and are never assumed. They read the
harness's models, registers of ``sfl_dcache``, ``sfl_dcache_coh``,
``sfl_dcache_data`` and ``sfl_dcache_state``, and the tags of set 0 in the
register file macros of the coherence port's tag copy, which have no reset.

.. list-table:: Write under way invariants
   :header-rows: 1
   :widths: 25 75

   * - assertion
     - holds that
   * - ``a_pipe_kept``
     - The snoop, the eviction and the atomics lookup are each in at most
       one stage of the coherence port, and in one exactly while the harness
       waits for the answer. The lookup stage holds the request that its
       client sent. Stages that cannot be busy together are not, only snoops
       and atomics lookups read a line, and an ownership check that found
       its line in E or M still finds it so.
   * - ``a_snoop_kept``
     - The snoop's request, flight and refusal flags are exclusive and set
       only while the snoop is held. A forced lookup or a refusal of one
       comes only after the budget is spent.
   * - ``a_back_kept``
     - After a forced lookup has been sent back, no atomics lookup is in the
       port, and the lookup is presented again only with no write of its
       line under way.
   * - ``a_entry_kept``
     - The open entry of the cache is the started store buffer entry of the
       harness, and its line is owned and not being lost. The store buffer
       entry and the atomics unit never hold lines together, and nothing is
       busy in the cycle before the ready outputs open.
   * - ``a_state_kept``
     - The two ways of set 0 that no harness line uses hold no line, and an
       owned line is in E or M until its loss is reported.
   * - ``a_live_kept``
     - A way that holds a line is live in the harness, and an eviction
       prepares only a way that holds none.
   * - ``a_snoop_answer_kept``
     - An answer in flight names the snoop's line, and a snoop to I that
       took its line has left the way empty.
   * - ``a_tags_kept``
     - A way that holds a line, or is prepared for one, has the line's tag
       in the macro and in the lookup stage. The tag write of an eviction
       lands with its answer.
   * - ``a_waits_kept``
     - Only the first snoop wait register is used, for the snoop's line and
       way, until a lookup of the snoop is not sent back. It never blocks
       the open entry.
   * - ``a_fill_kept``
     - Pending fill beats go into a way that holds no line, and none is
       pending after the first cycle of a hold-off.
   * - ``a_merge_kept``
     - The merge stage holds words of a line in M, in the way of that
       line, and keeps a word past the next cycle only after a fill beat
       on its macro group.
   * - ``a_track_kept``
     - The started entry is tracked in its way with a count above 0.
   * - ``a_finish_kept``
     - The count of a write under way plus the cycles that its remaining
       words need stays within the bound. Each bank takes one word a cycle,
       a partial word is written in the cycle after it is taken, and a held
       merge delays only the word of its own row. A hold-off that began
       after the first word is no longer than the count.

With the invariants, length 2 is the shortest induction that closes, and
length 1 fails its induction step. With line 1 in way 2, length 2 fails its
induction step. That step starts from a state with line 1's entry 4 cycles
into its write and words 1 to 4 left, and only word 1 is taken, so the
count reaches 5. A one-off run of the same harness in bmc mode, which is
not a make target, found no such run in 24 steps from reset (260 s), and
length 6 closes, so ``write_bound_prove_partner`` uses length 6. Without them, k-induction of length 20
failed its induction step and abc pdr ran 11 minutes without a result.
With them, abc pdr (the ``pdr`` task of ``write_bound.sby``) also proves
the properties and the invariants, in 446 s on a loaded machine. One of
its processes needs 1.8 GB of memory, against 0.13 GB for the k-induction,
so only ``write_bound_prove`` runs in ``make formal``.

On the RTL before the write priority the bounded form of this proof, which
checked the harness through step 20, ended in a counterexample (79 s of
processor time). There a store buffer entry of line 0 in way 0 writes
words 2 and 7 in step 9, while loads on banks 0 and 1 of way 0 refuse words
0 and 1 in steps 9 and 10 and word 5 in step 12. A lookup of set 0 then
refuses words 5 and 6 in steps 13 and 14, when the write should be over (5
cycles after its first word, with no fill beat in way 0). The write priority
of the interface specification removes these refusals. ``formal_sva_write``
(RVWMO) and ``formal_sva_write_tso`` in ``make test`` run the harness,
invariants included, for 100,000 cycles each and pass on this RTL. In both
the longest write under way ends 4 cycles after its first word and 6 forced
lookups are sent back and then served, and under TSO 331 of the 2,511
entries started behind an older entry in the same offer.
``a_forced_back_once``, ``a_writing_reported``, ``a_drain_order`` and the
invariants hold throughout.

Snoop answer waits
~~~~~~~~~~~~~~~~~~

The table lists every cycle in which a snoop can wait between its
presentation and the acceptance of its last response transfer, as the RTL
of ``sfl_mshr_snoop``, ``sfl_dcache_coh``, ``sfl_dcache_data``,
``sfl_dcache``, ``sfl_sb`` and ``sfl_amo`` has it. Cycle numbers are those
of the answer time, and *c* is the cycle in which the snoop's budget is
spent (23 for a snoop alone). The exception is the case of Response
hold-off in which a snoop accepted in cycle *c* - 1 spent the budget, and
its limits are given in parentheses. Every assertion named runs in every
simulation. A proof of kind k-induction or pdr holds for every reachable
state. ``snoop_seq_alone`` uses pdr, and ``snoop_seq_match``,
``snoop_seq_order``, ``snoop_seq_pair``, ``snoop_seq_bound_induction`` and
``write_bound_prove`` use k-induction.

.. list-table:: Waits of a snoop
   :header-rows: 1
   :widths: 24 16 20 20 20

   * - wait in the RTL
     - counted in the interface specification
     - largest wait and its bound
     - assertion
     - proof
   * - input (``l2_snp_ready_o`` low: ``alive_i`` low or no free slot)
     - Snoop answer time
     - 0, four slots for four snoops outstanding
     - ``a_at_most_four_snoops``, ``a_snoop_closed_in_reset``
     - ``snoop_seq_match``
   * - pick and request register (``lookup_pick``, ``req_valid_q``, two
       lookups in flight at most)
     - Snoop answer time (lookup in cycle 3)
     - 2 alone, else within the port share
     - ``a_flight_in_range``, ``a_request_stable``
     - every ``snoop_seq`` task
   * - holds and every refusal, port loss and repeat before the spend
       (``recent_match``, ``sb_holds``, ``merge_holds``, ``amo_holds``,
       ``spent_waiting``)
     - Holds, hold budget
     - to cycle *c*, the budget rule
     - ``a_snoop_bound`` on the whole answer only
     - ``snoop_seq_alone``, ``snoop_seq_pair``,
       ``snoop_seq_bound_induction``, with the holds as free inputs
   * - other held snoops first (oldest first, ``behind_q``, spent ones
       first) and their response beats
     - port share of the hold budget. The beats are not named.
     - 6 port cycles and 2 beats for each
     - ``a_spent_first``
     - ``snoop_seq_order``, ``snoop_seq_pair``,
       ``snoop_seq_bound_induction``
   * - victim, flush or atomics request taken by *c* - 2, before
       ``urgent_o`` rose (``lookup_q``, ``read_valid_q``)
     - Snoop answer time. The wait of its line read is not counted.
     - port free by *c* + 2, or by *c* + 7 (*c* + 8) when its read waits
       for a write under way in its way
     - ``a_urgent_no_read``
     - none for the read wait. ``snoop_seq`` holds the port for 3 cycles
       after a read.
   * - forced lookup sent back by a store buffer write or held merge of its
       line (``sb_started``, ``merge_holds``), wait for ``writing_i``, and
       the repeat in *E* + 2
     - Forced lookups
     - *E* at most *c* + 5 (*c* + 6, and 28), sent back once
     - ``a_forced_refused_once``, ``a_write_under_way_ends``,
       ``a_store_write_by_limit``
     - ``write_bound_prove`` for one snoop. ``snoop_seq`` assumes *E* at
       most *c* + 5.
   * - forced lookup sent back by the line lock (``amo_lock_i``)
     - Forced lookups, Line lock
     - *E* = *A* + 3, at most *c* + 8 (*c* + 9) and never later than 31.
       A lock that sends no forced lookup back can end up to two cycles
       later, while the port reads the line that refused the word
     - ``a_forced_refused_once``, ``a_lock_ends_after_refusal``,
       ``a_atomic_word_refused_twice``, ``a_no_overlap_in_lock``,
       ``a_lock_bound`` (12 cycles from the lock's start),
       ``a_atomic_write_by_limit`` (*c* + 11 and 31)
     - ``snoop_seq_alone`` with *E* at most *c* + 8. The other
       ``snoop_seq`` tasks assume *c* + 7, and ``write_bound`` ends the
       lock at will.
   * - fill of the snoop's line (``fill_match``, an MSHR in a fill phase)
     - Fills that meet a snoop
     - over by *c* + 3 (*c* + 4)
     - ``a_fill_wait_ends`` (beats only), ``a_no_fill_after_spent``,
       ``a_fill_wait_by_limit``
     - none for the MSHR. ``snoop_seq`` assumes *c* + 3.
   * - WriteBack or Evict outstanding (``track_match``)
     - Fills that meet a snoop
     - 0, answered I without a lookup
     - none
     - every ``snoop_seq`` task
   * - line read rows (``coh_read_go_o`` low for a fill beat, a write under
       way or a held merge on the way or macro group)
     - Snoop answer time, Worst case
     - no fill beat after *c* (*c* + 1), writes over by *c* + 5 (*c* + 6)
     - ``a_no_fill_after_spent``, ``a_write_under_way_ends``
     - none. ``snoop_seq`` reads a line in exactly 2 rows.
   * - lookup answer (``rsp_valid_q``, ``read_rsp_valid_q``)
     - Snoop answer time
     - 1, or 4 with data
     - none
     - every ``snoop_seq`` task
   * - snoop lookup sent back while the read stage is busy
       (``read_free_next``)
     - not counted
     - 0, because the port takes a snoop only with the read stage empty
     - ``a_accept_when_free``, ``a_overlap_flush_only``
     - none
   * - response register and beats (``u_send_pick``, ``out_q``)
     - Snoop answer time (beats in cycles 9 and 10)
     - 1 or 2 beats
     - ``a_response_stable``, ``a_send_slot_owned``
     - ``snoop_seq_pair``, ``snoop_seq_bound_induction``
   * - L2 hold-off of the snoop response channel (``out_stall``)
     - left out of the count
     - any length, ``age_q`` stands still
     - ``a_snoop_bound`` counts the same way
     - ``snoop_seq_match``

The limits of the fill wait, the store buffer writes and the line lock
rest on two mechanisms that the table does not list as waits. The response
hold-off keeps fill beats away from cycle *c* on (``snoop_seq_holdoff``
proves that the hold-off is asked for only when the specification allows,
and ``a_no_fill_after_spent`` checks that it comes early enough). The stop
of new store buffer entries keeps writes from starting from cycle *c* - 1
(``a_stop_covers_urgent``, ``a_no_start_in_stop``).

``a_store_write_by_limit``, ``a_atomic_write_by_limit`` and
``a_fill_wait_by_limit`` are placed in ``sfl_tb_snoop_probe``, which the
top-level bench binds into the sequencer. Each one checks a limit of the
table, counted from the cycle in which that snoop's budget was spent. With
every limit set to 0 in a copy of the probe, the store check fired in
``mh_random`` (a write in cycle 12 after a spend in cycle 11) and the
atomic check in ``snoop_sc_after_refusal`` (cycle 23), while the fill check
fired in none of the seven snoop tests run (``amo_snoop_lock``,
``snoop_late_partial_entry``, ``snoop_share_stack``,
``snoop_sc_after_refusal``, ``snoop_three_sb_lines``,
``snoop_forced_set_eviction``, ``mh_random``). No test is known to reach a
fill wait after the spend.

``a_atomic_word_after_fills``, ``a_atomic_word_refused_twice`` and
``a_lock_ends_after_refusal`` are placed in ``sfl_tb_lock_probe``, which the
bench binds into ``sfl_lsu``. They check the rules of Line lock that rest on
the atomics unit's timing and the MSHRs' hold-off as well as on the data
cache, so the cache's own harnesses, which drive the atomic word freely, do
not hold them. With counters added to a copy of the probe, seed 1 of
``amo_random`` and of ``mh_atomics`` each had one atomic word refused twice
(the two rows of one line read) and 2 and 8 refused once. The lock sent
snoop lookups back 21 times in ``amo_snoop_lock``, 108 in
``snoop_sc_after_refusal`` and 40 in ``mh_atomics``, and the longest lock
in the ten tests counted was 9 cycles. ``lock_way_flush`` runs the lock
during way flushes, and its longest lock hold-off was 8 cycles.

Where the table names no proof, the 40 cycles rest on reasoning and on the
assertions in simulation. Note these gaps in particular:

* ``snoop_seq_alone`` allows an atomic write up to cycle *c* + 7, which
  covers the one case that the specification puts at exactly 40 cycles (an
  AMO whose line read waits for fill beats and a held merge). The same task
  with the write allowed up to *c* + 8 ends in a counterexample, so the
  sequencer has no cycle to spare there. The tasks with more than one snoop
  assume that no atomic write of the line is reported from *c* + 7 of any
  held snoop of the line. Whenever the lock sends a forced lookup back, the
  RTL reports the write up to cycle *c* + 7 for stacked snoops as for a
  snoop alone (``a_lock_ends_after_refusal``), one cycle more than these
  tasks allow. Lookups and line losses of other held snoops never
  refuse the AMO's word. The line read of another snoop can still refuse
  it in two cycles and keep the write reported up to *c* + 9 (*c* + 10),
  but that read keeps the port busy until the lock ends, so no lookup of
  the locked line meets those cycles. Such runs are outside ``snoop_seq_pair`` and
  ``snoop_seq_bound_induction``, and only ``a_snoop_bound`` and
  ``a_atomic_write_by_limit`` check them. No proof or harness bounds the
  end of the line lock from the spend.
* A victim, flush or atomics line read taken in cycle *c* - 2 can hold the
  port until its rows pass a write under way in its way. For a snoop alone
  the forced lookup then comes in cycle 31 and the last beat in cycle 38.
  No proof models a line read longer than 2 rows.
* The limits that the exception allows (*c* + 6, *c* + 9 and *c* + 4) are
  outside the ``snoop_seq`` limits, so those cases are covered only by
  ``a_snoop_bound`` and the three limit assertions in simulation.
* ``write_bound_prove`` proves the store buffer write limit and a single
  refusal for one snoop at a time. With more snoops, a forced lookup sent
  back once is checked only by ``a_forced_refused_once``.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` whose unit is
listed in ``dv/mutants/enabled_units.txt`` to its own copy of the tree, and
runs the row's test there. The rows are deliberate test bugs and never enter
the product tree. A row is killed when its test fails a check or the
testbench's cycle watchdog fires. A build error, a wall-clock time-out or a
missing result is reported as such and fails the run, as does a survivor
that is not waived. To try the rows of units that are not enabled, you set
``MUTANT_UNITS`` (for example ``make mutants MUTANT_UNITS="sfl_sq sfl_cfg"``).

A row whose test column reads ``eqy`` is proved equivalent instead of being
run. The script applies the row to its copy as usual and runs
``dv/mutants/equivalence/<id>.eqy``, with the product RTL as the gold design
and the copy as the gate. The row counts only when eqy reports PASS, and a
missing eqy or proof file, a failed proof or a time-out
(``MUTANT_PROOF_TIMEOUT``, 1,800 s by default) fails the run.

The rows of ``sfl_sb``, ``sfl_mdp``, ``sfl_dtlb``, ``sfl_agu``, ``sfl_sq``,
``sfl_cfg``, ``sfl_lq``, ``sfl_mshr``, ``sfl_amo`` and ``sfl_dcache`` are
enabled, which is every unit with rows in the table.

.. list-table:: Mutant outcomes (``make mutants``, ``MUTANT_JOBS=2``)
   :header-rows: 1

   * - rows
     - unit
     - test
     - outcome
   * - M001, M003, M004, M032, M033, M034
     - ``sfl_sb``
     - ``sb``
     - killed
   * - M014
     - ``sfl_sb``
     - ``sb``
     - survived, also against ``err_read_unique``, ``err_read_shared``,
       ``err_upgrade`` and ``err_mixed`` (seeds 1 to 5), waived without a
       proof of equivalence (``dv/mutants/waived.txt``)
   * - M005
     - ``sfl_mdp``
     - ``mdp``
     - killed
   * - M017, M042
     - ``sfl_dtlb``
     - ``dtlb``
     - killed
   * - M016
     - ``sfl_agu``
     - ``lsu_split``
     - killed by the cycle watchdog, no op is dispatched
   * - M028
     - ``sfl_cfg``
     - ``cfg_smoke``
     - killed, the register port refuses every access
   * - M029
     - ``sfl_sq``
     - ``lsu_forward_younger``
     - killed in cycle 379 by a byte load that returned 0x92 where the
       reference model gives 0xe3, and the cycle watchdog fired in cycle
       3,505 with a word load that never completed (``lsu_random`` seed 1
       stopped killing the row once the hand-off to the store buffer was
       registered)
   * - M030
     - ``sfl_sq``
     - ``lsu_random``
     - killed, store addresses are never recorded and 5,544 load values are wrong
   * - M006
     - ``sfl_lq``
     - ``lq``
     - killed, a line-lost event names a load off its line (``violation_rob_o``)
   * - M007
     - ``sfl_lq``
     - ``lq``
     - killed, the tail moves on idle dispatch slots (``lq_count_o``)
   * - M008
     - ``sfl_lq``
     - ``lq``
     - killed, the info port returns a wrong payload for entry 0 (``info_o``)
   * - M009
     - ``sfl_lq``
     - ``lq``
     - killed, every live load trains the predictor (``mdp_train``)
   * - M010
     - ``sfl_lq``
     - ``lq``
     - killed, a load woken in its wait cycle is never replayed (replay selection)
   * - M011
     - ``sfl_lq``
     - ``lq``
     - killed, no entry is allocated (``a_count_matches_entries``, and ``info_o`` with assertions off)
   * - M020
     - ``sfl_dcache``
     - ``lsu_random``
     - survived, also against ``lsu_hit_miss`` and ``lsu_macro_conflict``,
       waived without a proof of equivalence (``dv/mutants/waived.txt``)
   * - M021
     - ``sfl_dcache``
     - ``lsu_hit_miss``
     - killed by ``a_merge_mask_partial`` in cycle 9, the first cycle after
       reset
   * - M035
     - ``sfl_dcache``
     - ``amo_load_pressure``
     - killed by the assertion ``a_lock_bound`` of ``sfl_amo``
       (``make mutants MUTANT_UNITS=sfl_dcache``, 87 s). The row survived
       ``lsu_hit_miss``, ``amo_ops``, ``amo_random``, ``amo_lrsc`` and
       ``amo_cbo`` (seed 1).
   * - M023
     - ``sfl_mshr``
     - ``mshr_flush_victim_room``
     - killed by ``a_victim_leaves_cbo_entry`` when the flush
       starts 24 cycles after the first fresh read. The delay has moved
       twice with the timing of the cache and the MSHRs (20, then 40
       cycles), and with each way spread over eight data macros a sweep of
       the even delays from 0 to 100 kills the row only at 4, 24, 46, 54,
       68 and 88 cycles (``+FLUSH_DELAY``), so the test depends on the
       exact timing of the RTL
   * - M024, M027
     - ``sfl_mshr``
     - ``eqy``
     - proved equivalent
   * - M025
     - ``sfl_mshr``
     - ``lsu_random``
     - killed in cycle 10 by the port check that the L1 accepts every
       response after reset
   * - M026
     - ``sfl_mshr``
     - ``lsu_random``
     - killed by the cycle watchdog in cycle 33,461, a WriteBack tracker entry
       is never freed
   * - M031
     - ``sfl_amo``
     - ``amo_snoop_lock``
     - killed in cycle 3,005 by the assertion ``a_locked_line_kept``, a snoop
       took the line of an AMO between its read and its write (it survived
       ``amo_ops``, which sends no snoops)

Row M019 of ``sfl_dcache`` left the table when the load conflict compare
moved to macro groups, and M043 (``sfl_dcache``, the rank mark of the drain
offer, test ``lsu_random``) was drawn in its place with
``scripts/draw_mutants.sh``.
The lines of rows M012, M013 and M015 of ``sfl_sb`` are gone since the drain
was split into ``sfl_sb_drain``, so those rows left the table and M032 to
M034 were drawn in their place.
Row M022 of ``sfl_dcache`` left the table when the dirty bits of the data
cache were removed, because a line is dirty when it is in M. Its line, the
drain setting the dirty bit, is gone, and M035 was drawn in its place.

With the LSU built as a library and compiles through ``ccache``, the rows of
``sfl_sb``, ``sfl_mdp`` and ``sfl_dtlb`` took 5 minutes and those of
``sfl_agu``, ``sfl_sq`` and ``sfl_cfg`` 34 minutes, of which 16 went to the
first bench build (``make mutants MUTANT_JOBS=2`` with ``MUTANT_UNITS``
naming the three units, on an eight-core machine at a load of about 24). The
six rows of ``sfl_lq`` took 24 minutes in a first run and 11 minutes in a
second one after the compiles were cached (``make mutants
MUTANT_UNITS=sfl_lq MUTANT_JOBS=2``, at a load of about 20).
naming the three units, on an eight-core machine at a load of about 24).
The rows of ``sfl_dcache`` and ``sfl_mshr`` took 20 minutes, of which 4 went
to the baseline runs of their three tests. A simulated row took between
123 s and 206 s, and the proofs took 309 s (M024) and 101 s (M027), with
``MUTANT_UNITS`` naming the two units on the same machine at a load of
about 20.

After the dirty bits were removed, the four rows of ``sfl_dcache`` took
10 minutes with ``MUTANT_UNITS=sfl_dcache`` on the same machine, and a row
took between 84 s and 301 s (M020).

The proofs of M024 and M027 hold for the default build. M024 adds a pass to
the loop that encodes the snoop send slot, and that pass ORs in
``slot_t'(SNOOP_MAX)``, which truncates to zero. M027 changes the reset value
of ``install_error_q``, which is read only while ``install_q`` is set, and
every cycle that sets ``install_q`` also loads ``install_error_q``. Its eqy
file leaves the two registers unmatched and merges the install stage into
the partition of ``done_error_q``, so that the induction sees them together.

M023 lets the victim engine evict into the release entries that the flush
engine still needs for its pending lines. It survived ``lsu_random`` and the
way and flush tests (``cfg_way_random``, ``cfg_all_random``,
``dr07_way_disable_dirty``, ``cfg_way_disable_fill``, ``cfg_flush_snoop_all``,
``cfg_reset_mid_flush``, ``dr12_flush_during_upgrade`` and
``cfg_flush_sb_owner``), so ``mshr_flush_victim_room`` was written for it.
The test dirties every line of the cache, with known lines in ways 0 to 3,
then sends loads and stores to 112 fresh lines and disables ways 0 to 3
while their misses evict. The L2 takes 150 cycles to acknowledge each
WriteBack, so the release entries stay nearly full. Every line of ways 0 to 3
must leave the L1 exactly once, with a WriteBack.

M029 widens the forwarding search of the SQ to the entry at the load's own
pointer, which holds the first store younger than the load. Random traffic
seldom issues that store before the load, so ``lsu_forward_younger`` was
written for it. Every load of that test has a younger store to its bytes at
exactly that entry, with the store's address and data issued first.

M014 stops the store buffer from clearing the byte mask of an entry whose
ownership request ended in an error. The entry stays valid for one more
cycle, and a load that reaches E3 in that cycle forwards the dropped stores
instead of waiting for a replay. The interface specification leaves the
value of such a load open, and the reference model marks the line unknown at
the bus error, so no check can see the row, and the waiver stays.

M020 runs the loop that selects the hit word once past the last bank, so it
reads ``rdata_i`` and ``e4_bank_q`` out of range. Verilator reads those bits
as zero, so no simulated test can see the row, and it survived ``lsu_random``
with seeds 1 to 5, ``lsu_hit_miss`` and ``lsu_macro_conflict``. eqy does not
prove it equivalent, because Yosys takes the out-of-range bits as undefined
and ``cache_word`` then differs. A four-state simulation would show the read
as X, but the top-level benches run only in Verilator, so the row is waived.

M021 resets ``merge_valid_q`` to one. The merge stage then holds an empty
byte mask after reset, which ``a_merge_mask_partial`` rejects, because the SB
offers only words with a byte to write and a full word never takes the stage.

M035 offers the word write of the AMO unit without the urgent flag, so a
load on the same macro can make it wait. Only the timing changes, and the
wait ends when the loads leave the macro. ``amo_load_pressure`` keeps loads
on that macro across the op's perform, so the write waits, and
``a_amo_ready_written`` of ``sfl_dcache`` fires in the first round. The test
first loaded the doubleword four words away in the op's own line, which
shared the op's macro until each way was spread over eight macros and then
no longer killed the row.

M036 drops the port share from the hold budget, so every budget runs for 24
cycles whatever the number of other snoops held. No top-level test shows it.
``snoop_share_stack`` on seeds 1 to 3 passes on it: the reserved line is held
until cycle 23 and answered after 31 cycles, against 16 on the product, but
the bound is not reached, because one L1 has only one reservation or line
lock and one partly written store buffer entry, and its after-fill holds end
12 cycles after their fills. Exceeding the bound needs three or four snoops
held at the same time until their budgets end. ``formal_sva_snoop_seq``
drives the sequencer with holds on every snoop as free inputs and checks each
slot's spent budget against the budget rule, and it stops at cycle 145 of
seed 1 on the mutant (``a_slot_matches``), so that bench is the row's test.

M039 and M040 take away the stop of new store buffer entries and the
passage of a write under way through lookups of its set. M040 is caught by
``formal_sva_write``, whose write under way then outlasts its duration.

Known issues and limits
-----------------------

The failing tests above are in the known-failing list with their reasons.

The testbench has these limits:

* In multi-hart runs without byte values, an AMO or SC of a word
  (``.W``) is left out of the value and pair checks, because those checks
  key on whole doublewords. Its effect is checked only through the final
  values of ``mh_atomics``. ``sr4_sc_aq_sb`` marks its lines unknown and
  checks its own outcome instead.
* The walker model answers every request. An access fault from the walker is
  only produced for pages a test lists, and no test lists one.
* The core model keeps one physical address per access. A split access whose
  two pages map to frames that are not adjacent stops the run with an error,
  so the translation tests place page crossings on adjacent frames only, and
  ``xl_sv39_pages`` and ``xl_sv48_pages`` leave them out.
* When both parts of a split access would fault, the specification reports
  the first part's fault, and the translation reference expects it. No test
  gives both parts faults of different causes.
* Single-hart tests other than the reconfiguration, store buffer and
  throughput tests run in the reset mode (RVWMO), and ``dr02_snoop_stage``
  switches to TSO once with the queues empty. The
  litmus tests switch all four harts between RVWMO and TSO between blocks.
  The axiom check derives the coherence order from the trace and the L2's
  view, so it reports only cycles that every order consistent with them
  would contain, and it leaves out the dependency rules of RVWMO.
* Whether a store-buffer entry waited on a ReadShared that ended in an error
  cannot be seen at the ports, so such an error may give a bus error but need
  not. Every error on a ReadUnique, Upgrade, WriteBack or Evict must give
  exactly one.
* The store order checker of the store buffer tests covers stores of one
  hart only.
* The forwarding check finds a forwarded value by comparing it with the
  store's bytes, so a one-byte load whose store wrote the byte the cache
  already held cannot be told apart, and the store buffer drain is not seen,
  so a load forwarded from the store buffer after its store committed passes.
* Way placement is not visible at the ports. It is checked through capacity
  (``cfg_way_capacity``) and through lines that were placed while only one
  way was enabled.
* ``amo_load_pressure`` keeps the op's data macro busy with loads of
  another line that the empty cache fills into the same way, because the
  way of a line cannot be chosen from the ports. A line placed in another
  way would leave the macro free.
* A committed store is checked to reach memory through the final value of each
  byte and through the order of the versions the L2 sees. A store written
  twice with the same bytes at its own place in that order cannot be told
  from one written once.
* The core model retires a load in the cycle after it sees the load's
  writeback, even when an older store completed in the same cycle. The
  interface specification does not say how late a replay may follow the
  store's ``st_done``, so a replay one cycle later would show as a load
  retired with a wrong value.
* An owner that answers SnpToInvalid with I and no data must have a WriteBack
  or Evict of the line in flight. The L2 model waits up to 64 cycles for it.
  In ``test_l2_snoop_invalid_clean_exclusive`` a missing release is an error.
  Elsewhere the model then takes memory as current, and a WriteBack that
  comes later is reported as an error.
* A release that overtakes the line's snoop answer is reported as a protocol
  error, as the interface specification requires.
* The L2 model applies a WriteBack or Evict when it takes it, ahead of an
  Upgrade of the same LSU that it took earlier and has not answered. A
  release that overtakes the LSU's own Upgrade therefore shows as an Upgrade
  answered with data, and the directory and the LSU still agree on the
  owner. ``cbo_upgrade_race`` checks the order of the two requests at the
  port instead. An Upgrade that the LSU sends after its own release of the
  line is an error in every test, because the directory no longer records
  the S copy.
* The L2 model excuses an Upgrade for a line whose S copy a snoop took, until
  the next response of that LSU for the line. An Upgrade chosen after such a
  snoop, which the interface specification does not allow, is therefore not
  caught in that window.
* Whether a snoop lookup was forced, and when the coherence port performed
  it, cannot be seen at the ports. The forced snoop tests sweep the cycle
  of the event they aim at over every offset instead, and rely on
  ``a_forced_refused_once`` and ``a_snoop_bound`` for what happens inside.
* The 40-cycle snoop answer is proved by pdr for a snoop alone only. The
  proofs of two and four snoops assume that an AMO's word write ends by
  cycle *c* + 7 of the budget, which other held snoops can delay beyond,
  and no proof models a line read that waits for a write under way or a
  fill beat. Those cases are checked in simulation only (see Snoop answer
  waits).
* The litmus tests have not been run thousands of times per mode (see Long
  runs). In ``litmus_mp_atomic`` the reader saw the new flag in only one of
  150 iterations, so the window in which MP could relax is reached rarely.
* The builds and runs are timed in "Build and run times" above. They were
  measured while other jobs loaded the machine.
