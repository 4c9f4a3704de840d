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
  commits a cycle, fence markers and the head hand-off of atomics. The store
  buffer write and the atomics head are presented from a registered copy of
  the head entry.
- Store buffer of sixteen 64-byte entries. It takes each committed store
  into a staging register behind a registered ready, where loads already
  forward from it, and places it in the next cycle. Under TSO it drains in
  order, combines only into the youngest entry, and lets the four oldest
  entries ask again for lines that snoops took, so that their ownership
  requests overlap. Under RVWMO it coalesces into any
  entry of the current epoch and drains the oldest epoch out of order, owned
  entries first. It drains up to four words a cycle into data macros that no
  load reads in that cycle, from an offer chosen a cycle ahead and presented
  from registers.
- 64 KiB 8-way L1 data cache: four data banks of one-port macros per way,
  three tag copies in register files, MESI and pseudo-LRU state in
  flops, and a coherence port with a separate read stage for snoops,
  ownership checks, evictions, way flushes and atomics.
- 12 MSHRs with merging, victim selection, a four-entry writeback buffer, a
  16-entry WriteBack and Evict tracker, snoop sequencing against fills,
  upgrades and releases, a hold after each fill for the loads, store buffer
  entry or atomic that waited on it, and error handling for every L2 request
  type.
- RV64A AMOs, LR and SC at the SQ head with a 64-cycle reservation window
  that a kill of younger ops or a way flush does not break, CBO.CLEAN,
  CBO.FLUSH and CBO.INVAL as line operations with the Zicbom permission
  rules, CBO.ZERO as a 64-byte store, and PREFETCH.R and PREFETCH.W.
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
| doc/implementation.rst | synthesis, layout and gate-level checks, with their results |
| include/sfl_lsu_regs.h | C register header for the configuration registers |

## Building and testing

The test command, which CI runs, is:

