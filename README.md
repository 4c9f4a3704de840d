# Sawfish-LSU

Sawfish-LSU is the load-store unit of one hart of a four-wide out-of-order
RV64 core. It has two load pipes and one store pipe, a 64-entry load queue, a
48-entry store queue, a 16-entry committed store buffer and a 64 KiB 8-way L1
data cache with 12 MSHRs behind a three-channel MESI port to a private L2. It
translates through a 48-entry DTLB with PMP and PMA checks, performs RV64A
atomics and the Zicbom, Zicboz and Zicbop operations, predicts store-load
dependences with store sets, and switches between RVWMO and TSO at run time.
It runs on one 384 MHz clock with one active-low asynchronous reset and is
written in SystemVerilog for the ASAP7 PDK.

```
            dispatch (3)   load issue (2)   store issue, store data
                 |               |                 |
   +--------+  +-v---------------v-----------------v----+
   | sfl_mdp|->|  sfl_agu: dispatch gate, E1 adders, split |<---- replays (LQ, SQ)
   +--------+  +----+---------------+-----------------+----+
                    |          E2   |                 |
               +----v---------------v-----------------v----+
               |  sfl_dtlb: 48 entries, PMP, PMA, 4 walks  |<---> page-table walker
               +----+---------------+-----------------+----+
                    |          E3   |                 |
               +----v---+  +--------v---+  +----------v--+  +---------+
               | sfl_lq |  | sfl_dcache |  |   sfl_sq    |->|  sfl_sb |
               +--------+  | tags, data |  +------+------+  +----+----+
                           | coherence  |<--------|--------------+ drain, ownership, CBOs
   +--------+              +-----+------+  +------v------+
   | sfl_cfg|  way flush --------^         |   sfl_amo   | AMO, LR/SC, CBO, prefetch
   +--------+              +-----v------+  +-------------+
                           |  sfl_mshr  |
                           +-----+------+
                                 |  request, response, snoop, snoop response
                                 v
                              coherent L2
```

## Features as built

- Dispatch of three micro-ops a cycle against the LQ and SQ limits, two load
  pipes and one store pipe of four stages, and splitting of every access that
  crosses an 8-byte boundary into two parts.
