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
  or all, and PMP (16 entries) and PMA results cached per entry. The walk
  request carries the privilege, SUM, MXR and access type, so the walker
  sets A only for an access that the leaf permits.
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
- 64 KiB 8-way L1 data cache: one-port data macros in four banks, with
  the line of each way split over the banks of two macro groups, so that
  two random loads in one way need the same macro one time in eight. It
  has three tag copies in register files, MESI and pseudo-LRU state in
  flops, and a coherence port with a separate read stage for snoops,
  ownership checks, evictions, way flushes and atomics.
- 12 MSHRs with merging, victim selection, a four-entry writeback buffer, a
  16-entry WriteBack and Evict tracker, snoop sequencing against fills,
  upgrades and releases, a hold after each fill for the loads, store buffer
  entry or atomic that waited on it, and error handling for every L2 request
  type. Every snoop has one 24-cycle hold budget from its presentation,
  shared by all holds and shortened by 6 cycles for each other snoop held,
  after which its lookup is forced past every hold but a word write under
  way. From the cycle before a budget ends until the cache answers that
  snoop's lookup, no new store buffer entry starts in any set, and the
  response channel is held off from a register, never between the two beats of a response, so
  no fill beat reaches a write under way or a forced line read. The channel
  is held off in the same way while an AMO, LR or SC holds its line, so
  only beats accepted before that hold-off takes effect can delay the op's
  line read and word write. The op's word goes through lookups and line
  losses in its set, and only the two rows of one line read can refuse it,
  so the lock ends within 12 cycles. The partly
  written store buffer entry takes its data macros ahead of loads,
  coherence reads and lookups of its set, so a write under way ends within
  5 cycles of its first word. Until a forced lookup is served the
  coherence port serves only snoops whose budgets are spent, and a forced
  lookup sent back waits for the write to end, so it is sent back at most
  once. Snoops are looked up and answered oldest first, and the worked
  worst case is an answer in cycle 40, when fill beats accepted just before
  the budget's hold-off and a merge held by them delay the line read of an
  AMO or SC taken at the end of a budget, and 38 otherwise. The hold-off of
  the line lock does not shorten this case, because those beats are
  accepted by the cycle in which the lock starts.
- RV64A AMOs, LR and SC at the SQ head, the LR holding its line from its
  read until its reservation takes over, with a 64-cycle reservation window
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
| `make test` | unit and top-level tests listed in dv/tests.mk, the random ones on five seeds, including the multi-LSU tests (multi-hart, litmus, DR-01, SR-4) |
| `make elab` | Yosys (read_slang) on the default and smallest builds, failing on latches, loops, undriven or multiply driven nets |
| `make coverage` | line, branch and cover-point coverage of rtl/ over the seed-1 tests of the one-LSU bench, reusing the runs of `make test`, failing below 90% or on an unlisted cover point miss |
| `make formal` | SymbiYosys proofs of the FIFO, the round-robin arbiter, the LQ age order and replay pick, the configuration apply (also with the way mask changing), the SQ to store buffer hand-off, atomics ownership, the bit picks, the snoop sequencer answer bound and response hold-off, the data cache writes under way, and the store buffer drain cover |
| `make mutants` | the deliberate test bugs of dv/mutants/mutants.tsv for the units listed in dv/mutants/enabled_units.txt |
| `make litmus` | the litmus tests with 2,500 iterations per form and mode, in 10 shards that `make -j` runs side by side, and their summed outcome table in build/tests/litmus_outcomes.txt (outside CI) |
| `make model` | the Rumur protocol models (outside CI) |
| `make synth` | synthesis and timing of the default build, or of one unit with `SYNTH_TOP=<unit>` (outside CI) |
| `make pnr` | layout of one unit with `PNR_TOP=<unit>` and optionally `PNR_BUILD=<list>`, failing on an unrouted net, a router DRC violation or negative setup or hold slack at WC or BC (outside CI) |
| `make gate` | gate-level checks of one unit's netlist at its layout build (`GATE_TOP`, `sfl_cfg` by default, and `GATE_BUILD`): reset from X in Icarus (`make gate-reset`) and the unit's top-level test in Verilator (`make gate-test`) (outside CI) |
| `make programs` | rebuilds the RV64 programs and their traces (outside CI) |