```
make lint test elab coverage formal mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on every build in rtl/builds and on each unit |
| `make test` | unit and top-level tests listed in dv/tests.mk, the random ones on five seeds, including the four-LSU tests (multi-hart, litmus, DR-01, SR-4) |
| `make elab` | Yosys (read_slang) on the default and smallest builds, failing on latches, loops, undriven or multiply driven nets |
| `make coverage` | line, branch and cover-point coverage of rtl/ over 112 top-level tests on the one-LSU bench, reusing the runs of `make test`, failing below 90% |
| `make formal` | SymbiYosys proofs of the FIFO, the round-robin arbiter, the LQ age order and replay pick, the configuration apply, the SQ to store buffer hand-off and the bit picks |
| `make mutants` | the deliberate test bugs of dv/mutants/mutants.tsv for the units listed in dv/mutants/enabled_units.txt |
| `make litmus` | the litmus tests with 2,500 iterations per form and mode (outside CI) |
| `make model` | the Rumur protocol models (outside CI) |
| `make synth` | synthesis and timing of the default build, or of one unit with `SYNTH_TOP=<unit>` (outside CI) |
| `make pnr` | layout of one unit with `PNR_TOP=<unit>` and optionally `PNR_BUILD=<list>`, failing on an unrouted net, a router DRC violation or negative setup or hold slack at WC or BC (outside CI) |
| `make gate` | gate-level checks of the `sfl_cfg` netlist: reset from X in Icarus (`make gate-reset`) and cfg_smoke in Verilator (`make gate-test`) (outside CI) |
| `make programs` | rebuilds the RV64 programs and their traces (outside CI) |

The top-level benches compile the LSU once per parameter set as a Verilator
library, which the one-LSU and four-LSU benches share. The library at the
default parameters carries the coverage points, so every test on those two
benches writes its own coverage data and `make coverage` merges the runs of
`make test`. The benches reach the library through a shell with the port
list of rtl/top/sfl_lsu.sv, which dv/tests/model/shell.awk generates into the
build folder. A mutant run verilates only its own LSU library and relinks the
compiled bench of the main build with it. Every C++ compile goes through
ccache when it is installed. Use `make -j N` to bound all jobs.
The builds in rtl/builds cover LQ 16 and 64, SQ 12 and 48, MSHR 4 and 12,
4 and 8 ways, and the smallest build (LQ 16, SQ 12, MSHR 4, 4 ways).

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Rumur
(Debian package rumur) for `make model`, the OpenROAD flow scripts for
`make synth` and `make pnr`, and Icarus Verilog 13 for `make gate-reset`.
The requirements name Spike for the reference runs of RV64 programs. Spike is not served by any package registry reachable here, so the
programs run on qemu-riscv64 from Debian's qemu-user, whose CPU log the trace
converter reads (doc/programs.rst).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| load-to-use, L1 and DTLB hit | 4 cycles | 4 cycles | `make test` (lsu_hit_miss) |
| load-to-use, forwarded from the SQ | 5 cycles | 4 cycles | `make test` (lsu_forward) |
| 2-load 1-store throughput, warm cache, random, RVWMO / TSO | 90% of peak | 95.1% / 95.4% | `make test` (lsu_throughput) |
| 2-load 1-store throughput, warm cache, sequential, RVWMO / TSO | 90% of peak | 98.1% / 98.1% | `make test` (lsu_throughput) |
| throughput with every line in way 0, sequential / random | none, stress case | 88.6% / 81.6% | `make test` (lsu_throughput_way0) |
| largest snoop response time in a passing test | 40 cycles | 36 cycles (mh_atomics, four harts, and snoop_bound_stack seed 2) | `make test` |
| largest snoop response with the holds stacked on one line, one LSU / four LSUs | 40 cycles | 34 / 34 cycles | `make test` (snoop_bound_stack, snoop_bound_stack_mh) |
| largest snoop response during a way flush | 40 cycles | 17 cycles | `make test` (cfg_flush_snoop_all) |
| mode switch after the last committed store drains, RVWMO to TSO / TSO to RVWMO | 150 cycles | at most 14 / 22 cycles | `make test` (cfg_mode_switch_time) |
| one fully dirty way disabled, L2 at 30 cycles | 600 cycles | 432 cycles | `make test` (dr07_way_disable_dirty) |
| replays of one random program, predictor on / off | none set | 129 / 191 | `make test` (mdp_replay_count) |
| line / branch coverage of rtl/ | 90% / 90% | 99.0% / 98.8% after exclusions | `make coverage` |
| formal proofs | all proved | 15 unbounded proofs and 5 cover checks pass | `make formal` |
| setup slack at 384 MHz, slow corner | no negative slack | -995 ps at full size before the registered SQ hand-off (every failing path starts at the SQ head); -817 ps on the reduced build after it; -1,934 ps before the earlier fixes | `make synth`, `make synth SYNTH_BUILD=min` |
| layout of `sfl_cfg`, default build: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | 0 of 1,621, 0, +1,360 / +18.5 ps at WC and +1,608 / +14.8 ps at BC (1,575 cells, 39 min, tree 600281b, ports timed from the clock source); timed again with the flop-referenced port delays of 4c48892: +1,233 / +81.0 ps at WC and +1,548 / +28.4 ps at BC | `make pnr PNR_TOP=sfl_cfg` |
| gate-level reset from X, `sfl_cfg` netlist | every control output known | known in all 32 cycles after reset (tree f7c05ca) | `make gate-reset` |
| gate-level top-level test, `sfl_cfg` netlist | passes | cfg_smoke passes on seed 1 (tree f7c05ca) | `make gate-test` |
| protocol models | no error or deadlock | 4 runs pass (not rerun in the latest change) | `make model` |

The way-0 stress case places every line in way 0 of an empty cache, so the
loads and the drain share 4 of the 32 data macros. It has no target, because
the throughput target applies to traffic spread over the warm cache, and the
test reports both figures without a pass line. Its random loss is mostly two
loads that need the same macro. Its sequential loss comes from the drain,
which after a refused word presents only the refused words and leaves a cycle
empty after a second refusal.

## Known issues

Failing tests and missed figures (each listed in dv/known_failing.txt):
Not built or not run:
- Timing misses at the slow corner. The full-size run of the tree before the
  registered SQ hand-off gave -995 ps, with every failing unit's worst path
  starting at the SQ head. After the hand-off was registered, the reduced
  build (LQ 16, SQ 12, MSHR 4, 4 ways) gives -817 ps and no failing path
  starts in the SQ. The worst paths now run from `kill_i` through the MSHR
  allocation answer into the store buffer's combining match, and from the
  drain's `all_taken_q` register to its urgency register
  (doc/implementation.rst). The full-size design was not synthesized after
  the hand-off change.
- The worst-case snoop answer of the specification (cycle 38) is worked out
  by hand and checked in simulation only, by a_snoop_bound and by
  a_forced_refused_once, which holds that a forced lookup is sent back at
  most once. There is no formal proof of the bound.
- Only the configuration controller has been laid out to the end (`make
  pnr`), and that run timed the ports from the clock source, before the port
  delays took the flop reference. The AGU's second attempt had not finished
  routing, and the other units are not laid out. The store buffer (about
  160,000 cells in its unit run) and the DTLB (about 78,000) have no build
  list that shrinks them, because their sizes are package constants. In
  their unit runs the cache at 4 ways (-495 ps) and the DTLB (-42 ps) miss
  setup at their ports, and the MSHRs at 4 entries keep only +3.5 ps.
- The gate-level checks run on the `sfl_cfg` netlist only, because the
  whole LSU's netlist is too large to simulate here.
- Mutants: the rows of every unit run in CI. M024 and M027 (sfl_mshr) are
  proved equivalent with eqy, and two rows are waived without a proof. M014
  (sfl_sb) survives because a load in the one cycle after a store drop can
  forward the dropped bytes, which the specification allows. M020
  (sfl_dcache) survives because two-state simulation reads the out-of-range
  bits it selects as zero, and there is no four-state run of the RTL.
- Coverage counts Verilator's line blocks and branches only, with no
  expression or toggle coverage, over the one-LSU bench. The cover points
  that need internal state (the DR-02 and SR-2 windows, a snoop in each
  stage, four walks outstanding) are not built.
- The SQ to store buffer proof runs at 4 entries with aligned doubleword
  stores only and takes about seven minutes, and the configuration proof
  keeps every way enabled.
- `.ci/run` is not shown to meet its time aims. It was run once on two
  cores (`taskset -c 0,1 bash .ci/run`, where nproc gives 2) on the tree
  before the coverage write fix, where every test of the one-LSU and
  four-LSU benches crashed on exit, because the generated main wrote the
  coverage data after the library wrapper had deleted the LSU model. On that
  run lint took 293 s (300 s of processor time) and test 3,421 s (6,008 s).
  Elaboration took 212 s (99 s) and the proofs 1,169 s (748 s) beside them.
  Coverage and mutants failed within minutes, so their time was not
  measured, and neither was the eight-core time. The run took 3,892 s in all
  and 7,410 s of processor time, without any mutant row. About 3,700 s of
  the test stage went to builds, mostly the five top-level benches (about
  600 s each), each of
  which compiles the testbench classes again because NUM_HARTS and IDEAL are
  parameters of the testbench top, and the test runs took about 2,400 s
  summed over the tests. The SQ hand-off proof takes most of the proof
  time.
- `make mutants` counts any failing run of the catching test as a kill,
  not only the testbench's checks and cycle watchdog, so a bench that
  refuses its library before the first cycle would count as a kill.
- The program replay never snoops the line of a live LR or reservation,
  because a replayed trace cannot retry a failed SC, so the LR/SC line of
  atomic_lrsc sees almost no snoops (2 to 4 per seed).
- The translation apply point is tested at the top level only at drained
  points, where every older op has retired (xl_apply_point).
Weaknesses found by reasoning or by reading the code, not covered by a test:
- CBO.CLEAN invalidates a dirty line after writing it back, because the L2
  port has no write-back-and-keep request, and CBO.INVAL writes dirty data
  back.
- The walk request carries no privilege, SUM or MXR, so the walker sets A
  even when the access then takes a page fault on the leaf's permissions. A
  D update that has been presented completes even if an interrupt then kills
  its store.
- The core must present a change of satp, privilege, SUM, MXR or PMP no
  earlier than the E2 cycle of the last older part and before the E2 cycle
  of the first younger part, because the DTLB registers these settings. Only
  the dtlb unit bench checks that cycle exactly.
- A load held behind a split store is released when the store's first part
  has an address, and can replay if it overlaps the second part. A violation
  found while a training is in progress does not train.
- Under TSO a store no longer joins an entry once the drain has started it,
  and a slot freed out of order is reused only when the head passes it.
  Under TSO a repeated drain offer fills free banks only with the rest of its
  first entry.
- The coherence port follows the store buffer entries of two held snoop
  lines. A forced snoop on a third such line can be sent back by each entry
  of its line that begins to write before its repeated lookup.
- The hold budget charges 4 cycles for each other snoop held, which covers
  one pass of each through the coherence port. An older forced snoop that
  is sent back by a word write under way takes a second pass that the
  charge does not cover.
- A fill of a snoop's line that the L2 sends after the snoop delays the
  snoop's lookup until the fill is installed, outside the hold budget.
- The L2 model's answer check counts from presentation to the first beat
  presented, not to the accepted last transfer as the specification counts,
  so the two figures can differ by a cycle for an answer with data.
- Multi-hart runs without byte values check `.W` AMOs and SCs only through
  the final values of mh_atomics.
- Under TSO, when snoops keep taking lines from waiting entries, the store
  buffer drains about four entries per L2 round trip. The specification
  does not bound that drain.
- A snoop in the same cycle as an older same-line load's result can flag a
  younger performed load that the core then retires, and the LSU would keep
  naming the retired load. No test reaches that cycle.
