# Sawfish-LSU

Sawfish-LSU is the load-store unit of one hart of a four-wide out-of-order
RV64 core. It has two load pipes and one store pipe, a 64-entry load queue, a
48-entry store queue, a 16-entry committed store buffer and a 64 KiB 8-way L1
data cache with 12 MSHRs behind a three-channel MESI port to a private L2. It
runs on one 384 MHz clock with one active-low asynchronous reset and is
written in SystemVerilog for the ASAP7 PDK.

```
            dispatch (3)   load issue (2)   store issue, store data
                 |               |                 |
            +----v---------------v-----------------v----+
            |  sfl_agu: dispatch gate, E1 adders, split |<---- replays (LQ, SQ)
            +----+---------------+-----------------+----+
                 |          E2   |                 |
            +----v---------------v-----------------v----+
            |  sfl_dtlb: PMA and PMP (Bare mode)        |<---> walker (idle)
            +----+---------------+-----------------+----+
                 |          E3   |                 |
   +--------+  +-v------+  +-----v------+  +-------v-----+  +---------+
   | sfl_mdp|  | sfl_lq |  | sfl_dcache |  |   sfl_sq    |->|  sfl_sb |
   +--------+  +--------+  | tags, data |  +-------------+  +----+----+
                           | coherence  |<-------------------------+ drain, ownership
   +--------+              +-----+------+
   | sfl_cfg|                    |            +---------+
   +--------+              +-----v------+     | sfl_amo |
                           |  sfl_mshr  |     +---------+
                           +-----+------+
                                 |  request, response, snoop, snoop response
                                 v
                              coherent L2
```

## Features as built

- Dispatch of three micro-ops a cycle against the LQ and SQ limits, two load
  pipes and one store pipe of four stages, and splitting of every access that
  crosses an 8-byte boundary into two parts.
- Load queue of 64 entries with per-part state, replay of up to two loads a
  cycle oldest first, the store-address CAM and the lost-line CAM, both also
  checking loads in flight, and the replay output for TSO and RVWMO.
- Store queue of 48 entries with byte-masked youngest-older forwarding, two
  commits a cycle and fence markers, and a 16-entry store buffer of 64-byte
  entries that combines into its youngest entry, asks for ownership at
  allocation and drains one word a cycle in order.
- 64 KiB 8-way L1 data cache: four data banks of one-port macros per way,
  three tag copies in register files, MESI, dirty and pseudo-LRU state in
  flops, a read-merge-write drain, and a coherence port for snoops, ownership
  checks, evictions and cleans.
- 12 MSHRs with merging, victim selection, a four-entry writeback buffer, a
  16-entry WriteBack and Evict tracker, and snoop sequencing against fills,
  upgrades and releases, on the three-channel MESI port.
- PMA and PMP checks on the physical address, and the configuration registers
  with the apply handshake, drain waits and a way-flush engine.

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
| `make test` | unit and top-level tests listed in dv/tests.mk, one seed each |
| `make test SLOW=1` | the same plus the multi-hart tests on the four-LSU bench, outside CI because that bench takes far longer to build |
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
| 2-load 1-store throughput, random addresses | 90% of peak | 68.9% | `make test` (lsu_throughput) |
| 2-load 1-store throughput, sequential addresses | 90% of peak | 69.9% | `make test` (lsu_throughput) |
| largest snoop response time | 40 cycles | 27 cycles | `make test` (lsu_snoop, which injects snoops) |
| mode switch after the last store drains | 150 cycles | not measured | |
| one fully dirty way disabled | 600 cycles | not measured | |
| setup slack at 384 MHz | no negative slack | not measured (synthesis did not finish) | `make synth` |
| protocol models | no error or deadlock | 4 runs pass | `make model` |

## Known issues

Features not yet built:
- Address translation (Sv39 and Sv48 DTLB, walks, SFENCE.VMA invalidation,
  A/D updates). Every access is treated as satp Bare and the walker ports
  stay idle.
- Atomics (AMO, LR, SC). Such a micro-op waits at the head of the SQ forever,
  so a program with atomics hangs.
- CBO.CLEAN, CBO.FLUSH and CBO.INVAL close a store-buffer epoch but perform
  no line operation. CBO.ZERO works as a 64-byte store of zeros.
- The store-set dependence predictor. No load is held behind a predicted
  store, and store-load violations are caught by replay.
- RVWMO coalescing in the store buffer. The buffer combines and drains as in
  TSO in both modes, which RVWMO allows.
- Coverage, formal proofs, `make pnr` and the gate-level check are not run.
- `.ci/run` takes about 17 minutes on an idle eight-core machine, over the
  ten-minute aim, mostly in the Verilator build of the one-LSU bench.

Failing tests and missed figures (each listed in dv/known_failing.txt):
- Throughput misses the 90% target after two attempts. The best figures are
  68.9% of peak on random and 69.9% on sequential addresses (lsu_throughput).
  The first attempt gave 50.8% and 69.8%, limited by ownership checks that
  the coherence port took only every second cycle. The remaining gap comes
  from load replays, because SB drain writes and their merge reads take a
  data macro ahead of loads.
- lq and lq_depth16: the unit random runs replay LD_WAIT_SQ_DATA loads
  without their data event, and lose order_wait for a predicted dependence
  after a kill reuses the SQ slot. Whether the LQ or the testbench's reading
  of the wake rule is wrong has not been decided.
- On earlier RTL, lsu_random (seed 1) retired loads with wrong values, and
  dr03_snoop_sb_nonhead (seeds 1 and 2) and mh_random stopped making
  progress. An SB entry that took a miss in the cycle its MSHR finished missed
  the fill event, which explains the stops. On the current RTL all of them
  pass on the seeds run (lsu_random 1 to 3, dr03_snoop_sb_nonhead 1 to 5,
  mh_random 1). Seeds beyond those have not been run.

Weaknesses found by reasoning, a model or a helper, not yet covered by a
test:
- A steady writer on another hart could take a line from the store-buffer
  head after every fill, because the hold after a fill protects only merged
  loads (the store-side form of the DR-05 starvation).
- The hold after a fill is timed (12 cycles) rather than tied to the replays
  of the merged loads.
- PMP is checked at 4-byte granularity on the raw pmpaddr values, and for
  CBOs and prefetches only on the 8-byte word at the address. CBOs need write
  permission, while Zicbom allows CLEAN and FLUSH with read permission.
- The one-way flush costs a coherence-port round trip per line and has not
  been measured against the 600-cycle target.
- The multi-hart reference check covers same-word coherence order only, so a
  relaxation of MP in TSO would not be noticed.
- The TSO pipeline model takes up to about 200 s of its 300 s limit on a
  loaded machine, so `make model` can fail on time alone.
- The L2 model injects error responses only on ReadShared, and no test
  covers the bus-error output.