The top-level tests share one testbench build. It holds four RTL and four
behavioral LSUs, and each test clocks only those it needs (`+HARTS=<n>`,
`+IDEAL`), so the testbench classes are compiled once. The LSU itself is
compiled once per parameter set as a Verilator library, and a bench with
other LSU parameters (dv/tests/lsu_min) links the same testbench objects with
its own library. The library at the default parameters carries the coverage
points, so every one-LSU and four-LSU test writes its own coverage data and
`make coverage` merges the runs of `make test`. The testbench reaches the
library through a shell with the port list of rtl/top/sfl_lsu.sv, which
dv/tests/model/shell.awk generates into the build folder. A mutant row with
a top-level test verilates only its own LSU library and relinks the compiled
testbench of the main build with it. Every C++ compile goes through ccache
when it is installed. Use `make -j N` to bound all jobs.
The builds in rtl/builds cover LQ 16 and 64, SQ 12 and 48, MSHR 4 and 12,
4, 5, 6, 7 and 8 ways, and the smallest build (LQ 16, SQ 12, MSHR 4, 4
ways). The tests ways_fill_readback and lsu_random run at 5, 6 and 7 ways
in `make test`. Three
more exist for layout only, because these units are too large to route
here at their supported sizes: sb4 has a 4-entry store buffer, dtlb16 a
16-entry DTLB and lq8 an 8-entry LQ. CI lints them, and the random tests
lsu_sb4_random, lsu_dtlb16_random and lsu_lq8_random run at those sizes
with `SLOW=1`.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Rumur
(Debian package rumur) for `make model`, the OpenROAD flow scripts for
`make synth` and `make pnr`, and Icarus Verilog 13 for `make gate-reset`.
The requirements name Spike for the reference runs of RV64 programs. Spike is not served by any package registry reachable here, so the
programs run on qemu-riscv64 from Debian's qemu-user, whose CPU log the trace
converter reads (doc/programs.rst).

## Measured results

The `make test` figures below are those of the CI run of tree cdd5903,
whose RTL is that of this release, unless a row names another run.

