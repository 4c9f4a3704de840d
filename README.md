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
            |  sfl_dtlb: translation, PMA, PMP          |<---> walker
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

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, handshakes, registers, reset and the outcome wherever requests meet |
| doc/microarchitecture.rst | units, pipeline stages and the contracts between units |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| doc/protocol_model.rst | the Rumur models of the L1-L2 protocol |
| doc/verification.rst | test plan and status |
| include/sfl_lsu_regs.h | C register header for the configuration registers |

## Building and testing

The test command, which CI runs, is:

```
make lint test elab mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on every build in rtl/builds and on each unit |
| `make test` | unit and top-level tests listed in dv/tests.mk |
| `make elab` | Yosys (read_slang) on the default and smallest builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | the deliberate test bugs of dv/mutants/mutants.tsv for the units listed in dv/mutants/enabled_units.txt |
| `make model` | the Rumur protocol models (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, Rumur (Debian package
rumur, for `make model` only).

## Features as built

To be completed when units land.

## Measured results

No figure has been measured yet.

## Known issues

To be completed when units land.