- Sv39 and Sv48 translation in a 48-entry DTLB searched by all three pipes in
  E2, with 4 KiB to 512 GiB pages, ASID and global entries, four outstanding
  walks with merging, A updates on every walk and D updates only at the ROB
  head, SFENCE.VMA by address (matched at the leaf's page size), ASID, both
  or all, and PMP (16 entries) and PMA results cached per entry.
- Load queue of 64 entries with per-part state, replay of up to two loads a
  cycle oldest first, the store-address CAM and the lost-line CAM (both also
  checking loads in flight), load ordering per mode, and the replay output.
- Store queue of 48 entries with byte-masked youngest-older forwarding, two
  commits a cycle, fence markers and the head hand-off of atomics.
- Store buffer of sixteen 64-byte entries. Under TSO it drains in order and
  combines only into the youngest entry. Under RVWMO it coalesces into any
  entry of the current epoch and drains the oldest epoch out of order, owned
  entries first. It drains up to four words a cycle into data macros that no
  load reads in that cycle.
- 64 KiB 8-way L1 data cache: four data banks of one-port macros per way,
  three tag copies in register files, MESI, dirty and pseudo-LRU state in
  flops, and a coherence port with a separate read stage for snoops,
  ownership checks, evictions, way flushes and atomics.
- 12 MSHRs with merging, victim selection, a four-entry writeback buffer, a
  16-entry WriteBack and Evict tracker, snoop sequencing against fills,
  upgrades and releases, and error handling for every L2 request type.
- RV64A AMOs, LR and SC at the SQ head with a 64-cycle reservation window,
  CBO.CLEAN, CBO.FLUSH and CBO.INVAL as line operations, CBO.ZERO as a
  64-byte store, and PREFETCH.R and PREFETCH.W.
- Store-set predictor with a 1,024-entry SSIT in three register-file copies,
  a 64-entry LFST, training on violations, clearing every 65,536 cycles and a
  disable bit.
- Configuration registers with the apply handshake at one point in program
  order, drain waits per field, and a pipelined way-flush engine that keeps
  several lines in flight.

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, handshakes, registers, reset and the outcome wherever requests meet |
| doc/microarchitecture.rst | units, pipeline stages and the contracts between units |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| doc/protocol_model.rst | the Rumur models of the L1-L2 protocol and the rules they settled |
| doc/verification.rst, doc/verification_units.rst | top-level and unit test plans with status |
| doc/programs.rst | RV64 test programs and their memory traces |
| doc/implementation.rst | synthesis flow, constraints and results |
| include/sfl_lsu_regs.h | C register header for the configuration registers |

## Building and testing

The test command, which CI runs, is:

```
make lint test elab mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on every build in rtl/builds and on each unit |
| `make test` | unit and top-level tests listed in dv/tests.mk, the random ones on five seeds |
| `make test SLOW=1` | the same plus the tests on the four-LSU bench (multi-hart, litmus, DR-01, SR-4), outside CI because that bench takes about half an hour to build |
| `make litmus` | the litmus tests with 2,500 iterations per form and mode (outside CI) |
| `make elab` | Yosys (read_slang) on the default and smallest builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | the deliberate test bugs of dv/mutants/mutants.tsv for the units listed in dv/mutants/enabled_units.txt |
| `make model` | the Rumur protocol models (outside CI) |
| `make synth` | synthesis and timing of the default build (outside CI) |
| `make programs` | rebuilds the RV64 programs and their traces (outside CI) |

The builds in rtl/builds cover LQ 16 and 64, SQ 12 and 48, MSHR 4 and 12,
4 and 8 ways, and the smallest build (LQ 16, SQ 12, MSHR 4, 4 ways).

Tools: Verilator 5.052, slang, Yosys with read_slang, Rumur (Debian package
rumur) for `make model`, and the OpenROAD flow scripts for `make synth`. The
requirements name Spike for the reference runs of RV64 programs. Spike is not
served by any package registry reachable here, so the programs run on
qemu-riscv64 from Debian's qemu-user, whose CPU log the trace converter reads
(doc/programs.rst).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| load-to-use, L1 and DTLB hit | 4 cycles | 4 cycles | `make test` (lsu_hit_miss) |
| load-to-use, forwarded from the SQ | 5 cycles | 4 cycles | `make test` (lsu_forward) |
| 2-load 1-store throughput, warm cache, random, RVWMO / TSO | 90% of peak | 95.6% / 95.3% | `make test` (lsu_throughput) |
| 2-load 1-store throughput, warm cache, sequential, RVWMO / TSO | 90% of peak | 98.1% / 98.1% | `make test` (lsu_throughput) |
| throughput with every line in way 0, sequential / random (stress case) | 90% of peak | 96.3% / 83.0% (random reported only) | `make test` (lsu_throughput_way0) |
| largest snoop response time | 40 cycles | 29 cycles | `make test` (lsu_snoop_seed2) |
| largest snoop response during a way flush | 40 cycles | 17 cycles | `make test` (cfg_flush_snoop_all) |
| mode switch after the last committed store drains, RVWMO to TSO / TSO to RVWMO | 150 cycles | at most 16 / 11 cycles | `make test` (cfg_mode_switch_time) |
| one fully dirty way disabled, L2 at 30 cycles | 600 cycles | 432 cycles | `make test` (dr07_way_disable_dirty) |
| replays of one random program, predictor on / off | none set | 144 / 227 | `make test` (mdp_replay_count) |
| setup slack at 384 MHz, slow corner | no negative slack | -1,761 ps (store-buffer drain selection), design before the last store-buffer changes | `make synth` |
| protocol models | no error or deadlock | 4 runs pass (not rerun in the latest change) | `make model` |

The way-0 stress case places every line in way 0 of an empty cache, so the
loads use 4 of the 32 data macros. Its random loss is mostly two loads that
need the same macro (5,072 of 6,963 lost load slots in the slot probe).

## Known issues

Failing tests and missed figures (each listed in dv/known_failing.txt):
- amo_random: the core model kills a committed LR at the head, which the
  interface forbids, and the SQ assertion a_alloc_at_tail then fires. This
  is a fault of the testbench.
- replay_atomic_lrsc: an SC fails 4 cycles after its LR set the
  reservation, so the replayed values differ from the log. The cause was not
  found.
- amo_lrsc: an SC after the reservation window fails because a snoop took
  its line one cycle before the snoop's response appeared, and the testbench
  counts the reservation as lost only at the response. The specification
  does not order the two, so it must settle this.
- A TSO to RVWMO switch under store traffic and snoops is not acknowledged
  within 3,000 cycles (sb_epoch_mode_change).
- The program replay of list_walk trips the MSHR snoop-bound assertion under
  snoop injection (replay_list_walk).
- The behavioral LSU of the testbench lets SB relax across FENCE W,R and
  returns an AMO result before its SQ slot commits (tb_ideal_litmus_sb,
  tb_ideal_litmus_sb_atomic, tb_ideal_litmus_iriw_atomic). These are faults
  of the testbench's reference LSU, not of the RTL.
- The tests on the four-LSU bench run only with SLOW=1. Of them, the plain
  and fenced litmus tests, mh_random and dr05_reader_writer were run on the
  RTL during development. dr01_mode_switch_mp, sb_tso_order_mh,
  dr05_sb_head_writer, sr4_sc_aq_sb and the atomic litmus forms were not run
  on the RTL (they pass on the behavioral four-LSU bench).

Not built or not run:
- Timing misses at the slow corner on the first attempt: worst setup slack
  -1,761 ps in the store buffer's drain selection, with the cache, the LQ,
  the DTLB and the MSHRs also failing (doc/implementation.rst). The
  synthesis took 104 minutes against the aim of about an hour.
- The snoop hold after a fill covers merged loads for a fixed 12 cycles. The
  hold for a waiting store-buffer entry (the store-side form of DR-05) is
  specified but not built.
- Coverage, formal proofs, `make pnr` and the gate-level check are not run.
- `.ci/run` took 758 s on an eight-core machine (lint 74 s, test 253 s, elab
  about 270 s, mutants 161 s), over the ten-minute aim. Its time on a
  two-core machine has not been measured.
- The four-LSU bench is not in CI. Verilator cannot build the LSU once as a
  hierarchical block in a `--timing` bench, and the bench takes about half an
  hour to build with two jobs.
- Mutants: the rows of sfl_sb, sfl_mdp and sfl_dtlb run in CI. Two sfl_sb
  rows (M013, M014) survive the sb bench and are waived without a proof of
  equivalence (dv/mutants/waived.txt). The rows of sfl_agu, sfl_sq,
  sfl_dcache, sfl_mshr, sfl_cfg and sfl_amo are drawn but not run, because
  each needs a build of the one-LSU bench, and sfl_lq's rows were not run
  because its unit bench takes too long to build in CI.
- rtl/sq/sfl_sq.sv still has its own one-hot helpers; sfl_sb, sfl_sb_fwd and
  sfl_sq_fwd use the shared ones in rtl/common.

Weaknesses found by reasoning or by reading the code, not covered by a test:
- On a tree with an earlier testbench, amo_cbo seed 1 saw a load after a
  CBO of its line return zeros instead of the stored data (VA 0x9cc00208,
  line written back 4090, load written back 4135). The test passes on the
  merged design, and the cause was not found. This is a possible data
  corruption.
- CBO.CLEAN invalidates a dirty line after writing it back, because the L2
  port has no write-back-and-keep request, and CBO.INVAL writes dirty data
  back. CBO.CLEAN, FLUSH and INVAL are checked as stores in the DTLB, while
  Zicbom also allows them with read permission.
- The fit of the reservation's 8-cycle snoop hold, the 12-cycle line lock
  and the after-fill hold in the 24-cycle snoop budget is argued, not proven.
- Any kill clears the reservation, so frequent kills can make an LR/SC loop
  fail repeatedly.
- A D update that has been presented completes even if its store is then
  killed by an interrupt, and the walk request carries no privilege for the
  walker's A/D check.
- A load held behind a split store is released when the store's first part
  has an address, and can replay if it overlaps the second part. A violation
  found while a training is in progress does not train.
- Under TSO a store no longer combines into an entry once that entry is
  offered to the drain, and a slot freed out of order is reused only when
  the head passes it.
- A CBO eviction and the victim engine can both take the last free
  writeback-buffer slot in the same cycle.
- The multi-hart reference check does not enter AMO writes, so AMO values are
  checked in single-hart runs only.
- The random aliases of dtlb_smoke can fall 1 to 3 bytes below its first
  mapped page, where the specified page fault is taken but the test expects
  none. Seed 1 passes on the merged design; seeds 1 and 3 failed this way on
  an earlier testbench.