| figure | target | measured | make target |
|---|---|---|---|
| load-to-use, L1 and DTLB hit | 4 cycles | 4 cycles | `make test` (lsu_hit_miss) |
| load-to-use, forwarded from the SQ | 5 cycles | 4 cycles | `make test` (lsu_forward) |
| 2-load 1-store throughput, warm cache, random, RVWMO / TSO | 90% of peak | 96.3% / 95.7% | `make test` (lsu_throughput) |
| 2-load 1-store throughput, warm cache, sequential, RVWMO / TSO | 90% of peak | 97.0% / 97.5% | `make test` (lsu_throughput) |
| 2-load 1-store throughput, every line in way 0 of an empty cache, random / sequential | 90% of peak | 90.9% / 98.1% | `make test` (lsu_throughput_way0) |
| 2-load 1-store throughput, load lines in way 0 and store lines in way 1 of an empty cache, random, RVWMO / TSO | 90% of peak | 92.0% / 92.1% | `make test` (lsu_throughput_way0) |
| largest snoop response time in a passing test, counted from presentation to the accepted last transfer | 40 cycles | 39 cycles (snoop_sc_read_fill on every seed; 38 in snoop_stack_random_mh, mh_atomics and lrsc_progress_mh; 27 in mh_random and 27 or 28 on its seeds 2 to 5) | `make test` |
| largest snoop response with the holds stacked on one line, one LSU / four LSUs | 40 cycles | 37 / 33 cycles | `make test` (snoop_bound_stack, snoop_bound_stack_mh) |
| largest snoop response with every hold stacked at random on three lines of four LSUs, ten seeds | 40 cycles | 38 cycles on every seed, over 1,817 to 2,046 snoops each | `make test` (snoop_stack_random_mh) |
| SC failure rate of four-hart LR/SC increment loops on one line that the harts also store to | none set | 8 of 168 (4.8%), every loop finished, count exact | `make test` (lrsc_progress_mh) |
| largest snoop response in the hold budget review cases: SC lookup swept past a reservation refusal / three store buffer lines held / forced lookup beside an eviction in its set, three seeds each | 40 cycles | 38 / 25 / 19 cycles | `make test` (snoop_sc_after_refusal, snoop_three_sb_lines, snoop_forced_set_eviction) |
| largest snoop response with a store buffer entry of five to eight partial words started around the end of the snoop's budget, both modes, three seeds | 40 cycles | 21 cycles on every seed, over 820 snoops each | `make test` (snoop_late_partial_entry) |
| largest snoop response during a way flush | 40 cycles | 25 cycles | `make test` (cfg_flush_snoop_all) |
| largest snoop response with fill bursts of up to 24 beats, coherence reads and ownership checks aimed at the sets of partly written store buffer entries, four LSUs, five seeds | 40 cycles | 31 cycles (31, 28, 28, 28 and 30 by seed), 6,275 to 7,632 cycles of response hold-off per run | `make test` (snoop_fill_storm_mh) |
| largest snoop response in the hold-off review cases: next entry in the way of a forced line read / snoop accepted in the cycle before a budget ends, beside a fill / four-snoop stream on four LSUs, three seeds each | 40 cycles | 31 / 24 / 27 cycles | `make test` (snoop_next_entry_way, snoop_late_accept_fill, snoop_holdoff_stream_mh) |
| largest snoop response with an SC line read beside a fill beat written into its way in the cycle the budget ends, one way enabled, three seeds | 40 cycles | 39 cycles on every seed (38 with the beat a cycle earlier or later, or with no fill) | `make test` (snoop_sc_read_fill) |
| largest snoop response in the sweep aimed at the worst case of the specification (AMO line read behind fill beats and a held merge), both modes, seed 1 / 1,008 rounds | 40 cycles | 34 cycles under RVWMO and 31 under TSO over 48 rounds / 35 cycles in each mode over 1,008 rounds, no answer over 40 (tree 0849565); the 40-cycle case was not reached (dv/known_failing.txt) | `make test` (snoop_worst_answer, snoop_worst_answer_wide with SLOW=1) |
| largest wait of an L2 response held off by the L1, four-snoop stream on four LSUs | 93 cycles (the specification's L2 rule) | 65 cycles | `make test` (snoop_holdoff_stream_mh) |
| longest response hold-off of one AMO or SC line lock, with snoops of other lines of its set, fills and evictions around the lock, both modes, seeds 1 to 3 | 12 cycles (the specification's Line lock) | 8 cycles on each seed (lock_set_snoops, 292 rounds a seed; lock_set_pressure, 196 rounds a seed, seeds 2 and 3 run outside CI) | `make test` (lock_set_snoops, lock_set_pressure) |
| mode switch after the last committed store drains, RVWMO to TSO / TSO to RVWMO | 150 cycles | at most 26 / 34 cycles after the last older store committed, its drain included | `make test` (cfg_mode_switch_time) |
| one fully dirty way disabled, L2 at 30 cycles | 600 cycles | 432 cycles | `make test` (dr07_way_disable_dirty) |
| replays of one random program, predictor on / off | none set | 143 / 232 | `make test` (mdp_replay_count) |
| line / branch coverage of rtl/, and the bound cover points | 90% / 90%, every point hit or listed | 98.6% / 98.7% after exclusions (tree 5f52021); the group mapping of 5 to 7 ways in the data module and the accept port is among the misses, because the coverage library is built at 8 ways; 2 points listed as misses with their reasons | `make coverage` |
| formal proofs | all proved | 38 of 38 tasks pass (tree 5f52021): unbounded proofs of the FIFO, arbiter, picks, LQ age and replay, configuration apply, SQ hand-off, atomics ownership, the snoop sequencer's slot match and order invariants, its answer bound with one, two and four snoops (four by k-induction of length 8, 605 s), its response hold-off rule and the data cache's writes under way (one snoop, two store buffer entries, two lines of one set, in ways that share no macro group and, in the partner tasks, in ways that share theirs); bounded proofs of the store buffer drain (2 entries, 12 steps), cache line ownership (4 ways, two lines, 10 steps) and the apply with the way mask changing (16 steps); cover checks | `make formal` |
| setup slack at 384 MHz, slow / fast corner, full size | no negative slack | -165.6 ps / +964.9 ps, 161 of 88,223 endpoints fail at WC, all from the store buffer's drain offer, 924,128 cells (tree 9c64905, before the MSHR allocation and store buffer offer changes of this release); earlier: -65.3 ps (tree bbac5c7), +41.6 ps (tree 065b464), -277.1 ps (tree 11c9f94), -995 ps and -1,934 ps | `make synth` |
| layout of `sfl_cfg`, `sfl_amo` and `sfl_agu`, default build, `rst_ni` timed: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | every net routed, no DRC violation; `sfl_cfg` +1,257.5 / +18.6 ps at WC and +1,557.9 / +21.6 ps at BC; `sfl_amo` +499.6 / +14.0 ps and +834.7 / +20.2 ps; `sfl_agu` +307.0 / +8.3 ps and +706.9 / +9.7 ps (tree b532c9a, whose RTL of these units is that of this release) | `make pnr PNR_TOP=<unit>` |
| layout of `sfl_mdp`, default build, `rst_ni` timed: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | every one of 28,879 nets routed, no DRC violation, +82.1 / +14.2 ps at WC and +567.2 / +16.9 ps at BC, 28,650 cells and 3 macros (tree b532c9a, whose MDP RTL is that of this release); before `rst_ni` was timed, tree bbac5c7 gave +74.3 / +16.7 ps and +575.3 / +17.7 ps | `make pnr PNR_TOP=sfl_mdp` |
| layout of `sfl_dtlb` at 16 entries, `rst_ni` timed: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | every one of 49,643 nets routed, no DRC violation, +28.8 / +10.3 ps at WC and +964.6 / +12.5 ps at BC, 47,878 cells (tree 7937649, whose DTLB RTL is that of this release, with the walk ID release picked between the pipes of one cycle); before it, tree 07fa8e8 gave +39.4 / +6.8 ps and +960.5 / +6.5 ps | `make pnr PNR_TOP=sfl_dtlb PNR_BUILD=dtlb16` |
| layout of `sfl_lq` at 8 entries, `rst_ni` timed: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | every one of 37,690 nets routed, no DRC violation, +200.6 / +23.6 ps at WC and +666.4 / +20.1 ps at BC, 36,647 cells (tree 0849565, whose LQ RTL is that of this release); before `rst_ni` was timed, tree e962201 gave +187.0 / +15.1 ps and +674.5 / +16.2 ps | `make pnr PNR_TOP=sfl_lq PNR_BUILD=lq8` |
| layout of `sfl_sb` at 4 entries, `rst_ni` timed: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | every one of 39,534 nets routed, no DRC violation, +222.7 / +27.6 ps at WC and +968.8 / +25.9 ps at BC, 39,342 cells (tree 0849565, whose store buffer RTL is that of this release); before `rst_ni` was timed, tree 6f496b2 gave +210.4 / +31.4 ps and +997.4 / +20.5 ps | `make pnr PNR_TOP=sfl_sb PNR_BUILD=sb4` |
| layout of `sfl_mshr` at 4 entries, `rst_ni` timed: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | every one of 57,730 nets routed, no DRC violation, +101.4 / +32.9 ps at WC and +598.9 / +22.6 ps at BC, 56,704 cells (tree bf69f63, whose MSHR RTL is that of this release, with the release hold and busy way mends); before them and before `rst_ni` was timed, tree 1d5c5d6 gave +114.4 / +36.8 ps and +621.6 / +24.6 ps | `make pnr PNR_TOP=sfl_mshr PNR_BUILD=mshr4` |
| layout of `sfl_sq` at 12 entries, `rst_ni` timed: unrouted nets, router DRC violations, setup / hold slack at WC and BC | none, none, no negative slack | every one of 42,862 nets routed, no DRC violation, +61.7 / +20.1 ps at WC and +596.3 / +18.7 ps at BC, 42,221 cells (tree b532c9a, whose SQ RTL is that of this release); before `rst_ni` was timed, tree d145031 gave +54.4 / +22.0 ps and +594.1 / +20.6 ps | `make pnr PNR_TOP=sfl_sq PNR_BUILD=sq12` |
| gate-level reset from X, a netlist of every laid-out unit at its layout build | every control output known | known in all 32 cycles after reset for `sfl_cfg`, `sfl_amo`, `sfl_agu`, `sfl_dtlb` (dtlb16), `sfl_lq` (lq8), `sfl_sb` (sb4), `sfl_sq` (sq12) and `sfl_mshr` (mshr4), and every prediction as expected in 650 cycles of lookups and training for `sfl_mdp`, on `make synth` netlists whose source record matches this release (trees 278fe67, 0cc119d, edec340 and 5cafb56) | `make gate-reset GATE_TOP=<unit>` |
| gate-level top-level test, the same netlists | passes | cfg_smoke (`sfl_cfg`), amo_ops (`sfl_amo`), lsu_split (`sfl_agu`), mdp_pair_trains (`sfl_mdp`), xl_sv39_pages (`sfl_dtlb` at dtlb16), lsu_random (`sfl_lq` at lq8 and `sfl_sb` at sb4), lsu_forward (`sfl_sq` at sq12) and lsu_hit_miss (`sfl_mshr` at mshr4) pass on seed 1 (doc/implementation.rst) | `make gate-test GATE_TOP=<unit>` |
| CI run time, `.ci/run` with all six stages | 30 minutes on eight cores, 75 on two | 1,243 s (21 minutes) on eight cores, 7,567 s of processor time (tree 5f52021), in a fresh clone with an empty HOME: every stage passed, with 387 tests passed and 1 known failure, 38 of 38 proofs, and 31 mutants killed, 2 proved equivalent and 2 waived of 35. The commits after that tree change documents only. 5,960 s on two cores (tree 6c43859, an earlier release); the two-core time of this tree was not measured | `.ci/run` |
| protocol models | no error or deadlock, each within five minutes | 5 runs pass, 66,600 to 3,964,155 states, 2 to 124 s each and 386 s for the target, on a machine shared with layouts (tree 0849565); the pipeline runs keep one snoop outstanding, the two store buffer runs have no atomic ops, and the atomics run checks the line lock and its response hold-off with a store buffer of one entry (doc/protocol_model.rst) | `make model` |
| litmus tests, forbidden outcomes | none | none seen in 2,500 iterations per form and mode of MP, SB, LB, IRIW, 2+2W and CoRR, plain, fenced and atomic, in RVWMO and TSO, all 120 shards passed, 6,702 s on a machine shared with layouts (tree 0849565; doc/verification.rst) | `make litmus` |

## Known issues

Failing tests and missed figures (tests in dv/known_failing.txt, proofs in
dv/formal/known_failing.txt):
- Full-size timing misses WC by -165.6 ps on tree 9c64905 (161 endpoints
  in the MSHRs, the store buffer and the cache, every one from the store
  buffer's `ctrl_q` through the drain offer and the cache's accept). The
  store buffer offer of this release is built from registers and is
  322.5 ps shorter in its unit run, but the whole design has not been
  synthesized with it.
- The cache at 4 ways has no passing layout after four attempts (`make pnr
  PNR_TOP=sfl_dcache PNR_BUILD=ways4`, doc/implementation.rst). The first
  failed in the floorplan and the second, on tree 9c64905, ended global
  routing with -143.2 ps of setup slack at WC. The third, on tree d14180c
  before this release's cache changes, ended global routing at -60.0 ps
  (port paths from `drain_i` and `e3_i` to `amo_wr_ready_o` and
  `drain_accept_o`). On the release RTL (tree 75c1ede) the fourth closed
  setup after clock tree synthesis and ended global routing at -1.9 ps at
  WC, on a data macro input, with hold met. Its detailed routing was
  stopped by the kernel when its memory rose from 9.6 GB at 10% of the
  first iteration to the machine's 24 GB, so no signoff figure exists.
- The lock tests measure the lock from the response hold-off at the L2
  port. When a first fill beat is accepted in the lock's first cycle the
  hold-off starts one cycle late, so a 13-cycle lock would show as 12 and
  only a_lock_bound would catch it. No test reaches the specification's
  12-cycle lock with a held merge (lock_longest reaches the 11-cycle case),
  and lock_way_flush passes on the tree before the flush stopped
  overlapping its lookups during a lock, so that mend rests on reasoning
  and on a_no_overlap_in_lock.
- `.ci/run` takes 99 minutes on two cores against the aim of 75 (below,
  an earlier tree). On eight cores it took 21 minutes and 7,567 s of
  processor time (tree 5f52021), against 7,748 s on tree a29ba2b and
  8,883 s on tree cdd5903. The two-core time of this tree was not
  measured.
- The 40-cycle snoop answer is proved only under the sequencer harness's
  limits on the waits around it (doc/verification.rst, Snoop answer waits).
  For a snoop alone those limits match the specification, and the
  specification's 40-cycle case of an AMO read behind fill beats and a
  held merge leaves no cycle to spare (the harness with one more cycle ends
  in a counterexample). With two or four snoops held, the proofs assume
  that no atomic write of the line is reported from cycle *c* + 7 of any
  held snoop of it, while the RTL reports it up to *c* + 7 whenever the
  line lock sends a forced lookup back, and a line read of another held
  snoop can keep it to *c* + 9 (*c* + 10) while that read keeps the port
  busy. No proof bounds the end of the line lock from the spend, and none
  models a victim, flush or atomics line read that waits for a store
  buffer write in its way. These limits are checked in every simulation by
  a_snoop_bound and the probe assertions a_store_write_by_limit,
  a_atomic_write_by_limit, a_fill_wait_by_limit,
  a_atomic_word_refused_twice and a_lock_ends_after_refusal, not by a
  proof.

Not built or not run:
- Timing at full size was last measured on tree 9c64905, with the cache's
  shorter accept, the drain lead rule and the line lock hold-off. It misses
  WC by -165.6 ps on 161 endpoints, all from the store buffer's `ctrl_q`,
  whose drain offer leaves the store buffer at 1,754 ps, through the
  cache's accept (2,257 ps) into the MSHRs' install register, the drain's
  `retry_rank_q` and the cache's line state. BC has +964.9 ps (924,128
  cells, `make synth`). Since then the MSHR allocation changed and the
  store buffer builds its offer from registers, and the whole design has
  not been synthesized with them (doc/implementation.rst). At 16 entries
  the store buffer's offer takes 943.3 ps instead of 1,265.8 ps in its unit
  run, and its accept half 686.7 ps instead of 629.6 ps, which leaves the
  cache 263.0 ps more of the cycle (`make synth SYNTH_TOP=sfl_sb`, tree
  065bb30). `sfl_mshr` at 4 MSHRs (tree 422d684, the RTL of this release)
  meets both corners with +255.7 ps at WC and +671.8 ps at BC (53,554
  cells), and the AMO's answer has +363.2 ps (`make synth SYNTH_TOP=sfl_mshr
  SYNTH_BUILD=mshr4`).
  `sfl_dcache` at 4 ways (tree 75c1ede, the RTL of this release) meets
  both corners with +378.4 ps at WC and +728.4 ps at BC (64,067 cells and
  31 macros), with every port timed against its 781 ps budget. The load
  yield takes the read way last, and the accept ports are built from the
  raw offers in a module of their own, so the worst port paths from
  `e3_i`, `drain_i` and `amo_wr_i` to the accept ports have +446.8 ps or
  more (`make synth SYNTH_TOP=sfl_dcache SYNTH_BUILD=ways4`). Tree d14180c
  had +182.4 ps, with +307.3 ps from `e3_i` and +182.4 ps from `drain_i`.
- The worst-case snoop answer of the specification (cycle 37 when a store
  buffer entry sends the forced lookup back, 38 when an AMO or SC does, and
  40 when fill beats and a held merge in the op's way also delay the AMO or
  SC line read) is worked out by hand from the RTL's timing.
  snoop_sc_read_fill produces the 39-cycle case of a fill beat alone. The
  sweeps snoop_worst_answer (seed 1 in CI) and snoop_worst_answer_wide
  (1,008 rounds, SLOW=1) aim at the 40-cycle case. With four data macros
  per way both reached 39 cycles in both modes, never more, and the latest
  AMO that took its line ahead of the snoop did so about one cycle earlier
  than the 40-cycle case needs. With each way spread over eight macros
  (tree 0849565) snoop_worst_answer reaches 34 cycles under RVWMO and 31
  under TSO over its 48 rounds, and snoop_worst_answer_wide 35 cycles in
  each mode over 1,008 rounds. In every round of either sweep with an AMO
  behind a partial entry, the snoop took the line before the AMO. The wide sweep took 587 s beside layouts and now has a
  limit of 1,800 s, because a first run stopped at the default 600 s.
  Both sweeps are
  listed in dv/known_failing.txt, because they were written to fail when
  the case is not reached, and whether the RTL can reach it is not known. The bound is
  checked in every test by a_snoop_bound, a_forced_refused_once,
  a_write_under_way_ends, a_no_fill_after_spent and a_fill_wait_ends, and
  by the proofs above as far as they reach.
- Since `rst_ni` is timed like a data input, every unit that has passed a
  layout has been laid out again and passes (`make pnr`): the
  configuration controller, the atomics unit and the AGU (tree b532c9a),
  the MSHRs at 4 entries (tree bf69f63), the dependence predictor and the
  SQ at 12 entries (tree b532c9a), the LQ at 8 entries and the store buffer
  at 4 entries (tree 0849565) and the DTLB at 16 entries (tree 7937649),
  each tree with the unit RTL of this release. Detailed routing takes 9 to
  15 GB per unit, so four of them were routed one at a time from their
  global routing results (doc/implementation.rst). The SQ
  needed the large units' global routing setting, which holds back 70% of
  M2 and 60% of M3. Its first layout on tree 6ecc112, without it, was stopped in detailed
  routing after 96 minutes with 2,264 violations, two thirds of them on M2.
  The first layout of `sfl_mdp` (tree 862ac12, before that setting) was
  stopped in detailed routing with 1,760 violations left, and its second,
  with the setting, passed in 31 minutes. The first layout of the MSHRs at 4
  entries (tree 6889f9f) was stopped before detailed routing with -90.3 ps
  of setup slack at WC on the port paths to `amo_miss_rsp_o`, and the second
  passed after the allocation change (see doc/implementation.rst). The
  cache at 4 ways has not passed (above). The
  store buffer, the DTLB and the LQ can be laid out only at sizes that no
  supported build uses (the sb4, dtlb16 and lq8 lists, 37,370, 45,381 and
  35,337 cells in their unit runs with +769.6, +251.1 and +455.2 ps of setup
  slack at WC). The layout writes no GDS, so only the router's DRC count is
  checked, and one flop's clock latency stands in for every neighbouring
  block.
- The gate-level checks run on unit netlists only, because the whole LSU's
  netlist is too large to simulate here. The reset check holds the valid
  and request inputs idle and drives X only on the data inputs, but for
  `sfl_mdp`, whose bench drives lookups and training. Each bench of `make
  gate-test` takes 15 to 25 minutes to build, and the top-level tests ran
  on seed 1 only. No gate-level check
  has been run for `sfl_dcache`, which has no passing layout. `make gate`
  takes a layout netlist only after a layout run that writes its source
  record, and the record leaves out the flow settings in syn/.
- Formal: the store buffer proof that every committed byte is written
  exactly once and in order runs at 2 entries and 12 steps, so the
  high-water level is never reached. The cache ownership proof is bounded at
  10 steps with two lines of one set, no loads and an idle flush engine; an
  atomic write, a lookup of a written line and a take right after a write
  need about 14 steps and are checked only in formal_sva. formal_sva and
  formal_sva_sb_loss_at_accept had failed since the write under way took
  priority, because their cache ownership harness broke the store
  buffer's drain rules, not because of the cache. It left a partly written
  entry without its remaining words (a_write_under_way_ends), and its
  random busy line did not name that entry, so a forced snoop took the
  line in the cycle in which a word of it was written (a_open_line_kept,
  a_drain_not_coherence_line and the harness's a_no_write_at_take). The
  harness and the proof's environment now keep to those rules, and both
  tests and cache_own_prove pass. The harness writes fewer atomic words
  (53 in its seed-1 run), because the store buffer must be empty while an
  atomic op holds its line. The SQ hand-off
  proof still takes about 1,100 s of processor time. The configuration
  apply proof with the way mask changing is bounded at 16 steps, which no
  flushing apply reaches. The RTL's own assertions are not part of any
  proof, because read_slang defines SYNTHESIS and the assertion macros then
  expand to nothing.
- Protocol models: every pipeline run keeps one snoop outstanding, so a
  snoop waiting behind another (PIPE-3) and the hold budget with its force
  flag are not model-checked. No run has both the store buffer of two
  entries and atomic ops, because that form stopped at the five-minute
  limit. The line lock and its response hold-off are model-checked, but not
  the short lock of a read that misses, the after-fill hold of an atomic
  op's own fill, a merge write that waits for fill beats, or the word
  refusals of WR-1. The rule that the L1 never holds off the channel between
  the two beats of a response is built into the model rather than checked,
  and the response wait bound (93 cycles) and the reset of HB-18 are not
  model-checked. On tree 0849565 the l2_messages_2x2 and atomics runs took
  68 and 124 s beside layouts on seven of the eight cores. Confined to
  three cores of a loaded machine (tree 04fd5ee) they took up to 238 and
  223 s, close to their limit.
- Litmus: `make -j2 litmus` ran in full (2,500 iterations per form and
  mode, 120 shards) on tree 0849565 and every shard passed with no
  forbidden outcome. It took 6,702 s beside layouts on seven of the eight
  cores, with its shards stopped for part of that time while the protocol
  models and the snoop sweeps ran. Plain MP relaxes under RVWMO (420 of
  2,500 runs), which RVWMO allows. MP never relaxed under TSO or with
  fences or AMOs under RVWMO, which is how the requirement that MP never
  relaxes is read here. Plain SB relaxes under both modes, which both
  models allow, and never relaxed with a fence or AMOs. Plain LB never
  relaxed, although RVWMO allows it, so that outcome of the axiom check is
  not exercised by the LSU.
- Cover points: two are listed as misses in dv/coverage/cover_misses.txt
  with their reasons. The first corner case with all four events in one
  cycle cannot occur under the specification, because an SC performs only
  with the store buffer empty and no younger store is committed before its
  result. A snoop between the two beats of a fill needs an L2 that sends the
  fill before the answer of an earlier snoop to the line, which the L2 model
  does not do.
- Mutants: the rows of every unit run in CI. M024 and M027 (sfl_mshr) are
  proved equivalent with eqy, and two rows are waived without a proof. M014
  (sfl_sb) survives because a load in the one cycle after a store drop can
  forward the dropped bytes, which the specification allows. M020
  (sfl_dcache) survives because two-state simulation reads the out-of-range
  bits it selects as zero, and there is no four-state run of the RTL.
  `make mutants` counts any failing run of the catching test as a kill,
  not only the testbench's checks and cycle watchdog.
- Coverage counts Verilator's line blocks and branches only, with no
  expression or toggle coverage, over the seed-1 tests of the one-LSU bench
  at the default parameters. The four-LSU tests, the seed cases and the
  throughput runs are built without coverage points and add nothing to it.
- `.ci/run` misses its two-core aim. On two cores of this machine
  (`taskset -c 4,5`, with other jobs on the other six) it took 5,960 s,
  about 99 minutes against the aim of 75, and 11,656 s of processor time
  (tree 6c43859). The stages took: lint 476 s, test 5,906 s (323 tests,
  3,533 s of them in the runs and the rest in the builds), elaboration
  112 s, proofs 1,642 s, coverage 119 s and mutants 3,401 s. The largest
  parts left are the builds of the LSU library (once with coverage points,
  once without and once at the smallest sizes), the four-LSU tests, and
  the ten mutant rows with a top-level test, each of which verilates and
  compiles the whole LSU again (about 230 s of processor time), because
  Verilator flattens the LSU into one class and the compiler cache finds
  little to reuse. The run on eight cores was not timed. The stages run
  under one make with a job slot per core, so the SQ hand-off proof runs
  beside the tests. A mutant row builds its LSU library without coverage
  points and at -O0 and stops at its first error line, a unit bench row
  takes the unchanged objects from the compiler cache, and the tests whose
  coverage is not read run on a library without coverage points.
- `make mutants` with a build folder outside the tree (for example
  `BUILD=/tmp/mutants`) ends in a build error on the top-level rows when
  the bench is relinked (seen on M028). The in-tree build folder that CI
  uses works. The cause was not traced.
- The proofs have wall-clock limits. On a machine loaded past its cores
  they can end in a time-out that a lightly loaded machine would not see.
  In a run of tree 29d851c on four cores shared with about four times their
  load, the SQ hand-off proof reached its 1,800 s limit after abc had spent
  103 s in it, and the two snoop bound proofs reached their 600 s limits, so
  `make formal` failed there with 28 of 31 tasks passing. Lint took 468 s and
  elaboration 114 s of processor time in that run, which did not finish
  before the tree was handed over.
- The program replay never snoops the line of a live LR or reservation,
  because a replayed trace cannot retry a failed SC, so the LR/SC line of
  atomic_lrsc sees almost no snoops (2 to 4 per seed).
- The translation apply point is tested at the top level only at drained
  points, where every older op has retired (xl_apply_point).
- lq_snoop_older_result sweeps a snoop around an older load's result in
  both modes, but on the tree before the fix it did not reach the retired
  load either, so it guards the fix without having shown the fault. The
  fault needs an older AMO, LR or SC, and only the LQ's assertion
  a_replay_unretired checks that case in every test.
Weaknesses found by reasoning or by reading the code, not covered by a test:
- When xl_walk_id_takeover finds a fault, its sweep of the ROB indices
  goes on after the error and grew to about 11 GB of memory in the runs
  that showed the fault. Run it under a memory limit when the DTLB changes.
- CBO.CLEAN invalidates a dirty line after writing it back, because the L2
  port has no write-back-and-keep request, and CBO.INVAL writes dirty data
  back.
- A D update that has been presented completes even if an interrupt then
  kills its store. A permitted access that merged into a walk whose leaf
  check failed for another access walks again.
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
- The store buffer's high-water rule now counts an entry for one cycle
  after it finishes. No test observes when a load loses its macro to the
  drain.
- A load killed in E4 still sends its miss, so it may allocate an MSHR and
  open an after-fill hold for requesters that no longer wait. When MSHRs
  are short, loads lose allocation to the store buffer's ownership miss.
- Nothing bounds the wait of an AMO's miss for an MSHR under a steady
  stream of load misses to other lines. The AMO is granted only when the
  free MSHRs outnumber the other new lines of its cycle, granted or not, so
  a prefetch refused for lack of room also counts against it.
- A filled way with waiting requesters is kept out of victim selection for
  12 cycles, which ends the alternation of two lines of one set with one
  way enabled (design review row MS-2). No assertion checks that the store
  buffer or the atomics unit writes the line within those 12 cycles, and a
  drain held longer (for example by a snoop stream) lets the way go again.
- An L2 that accepted snoop responses only after its own held-off response
  went through would deadlock against the response hold-off. The L2 rules
  of the interface specification now forbid it, and the L2 model stalls the
  snoop response channel independently of its responses, but no test
  checks that a snoop's line read may wait on the snoop response channel.
- The L2 model checks that the response hold-off never comes too early or
  lasts too long, but it never requires one, and it takes "waits for its
  lookup or line read" as "has no response presented yet", so a hold-off
  in the cycles between the line read and the response passes unchecked.
- An unsent D update is dropped when a part of its owner executes again,
  translated, on the same page, ASID and mode, and does not need D. An
  owner that leaves its queue without such an execution (for example after
  a change of privilege or ASID that no kill covers) leaves its walk ID
  reserved under its ROB index, and a D update can then be presented when
  `rob_head_i` names that index again. A drop of every unsent D update whose
  owner is older than `rob_head_i` would close this, but the DTLB unit bench
  names a younger op on `rob_head_i` while an older one waits for its D
  update, so that rule was left out.
- The L2 model's reset of one hart clears the busy flag of that hart's own
  transactions while snoops that they sent to other L1s stay open, so a
  later request can send a second snoop of the line to one L1 or be served
  before the older snoop's response. Only single-hart tests reset in
  mid-traffic, so no test reaches it.
- The L2 model applies a release when it takes it, so the two-owner outcome
  of a line operation that releases a line under Upgrade does not show in
  its directory. cbo_upgrade_race catches that fault by the order of the two
  requests at the port.
- The L2 model excuses an Upgrade for a line whose S copy a snoop took, until
  the next response of that LSU for the line, so an Upgrade chosen after such
  a snoop is not caught in that window.
- write_under_way_merge does not count the rounds that reach its case, a
  later rank of a drain offer starting a write under way behind a partial
  word of rank 0. The offer and its ranks are not seen at the ports, so the
  test relies on the data cache's own assertion.
- With forwarding disabled, the cfg tests cannot tell a forwarded byte from
  a cache read when the uncommitted store's value equals a value that memory
  and the committed stores gave the byte while the load executed.
- The write under way proof offers every remaining word in every cycle and
  does not model the repeated offer that drops later entries' words for a
  cycle after a clash. Only reasoning shows that this stays within the
  bound. Under RVWMO a later rank with a partial word waits for rank 0 to go
  whole even in another way, where no macro is shared.
- Multi-hart runs without byte values check `.W` AMOs and SCs only through
  the final values of mh_atomics.
- Under TSO, when snoops keep taking lines from waiting entries, the store
  buffer drains about four entries per L2 round trip. The specification
  does not bound that drain.
- While a snoop nears the end of its budget, no store buffer entry starts
  in any set. An L2 that keeps four snoops outstanding and presents a new
  one as each slot frees keeps this stop up in nearly every cycle, because
  with three other snoops held a budget nears its end from cycle 3. Entries
  that have not started then wait for a gap in the snoop stream. An entry
  starts in the first cycle in which no held snoop is near its budget end,
  so the L1 itself does not hang, but nothing bounds how long the L2 keeps
  the stream up. The L2 rule that pauses snoops after a response has
  waited 40 cycles applies only while a response to this L1 is held off,
  which an entry that already owns its line does not need. No test
  measures the wait.
- With plain loads, a snoop in the cycle of an older load's E4 result still
  names the younger load on the replay output. That load has not retired,
  so it costs one replay, which the specification allows.
