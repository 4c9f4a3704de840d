Implementation
==============

Sawfish-LSU is implemented with the OpenROAD flow scripts on the ASAP7 PDK at
one core clock of 384 MHz (2.604 ns). The flow reads the same build lists as
simulation, so the synthesized design is the one that is linted and tested.
The flow configuration is ``syn/config.mk`` and the timing constraints are
``syn/constraints.sdc``.

Running synthesis
-----------------

You need Yosys with ``read_slang``, OpenROAD, and the flow scripts in
``FLOW_HOME`` (``/opt/orfs/flow`` unless you set it). Run:

.. code-block:: sh

   make synth

This synthesizes the default build (``rtl/builds/default.f``) at full size.
``SYNTH_BUILD=min`` selects another list from ``rtl/builds``, and
``SYNTH_TOP=sfl_sb`` (or any other unit) synthesizes one unit alone from the
same list and constraints, which takes minutes instead of the full run's
hour and a half. A unit run times the unit's own ports against the block's
port delays, so only its paths between flops compare with the full run. The target is
not part of CI. It deletes and refills ``$(BUILD)/synth`` on every run, and
it fails when the flow fails, when a report is missing or cannot be parsed,
or when any path at either corner has negative setup slack.

.. list-table:: Steps of ``make synth``
   :header-rows: 1

   * - step
     - tool
     - output
   * - read the build list, map to ASAP7 cells and macros
     - the flow's ``synth`` step (Yosys with slang, ABC)
     - ``results/asap7/<top>/base/1_synth.odb`` and ``1_2_yosys.v``
   * - time both corners
     - OpenSTA in OpenROAD, ``syn/timing.tcl``
     - ``timing/setup_wc.rpt``, ``setup_bc.rpt``, ``hold_*.rpt``,
       ``endpoints_*.rpt``, ``timing_summary.txt``, ``cells.txt``
   * - worst slack per unit
     - ``scripts/timing_by_unit.sh``
     - ``timing/units_wc.txt``, ``units_bc.txt``

To see the worst paths of each unit after a run, you can call the script on
either corner:

.. code-block:: sh

   scripts/timing_by_unit.sh build/synth/timing/endpoints_wc.rpt

A path is counted in the unit of its endpoint, or of its startpoint when it
ends at an output port. A unit is the first
level of the instance path (``u_lq``, ``u_sq``, ``u_dcache``).

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses SystemVerilog packages, packed structs and enums, which
       slang reads in full.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - ABC runs once, in the flow's timing-driven mapping step, and not also
       in the generic ``synth`` pass.
   * - ``VERILOG_FILES``
     - the black-box stubs in ``rtl/common/macros/synth_stubs``
     - The build list comes through ``SYNTH_SLANG_ARGS``. The simulation
       models of the macros are never read.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram_256x64``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
     - The RAM wrappers map every array over 4,096 bits to these macros.
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Synthesis maps at the slow corner, and timing covers the slow
       (0.63 V, 100 C) and fast (0.77 V, 25 C) corners.
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders keep the Kogge-Stone mapping.
   * - ``--unroll-limit``
     - 65,536
     - The 64-entry age and CAM matrices unroll 4,096 times, past the slang
       default of 4,000.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - ports
     - constraint
     - reason
   * - ``clk_i``
     - clock ``clk``, 2,604 ps
     - the core clock
   * - every input except ``clk_i`` (``rst_ni`` included)
     - maximum 781 ps (30%), minimum 26 ps (1%)
     - The core and the L2 keep 30% of the cycle on their side of a port.
       The minimum is below the fastest flop clock-to-output at the fast
       corner (about 34 ps). The release of ``rst_ni`` comes from a flop of
       the core's reset synchronizer, so it is constrained like a data input
       and the recovery and removal checks of every flop with an
       asynchronous reset are timed at both corners.
   * - every output
     - maximum 781 ps (30%), minimum -26 ps (-1%)
     - The receiver keeps 30% of the cycle. The minimum covers its hold time
       and the clock skew between the blocks.
   * - every input and output
     - delays taken from the clock at one flop of the block
       (``-reference_pin``)
     - After clock tree synthesis a port sees the same insertion delay as
       the block's flops, as the neighbouring flops do. Before it the
       reference adds nothing.

Before placement the clock is ideal and there are no wire parasitics. The
reset is then one unbuffered net that the timer drives from an ideal port,
so its recovery and removal checks see no tree delay until placement
buffers the net. Hold slack is reported but is not a pass criterion until
the clock tree exists.

Results
-------

The figures below come from one run of ``make synth`` on the default build,
with the flow's hierarchical mode, on the complete design with translation,
atomics and the predictor, before the timing fixes of the same release.
Synthesis took 119 minutes on an eight-core machine that other jobs were
loading, against the aim of about an hour.

.. list-table:: Results of ``make synth``, default build
   :header-rows: 1

   * - result
     - value
   * - cells
     - 871,375 standard cells and 62 macros (32 ``fakeram_256x64``,
       27 ``fakeregfile_64x64``, 3 ``fakeregfile_128x64``)
   * - worst setup slack, WC
     - -1,934 ps, 31,218 of 86,853 endpoints violate
   * - worst setup slack, BC
     - +411 ps
   * - worst hold slack, WC and BC
     - +7.1 ps and +1.1 ps, before clock tree synthesis

.. list-table:: Cells, flops and slack by unit (``make synth``)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - setup slack, WC
     - worst path, WC
   * - ``u_lq``
     - 300,557
     - 25,078
     - -613 ps
     - SB control to an LQ entry's wait register
   * - ``u_sq``
     - 170,823
     - 17,677
     - -1,233 ps
     - SB control to the SQ data event
   * - ``u_sb``
     - 124,062
     - 10,859
     - -1,934 ps
     - SB head pointer through the drain selection to the count
   * - ``u_dcache``
     - 98,306
     - 7,082
     - -1,424 ps
     - SB head pointer to the drain tracking register
   * - ``u_dtlb``
     - 75,207
     - 7,658
     - -678 ps
     - ``xlate_cfg_i`` to the walk request
   * - ``u_mshr``
     - 65,866
     - 7,697
     - -203 ps
     - SB control to the MSHR table
   * - ``u_mdp``
     - 26,142
     - 2,244
     - +1,045 ps
     - training register to the SSIT write data
   * - top, ``u_agu``, ``u_cfg`` and ``u_amo`` (flattened into the top)
     - 10,412
     - 907
     - -1,340 ps (``u_amo``), +540 ps (``u_agu``), +1,257 ps (``u_cfg``)
     - SB head pointer to the AMO result

The largest contributors are the load queue (its 64 by 64 age matrix, the
three store-address CAMs and the two lost-line CAMs), the store queue with
its two forwarding searches, and the store buffer, whose 1 KiB of data sits
in flops as the plan requires. Their size is what the plan expects for
structures searched every cycle. Nearly every failing path started in the
store buffer, whose drain selection ran from its head pointer through the
pick of up to four words into its own state and out through the drain port,
the busy line and the ownership requests into the other units. No timing
exception was added and the clock was not relaxed.

Full-size run after the registered hand-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on the default build of tree ``11c9f94`` (before the snoop
changes and the drain accept change of this release) took 7,200 s of
synthesis on two cores of the shared machine. It gave 921,011 cells and 62
macros, -277.1 ps of setup slack at WC with 830 of 87,636 endpoints
violating, +973.6 ps at BC, and +7.1 ps and +1.1 ps of hold slack before
clock tree synthesis.

.. list-table:: Setup slack by unit, WC, tree ``11c9f94`` (``make synth``)
   :header-rows: 1

   * - unit
     - setup slack, WC
     - violating endpoints
     - worst path
   * - ``u_sb``
     - -277.1 ps
     - 642 of 11,707
     - drain ``all_taken_q`` through the cache's drain accept to ``wait_q``
   * - ``u_dcache``
     - -100.9 ps
     - 45 of 12,850
     - drain ``all_taken_q`` to the drain tracking register
   * - ``u_amo``
     - -41.3 ps
     - 143 of 505
     - drain ``all_taken_q`` through the word write accept to the result
   * - ``u_lq``
     - +193.4 ps
     - 0 of 25,187
     - ``kill_i`` to the replay output register
   * - ``u_mshr``
     - +331.4 ps
     - 0 of 8,346
     - store buffer control to the fill's install register
   * - ``u_sq``
     - +503.4 ps
     - 0 of 18,124
     - ``kill_i`` to the head copy
   * - ``u_agu``, ``u_dtlb``, top, ``u_mdp``, ``u_cfg``
     - +578.9 ps or more
     - 0
     -

Every failing path starts at the store buffer drain's ``all_taken_q``
register, which fans out through about 600 ps of buffers, and then passes
the cache's line state lookup of the drain word (about 700 ps) before the
accept. The 64-entry LQ meets timing at this size. The drain accept change
of this release takes the line state lookup off the accept, and the atomics
unit loads its result off the accept. A second full-size run, on tree
``397f7ed`` with those changes and without the snoop changes, was stopped
unfinished.

Full-size run after the drain accept change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on the default build of tree ``065b464``, which has the drain
accept change and the forced snoop path, took 6,810 s of synthesis on two
cores of the shared machine. It meets timing at both corners: +41.6 ps of
setup slack at WC and +964.9 ps at BC, with none of the 87,770 endpoints
violating. Hold slack before clock tree synthesis is +7.1 ps at WC and
+1.1 ps at BC. The design has 925,095 cells and 62 macros.

.. list-table:: Setup slack by unit, WC, tree ``065b464`` (``make synth``)
   :header-rows: 1

   * - unit
     - setup slack, WC
     - endpoints
     - worst path
   * - ``u_sb``
     - +41.6 ps
     - 11,707
     - MSHR table entry to the store buffer's forwarding register
   * - ``u_lq``
     - +193.4 ps
     - 25,187
     - ``kill_i`` to the replay output register
   * - ``u_dcache``
     - +308.2 ps
     - 12,960
     - coherence port tag write to a load pipe's E3 tag register
   * - ``u_mshr``
     - +338.3 ps
     - 8,370
     - store buffer control to the fill's install register
   * - ``u_amo``
     - +364.1 ps
     - 505
     - store buffer control to the atomics result
   * - ``u_sq``
     - +503.3 ps
     - 18,124
     - ``kill_i`` to the head copy
   * - ``u_agu``
     - +563.2 ps
     - 347
     - ``kill_i`` to the E2 register
   * - ``u_dtlb``
     - +747.0 ps
     - 7,774
     - registered translation settings to the walker's D update register
   * - top
     - +883.2 ps
     - 2
     - ``kill_valid_i`` to ``dispatch_ready_o``
   * - ``u_mdp``
     - +1,027.3 ps
     - 2,580
     - training register to the SSIT write data
   * - ``u_cfg``
     - +1,248.3 ps
     - 214
     - write-back tracker valid to the flush sweep register

The paths from the drain's ``all_taken_q`` that failed on tree ``11c9f94``
now fit, because the cache no longer looks up the line state before it
accepts a drain word. The tightest path left runs from an MSHR table entry
into the store buffer's forwarding result.

The RTL changed after this run in the snoop unit, which places a new snoop
behind the budgets it spends and registers a stop of new store buffer
entries in a snoop's set, and in the cache, whose drain accept compares the
drain word's set with those stops and whose merge stage takes the partial
words of one entry together. Both units were synthesized alone on that RTL.

Full-size run with the snoop hold-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on the default build of tree ``bbac5c7``, which has the
response hold-off, the stop of new store buffer entries in every set and
the write under way priority, took 9,129 s of synthesis on two cores shared
with a layout and the tests. It gave 923,302 cells and 62 macros, -65.3 ps
of setup slack at WC with 183 of 88,223 endpoints violating, all in
``u_sb``, and +964.9 ps at BC. Hold slack before clock tree synthesis is
+7.1 ps at WC and +1.1 ps at BC.

Every failing path runs from the store buffer's ``ctrl_q`` through the
drain offer (790 ps), the cache's set compares and accept (1,234 ps) and
back into the store buffer's ``wait_q`` (628 ps). The next unit, ``u_amo``,
has +94.2 ps on a path of the same start, and ``u_dcache`` +189.6 ps. The
RTL changed after this run on both sides of the path. The cache's accept
now takes the load check behind its rank order and compares the AMO set
apart, which gave its port paths +176.5 ps at 4 ways where they had -221.9
ps. The store buffer's offer now keeps a partly written entry leading,
which cost about 240 ps on its paths from ``ctrl_q`` at 4 entries. The
final RTL has not been synthesized at full size, so whether the path now
meets is not known.

.. list-table:: Unit runs of the final RTL (``make synth SYNTH_TOP=<unit>``)
   :header-rows: 1

   * - unit and build
     - setup slack, WC
     - before the change
     - note
   * - ``sfl_mshr``, ``mshr4``
     - +55.1 ps
     - -27.5 ps
     - +565.0 ps at BC
   * - ``sfl_dcache``, ``ways4``
     - -281.8 ps, 5 of 9,609 endpoints
     - -259.3 ps
     - every failing path runs from the ``e3_i`` port to an output port;
       paths between flops have +256.3 ps or more

A unit run times both ends of a port-to-port path against the port budget,
so these five paths count the budget twice. They met timing in the full run
above.

Full-size run with the drain lead rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on the default build of tree ``9c64905`` has the cache's
shorter accept, the drain that keeps a partly written entry leading every
offer and the line lock hold-off, but neither the MSHR allocation change nor
the store buffer offer built from registers (below). It took 9,160 s of
synthesis on two cores shared with a layout and the tests of other work,
and gave 924,128 cells and 62 macros. Setup slack is -165.6 ps at WC, with
161 of 88,223 endpoints violating, and +964.9 ps at BC. Hold slack before
clock tree synthesis is +7.1 ps at WC and +1.1 ps at BC.

.. list-table:: Failing endpoints at WC by unit, tree ``9c64905``
   :header-rows: 1

   * - unit
     - worst slack
     - violating endpoints
     - worst path
   * - ``u_mshr``
     - -165.6 ps
     - 102 of 8,375
     - store buffer ``ctrl_q`` through the drain offer and the cache's
       accept into the fill's install register
   * - ``u_sb``
     - -30.2 ps
     - 18 of 11,715
     - store buffer ``ctrl_q`` to the drain's ``retry_rank_q``
   * - ``u_dcache``
     - -14.8 ps
     - 41 of 13,400
     - store buffer ``ctrl_q`` to the cache's line state

Every failing path starts at the store buffer's ``ctrl_q``. On the worst one
the offer leaves the store buffer at 1,754 ps, the cache's accept ends at
2,257 ps, and the MSHR's install register takes the rest. The offer is
therefore about 960 ps later than on tree ``bbac5c7``, which is the cost of
the lead rule, and the cache's part of the path is about 730 ps shorter
(503 ps against 1,234 ps). Every other unit meets, the LQ with +199.7 ps and the atomics unit
with +374.2 ps. The offer built from registers shortens the store buffer's
half by 322.5 ps in its unit run (next section), which is more than the
path is short by, but the whole design has not been synthesized with it,
so whether the loop now meets is not known.

Store buffer halves of the drain loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The failing loop of the full run leaves a store buffer register, presents
the drain offer, passes the cache's accept and ends in a store buffer
register within one cycle. A unit run of ``sfl_sb`` times the offer and the
accept against separate 781 ps port budgets, so it passes even when the
loop does not fit. The table gives the store buffer's two halves at WC, read
with OpenSTA from the results of ``make synth SYNTH_TOP=sfl_sb``. The offer
is the arrival of the latest ``drain_o`` bit after the clock edge. The
accept is the longest path from ``drain_accept_i`` to a store buffer
register, less the 781 ps input delay. The last column is what the cycle
leaves for the cache's path from the drain word to its accept, after the
setup time of the capturing flop.

.. list-table:: Store buffer halves of the drain loop at WC (``make synth SYNTH_TOP=sfl_sb``)
   :header-rows: 1

   * - ``SYNTH_BUILD`` and tree
     - offer
     - accept to register
     - left for the cache
   * - ``default``, ``9c64905``
     - 1,265.8 ps (``last``, from ``ctrl_q``)
     - 629.6 ps (to ``retry_rank_q``)
     - 676.7 ps
   * - ``sb4``, ``9c64905``
     - 799.9 ps (``last``, from ``ctrl_q``)
     - 595.2 ps (to ``retry_first_q``)
     - 1,197.8 ps
   * - ``default``, ``ac3c9a3``
     - 1,115.1 ps (``last``, from ``partial_q``)
     - 677.9 ps (to ``wait_q``)
     - 776.2 ps
   * - ``default``, ``065bb30``
     - 943.3 ps (``last``, from ``retry_first_q``)
     - 686.7 ps (to ``wait_q``)
     - 939.7 ps
   * - ``sb4``, ``065bb30``
     - 768.4 ps (``last``, from ``retry_first_q``)
     - 564.7 ps (to ``retry_first_q``)
     - 1,259.8 ps

At 16 entries the offer started by decoding the partly written and owned
entries from ``ctrl_q`` and ``sent_q``, which took about 340 ps, most of it
in the buffers of the widely loaded ``ctrl_q`` valid bits. The lead rule
then picked one of four offer variants through several 16-entry reductions,
and the last mark of each word was found only after that pick.

Two changes shorten the offer. The buffer loads ``partial_q`` and
``owned_q`` with the next cycle's partly written and owned entries, built
from ``done`` and the accepted words, and the drain reads these registers.
The assertions ``a_partial_copy`` and ``a_owned_copy`` check that they equal
the decoded values in every cycle. The drain then builds its four offer
variants (the chosen offer, its lead rank, the repeated offer and the
repeated offer's first entry) from registers, each with its ownership check,
the joined words it leaves out and its last marks, and the lead rule only
selects one. The data and mask words are read for the chosen and for the
repeated offer and picked last, because the lead and first-entry variants
name the same words as these two. No drain rule changed. A Yosys
equivalence check (``equiv_make``, ``equiv_simple``, ``equiv_induct``) of the
drain at 4 entries found every output and register of the second change
equal to those of tree ``ac3c9a3``.

The two changes took the offer at 16 entries from 1,265.8 ps to 943.3 ps
and the unit from 158,965 to 172,722 cells. The accept half grew from
629.6 ps to 686.7 ps. Its worst path now runs from ``drain_accept_i``
through the accepted words and ``done`` into ``wait_q``, and the reduction
from the accepted words to ``done`` takes about 310 ps of it. Together the
cycle leaves the cache 263.0 ps more than before. At 4 entries the offer is
31.5 ps shorter and the accept 30.5 ps shorter. Whether the loop fits is
known only from a full-size run of the whole design, which was not made on
tree ``065bb30``.

Timing fixes and unit runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The second attempt changed the RTL where the first run failed. The store
buffer chooses its drain offer a cycle ahead and presents it, its ownership
checks and its MSHR requests from registers. The DTLB registers the
translation, PMP and PMA settings and compares the walk slots in parallel.
The LQ registers its CAM hits and E4 candidates before the oldest picks, and
the cache registers the victim tag write of the coherence port. Each unit
was then synthesized alone with ``make synth SYNTH_TOP=<unit>``. A unit run
times the unit's own ports against the block's 30% port budget, so its port
paths are pessimistic, while its paths between flops compare with the full
run.

.. list-table:: Unit runs after the timing fixes (``make synth SYNTH_TOP=<unit>``)
   :header-rows: 1

   * - unit
     - setup slack, WC
     - between flops, WC
     - note
   * - ``sfl_sb``
     - +114 ps
     - +386 ps
     - worst path to ``busy_line_o``
   * - ``sfl_amo``
     - +675 ps
     - no failing path
     - worst path port to port
   * - ``sfl_dtlb``
     - -42 ps
     - +946 ps
     - 193 endpoints from the ``e2_i`` port into the walk slot owner
   * - ``sfl_dcache``
     - -576 ps
     - +318 ps
     - every failing path starts at the load pipe's ``e3_i`` port
   * - ``sfl_mshr``
     - -380 ps
     - no failing path
     - 17 paths from a miss request port to a miss response port
   * - ``sfl_lq`` (16 entries, ``SYNTH_BUILD=lq16``)
     - +240 ps
     - +1,125 ps
     - the 64-entry run did not finish

A second full run of ``make synth`` on the design with the store buffer,
DTLB, LQ and cache fixes (before the last MSHR, atomics and SQ changes of
this release) took 109 minutes and gave 879,112 cells and 62 macros, worst
setup slack -1,049 ps at WC (26,514 endpoints) and +606 ps at BC.

.. list-table:: Slack by unit after the timing fixes (``make synth``)
   :header-rows: 1

   * - unit
     - cells
     - setup slack, WC
     - worst path, WC
   * - ``u_sq``
     - 172,928
     - -1,049 ps
     - SQ head to the SQ count
   * - ``u_sb``
     - 116,617
     - -938 ps
     - SQ head through the store buffer write to the drain urgency register
   * - ``u_dcache``
     - 101,506
     - -492 ps
     - SQ head to the drain tracking register
   * - ``u_amo``
     - (in the top)
     - -409 ps
     - SQ head to the AMO result
   * - ``u_lq``
     - 302,042
     - -330 ps
     - SQ head to an LQ entry's ready register
   * - ``u_mshr``
     - 69,036
     - -67 ps
     - SQ head to the MSHR table
   * - ``u_dtlb``
     - 77,191
     - +673 ps
     - registered settings to a walk slot
   * - ``u_agu``, ``u_mdp``, ``u_cfg``, top
     - 39,792
     - +505 ps or more
     - kill to the E2 register

The DTLB now meets timing. The store buffer's own drain selection no longer
fails, and the worst paths now start at the SQ head, through the hand-off of
committed stores into the store buffer and on into the cache, the atomics
unit, the LQ and the MSHRs. The negative slack stands as a known issue after
the second attempt, and the hand-off is registered in the change below.

Registered store hand-off
~~~~~~~~~~~~~~~~~~~~~~~~~

The SQ now presents the store buffer write and the atomics head from a copy
of its head entry, and the store buffer takes each write into a staging
register behind a registered ready (see the store queue and store buffer
sections of the microarchitecture). The SQ pop therefore no longer passes
through the head entry select, the combining match or the MSHR lookup of the
atomics line.

.. list-table:: Hand-off paths before and after the change
   :header-rows: 1

   * - run
     - path
     - before
     - after
   * - ``make synth SYNTH_TOP=sfl_sq``
     - SQ head pointer to the ``amo_head_o`` and ``sb_write_o`` ports
     - +558 ps against the 781 ps output budget, so 1,246 ps of logic
       behind the head pointer
     - not run
   * - ``make synth SYNTH_TOP=sfl_sq``
     - worst path between flops, WC
     - +1,756 ps (168,798 cells)
     - not run
   * - ``make synth SYNTH_TOP=sfl_sb``
     - worst setup slack, WC, and worst path between flops
     - +114 ps and +386 ps (the unit run above, on an earlier tree)
     - +282 ps and +454 ps (159,459 cells); ``write_ready_o`` leaves a flop
       with +1,648 ps, and the worst path runs from ``fill_done_i`` through
       the combining match to the forwarding register
   * - ``make synth``
     - worst setup slack, WC, default build at full size
     - -995 ps, 20,784 of 88,045 endpoints violate (876,214 cells and 62
       macros, synthesis 126 minutes); +602 ps at BC; every failing unit's
       worst path starts at the SQ head
     - not run
   * - ``make synth SYNTH_BUILD=min``
     - worst setup slack, WC
     - not run
     - -817 ps, 10,850 of 50,463 endpoints violate (498,222 cells and 34
       macros); +561 ps at BC

The reduced build (``rtl/builds/min.f``) sets ``LQ_DEPTH=16``, ``SQ_DEPTH=12``,
``MSHR_COUNT=4`` and ``NUM_WAYS=4``. The reduced-size run was made on the
first form of this change, which also kept a copy of the entry after the
head. The final form reads that entry through a registered one-hot select
instead and was not synthesized, nor were the unit run of ``sfl_sq`` after
the change and a reduced-size run before it. In the reduced-size run no failing path starts in the SQ: ``u_sq`` has
+694 ps, the worst path from an SQ flop has +1,176 ps, and the head copy
reaches the atomics unit with +1,417 ps. The failing paths are now in the
store buffer. The worst starts at ``kill_i``, goes through the load pipe's
miss request and the MSHR allocation answer into the store buffer's combining
match of the staged write, and ends in the store buffer forwarding register
(-817 ps). The others start at the drain's ``all_taken_q`` register and end
in the drain urgency register (-502 ps), the data cache's drain tracking
register (-117 ps) and the AMO result (-28 ps). Keeping a store out of every entry
whose miss is presented in a cycle with a fill error would take the MSHR
answer off the first of them, and has not been tried.

Load pipe and miss path
~~~~~~~~~~~~~~~~~~~~~~~

Three groups of failing paths join the data cache or the MSHRs to another
unit in one cycle. Each was shortened on the data cache and MSHR side,
without a timing exception and without a cycle added to a load (see the E3,
E4 and MSHR sections of the microarchitecture).

.. list-table:: Paths between the load pipe, the MSHRs and their neighbors
   :header-rows: 1

   * - path
     - what it joins
     - change
   * - ``kill_i`` through a load pipe's miss request and the MSHR answer into
       the store buffer's combining match (-817 ps in the reduced-size run)
     - the core's kill port, the E4 outcome, the MSHR allocator and the store
       buffer's ownership miss answer
     - The allocator grants ``MISS_OWN`` ahead of the load pipes, so the store
       buffer's answer depends only on its own request and on MSHR registers.
       The E4 miss request no longer waits for the kill of its cycle.
   * - the MSHR's miss request to its miss response (-380 ps port to port in
       the unit run)
     - E4 of each load pipe, through the allocator, back into the E4 outcome
       and ``ld_result`` to the LQ
     - The allocator lists the room and the free entry for every grant count
       from its registers, so a late request valid only selects among them,
       and ``kill_i`` no longer reaches the request.
   * - ``e3_i`` of the data cache (-576 ps in the unit run)
     - the DTLB's E3 register, through the set multiplexer of the line state,
       the tag compare and the macro arbitration, into ``drain_accept`` and
       the store buffer's drain state
     - The valid bits of both candidate sets are read in E2 and registered,
       so E3 starts at the tag compare.

The figures in the first column were measured before the changes, the first
with ``make synth SYNTH_BUILD=min`` on the first form of the registered
hand-off, the other two with ``make synth SYNTH_TOP=sfl_mshr`` and
``SYNTH_TOP=sfl_dcache`` on the tree before the hand-off. The unit runs of
the changed design are given in the next section. The load-to-use latency stays 4
cycles on a hit (``lsu_hit_miss``) and 4 cycles when forwarded from the SQ
(``lsu_forward``), and ``lsu_throughput`` gives 95.1% random and 98.1%
sequential under RVWMO and 95.4% and 98.1% under TSO, as before the changes.

Drain accept and unit ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit runs of the cache and the MSHRs on tree ``862ac12``, which has the
load pipe and miss path changes above, show where their port paths stand.

.. list-table:: Unit runs before the drain accept change (tree ``862ac12``)
   :header-rows: 1

   * - run
     - cells
     - setup slack, WC
     - setup slack, BC
     - worst path, WC
   * - ``make synth SYNTH_TOP=sfl_dcache SYNTH_BUILD=ways4``
     - 58,684 and 31 macros
     - -510.1 ps, 76 of 8,930 endpoints
     - +293.8 ps
     - ``amo_wr_i`` through the line state of the drain word to
       ``amo_wr_ready_o``
   * - ``make synth SYNTH_TOP=sfl_mshr SYNTH_BUILD=mshr4``
     - 51,409
     - -27.5 ps, 1 of 7,942 endpoints
     - +538.8 ps
     - ``amo_miss_req_i`` to ``amo_miss_rsp_o``

Every failing path of both runs starts at an input port. In the MSHR run it
ends at an output port, and in the cache run at an output port or at a line
state flop, so most of them cross two unit boundaries and are charged 781 ps
at both ends. Such a path fails in the LSU only where the logic of the
neighbours does not fit in those budgets. Several of these ports are driven
straight from a flop of the neighbour, with at most a gate between:

.. list-table:: Ports driven from a neighbour's flop
   :header-rows: 1

   * - port
     - driven from
   * - ``e3_i`` of ``sfl_dcache``
     - the DTLB's E3 register
   * - ``amo_wr_i`` of ``sfl_dcache``, ``amo_miss_req_i`` and
       ``amo_miss_valid_i`` of ``sfl_mshr``
     - the state, way and word registers of ``sfl_amo`` and the SQ head copy
   * - ``miss_req_i`` of ``sfl_mshr``
     - the load pipe's E4 register (the line and the kind)

To see those paths as they are in the LSU, the netlist of each run was timed
again in OpenSTA (``openroad`` on ``1_synth.odb`` and ``1_synth.sdc``) with
``set_input_delay -max 100`` on these ports, which covers the clock to output
delay of a flop and a short wire, and ``report_checks -from`` on them. The
other ports keep 781 ps.

.. list-table:: Port paths with the flop-driven inputs at 100 ps, WC
   :header-rows: 1

   * - run
     - from
     - worst slack
   * - ``sfl_dcache``, ``ways4``, ``862ac12``
     - ``e3_i``
     - +327.7 ps (to ``amo_wr_ready_o``)
   * - ``sfl_dcache``, ``ways4``, ``862ac12``
     - ``amo_wr_i``
     - +170.9 ps (to ``amo_wr_ready_o``)
   * - ``sfl_dcache``, ``ways4``, ``862ac12``
     - ``drain_i`` (kept at 781 ps)
     - -323.5 ps (to ``amo_wr_ready_o``)
   * - ``sfl_mshr``, ``mshr4``, ``862ac12``
     - ``amo_miss_req_i``
     - +653.5 ps (to ``amo_miss_rsp_o``)
   * - ``sfl_mshr``, ``mshr4``, ``862ac12``
     - ``miss_valid_i`` (kept at 781 ps)
     - +662.1 ps (to ``amo_miss_rsp_o``)

The MSHR answer therefore fits in the LSU. The miss request of a load pipe
reaches its answer with +73.8 ps even with 781 ps at both ends, and the
atomics unit's request leaves its registers early. No register was added
between the load pipes and the MSHRs.

The cache's ``e3_i`` paths fit as well. The store buffer's drain offer does
not start at a flop: it passes the ``all_taken_q`` select, the owned test
and the data and mask multiplexers of the offer before it leaves the store
buffer, so it uses its 781 ps. Behind ``drain_i`` the cache looked up the
MESI state of each drain word's set and way through the multiplexer of 128
sets, which took about 690 ps of the path (cells of ``u_state`` on the worst
path). Three changes take that logic off the accept:

- The cache no longer reads the line state for a drain word. The store
  buffer offers only entries that own their line, and the one cycle in which
  it can still offer a line that a lookup has taken is the cycle of the
  ``line_lost`` report, in which every drain word of that set is now refused
  (see the data cache section of the microarchitecture). The check
  ``a_accept_owned_line`` keeps the line state test as an assertion.
- The drain tracking register picks its bank from a rank order worked out
  from the offer alone, so the accept only masks it instead of running
  through four serial compares.
- The atomics unit loads the result of an AMO or SC in its execute state,
  where the result is already known, so the accept of its word write no
  longer reaches the enable of the result register.

No register stage was added, and no load or store latency changed. On the
changed tree, ``lsu_hit_miss`` measures 4 cycles of load-to-use on a hit and
``lsu_forward`` 4 cycles when forwarded, and ``lsu_throughput`` gives 95.1%
random and 98.1% sequential under RVWMO and 95.4% and 98.1% under TSO, the
same as before. ``lsu_throughput_way0`` gives 80.5% random and 88.6% sequential,
against 81.6% and 88.6% in the README's last run. Its loads evict a line on
nearly every miss, and each loss report now keeps the drain off that set for
a cycle, which is the likely cause of the random loss. That was not measured
on its own.

.. list-table:: Unit runs after the drain accept change
   :header-rows: 1

   * - run
     - tree
     - cells
     - setup slack, WC
     - setup slack, BC
     - worst path, WC
   * - ``make synth SYNTH_TOP=sfl_dcache SYNTH_BUILD=ways4``
     - ``bf90c52``
     - 58,765 and 31 macros
     - -259.3 ps, 5 of 8,930 endpoints
     - +426.6 ps
     - ``e3_i`` through the tag compare and the macro arbitration to
       ``amo_wr_ready_o`` and ``drain_accept_o``
   * - ``make synth SYNTH_TOP=sfl_amo``
     - ``bf90c52``
     - 5,479
     - +743.9 ps, none of 764 endpoints
     - +897.1 ps
     - ``cbo_i`` to ``coh_req_valid_o``, no path from ``word_wr_ready_i``
       among the worst of any endpoint

Every failing path of this run goes from ``e3_i`` to an output port. The
line state flops now have +299.4 ps (-25.6 ps before) and the macro pins
+299.2 ps. The paths through the ports, timed again as above, all fit:

.. list-table:: Port paths of ``sfl_dcache``, ``ways4``, tree ``bf90c52``, WC
   :header-rows: 1

   * - from
     - worst slack
   * - ``e3_i`` at 100 ps
     - +421.7 ps (to ``amo_wr_ready_o``)
   * - ``amo_wr_i`` at 100 ps
     - +642.6 ps (to ``amo_wr_ready_o``)
   * - ``drain_i`` at 781 ps
     - +113.6 ps (to ``amo_wr_ready_o``), -323.5 ps before the change

The path from the store buffer's drain offer through the cache's accept and
back into the store buffer therefore fits within the two 781 ps budgets that
the last unit run of ``sfl_sb`` met on both of its ends (+402.6 ps worst
slack, made after the urgency register change). The store buffer has changed
since then only where it keeps its written words on a loss, which removed
logic from the entry update, and this change leaves it untouched, so that
run was not repeated. The path from the DTLB's E3 register through the accept
into the store buffer fits in the same way. No figure here is from the
reduced or full-size build, which were not run on this tree.

The write under way priority brought the ``e3_i`` paths back. The unit run
of tree ``154f2d1`` gave -221.9 ps at WC on 5 endpoints, all from ``e3_i``
through the tag compare, the load check of each drain word, the rank order
of the accept and the AMO select to ``amo_wr_ready_o`` and
``drain_accept_o``. A layout times these ports with the same 781 ps budgets,
so the paths must fit with every port at 781 ps, not only with ``e3_i`` at
100 ps as above. Four changes make them fit:

- The accept is first worked out as if no load read a macro
  (``urgent_accept``). A drain word is then withdrawn when a load reads its
  macro, or the macro of a word that must be accepted with it. Under TSO
  these are the words of every earlier rank, and under RVWMO, past rank 0,
  the other words of its own rank. The load check therefore no longer
  passes through the rank order.
- ``amo_wr_ready_o`` takes the urgent accept, because an AMO word is always
  urgent and no load holds it back, so the E3 load does not reach it at all.
- The rank order is one mask per word instead of a chain over the four
  ranks, and the words of the open entry (``drain_under_way``) are found by
  pairwise rank compares instead of through the lowest rank number.
- The load pipe compares the E3 tag with both sets of the tag row and lets
  PA[12] pick the set after the compare. It gives its hit way only for a
  load that reads the macros, so the load check does not wait for the hit
  test.

None of the changes is meant to alter when a drain word is accepted or a
load is replayed. Yosys (``equiv_make`` and ``equiv_simple``, with the macros
removed) proved the accept of the data module equivalent to that of tree
``bbac5c7`` before the load pipe change, the assertion ``a_first_rank_word``
checks the pairwise rank pick in every test, and ``a_amo_ready_written``
checks that the AMO ready always matches the real accept.

.. list-table:: Unit runs of ``sfl_dcache``, ``ways4``, every port at 781 ps
   :header-rows: 1

   * - figure
     - tree ``76ff708``
     - tree ``f6e42e2``
   * - cells
     - 59,815 and 31 macros
     - 60,665 and 31 macros
   * - setup slack, WC
     - +20.1 ps, no failing endpoint of 9,609
     - +173.4 ps, no failing endpoint of 9,609
   * - setup slack, BC
     - +553.6 ps
     - +629.0 ps
   * - hold slack before clock tree synthesis, WC
     - -24.0 ps on 70 endpoints
     - -24.0 ps on 70 endpoints
   * - hold slack before clock tree synthesis, BC
     - -24.0 ps on 198 endpoints
     - -24.0 ps on 454 endpoints
   * - worst path from ``e3_i``
     - +103.2 ps, to ``drain_accept_o``
     - +173.4 ps, to ``drain_accept_o``
   * - worst path from ``drain_i``
     - +127.3 ps, to ``drain_accept_o``
     - +176.5 ps, to ``drain_accept_o``, and +186.1 ps to ``amo_wr_ready_o``
   * - worst path from ``amo_wr_i``
     - +20.1 ps, to ``drain_accept_o``
     - +181.4 ps, to ``drain_accept_o``, and +190.2 ps to ``amo_wr_ready_o``
   * - worst path that ends at a flop
     - +429.4 ps
     - +576.1 ps

The figures come from ``make synth SYNTH_TOP=sfl_dcache SYNTH_BUILD=ways4``,
and the port paths from ``report_checks -from`` on the same netlist. No path
runs from ``e3_i`` to ``amo_wr_ready_o``. Every failing hold check starts at
an input port and ends at a macro pin, which ``make synth`` does not judge
before clock tree synthesis.

On tree ``76ff708`` the worst path ran from the AMO valid through the AMO
select of the drain words and the set compares of the accept. The AMO valid
selected every field of the four words, so it drove a buffer tree of about
180 ps ahead of the select. Two changes on tree ``f6e42e2`` shorten the
path, and neither alters what is seen at a port:

- The set of each drain word and the set of the AMO word were compared
  with the coherence lookup and the lost line apart, and gates picked the
  results, because Yosys (``opt_share``) moves a mux whose inputs are
  compares with a shared operand ahead of the compares. Since the AMO or
  SC word goes through lookups and line losses of its set, only the drain
  words are compared, and their block is cleared while an AMO word is
  offered.
- The line and data of each word are selected by the bank of the AMO word.
  The AMO valid selects only the narrow fields that the accept reads, so its
  fanout stays small. The words other than the AMO word keep the drain
  line and data, which nothing reads while they are not valid.

The margin of about 170 ps on every port path is meant for the wire delay
of the layout, which has not been run on this tree.
``lsu_throughput`` gives 95.3% random and 98.1% sequential under RVWMO and
95.4% and 98.1% under TSO, and ``lsu_throughput_way0`` 80.5% random and
78.7% sequential, on both trees.

With each way spread over eight data macros (tree ``23f6039``), the same run
gives -3.4 ps of setup slack at WC on one endpoint of 12,812, from a rank bit
of ``drain_i`` to ``drain_accept_o[0]``, and +547.5 ps at BC, with 64,152
cells and 31 macros. On tree ``b532c9a`` it gave +173.4 ps and +629.0 ps
with 60,665 cells, and the worst path that ends at a flop went from
+576.1 ps to +428.4 ps. On tree ``0849565`` the miss had grown to -81.9 ps
on 2 endpoints, from a rank bit of ``drain_i`` through the drain block of its
word, the urgent accept and the load yield to ``drain_accept_o[3]``. About
240 ps of that path was the buffer tree of the data module's accept, which
also drives the enables, rows and write enables of the macros and the merge
registers. Trees ``2332037`` and ``4f68910`` move the port off that tree
and shorten the AMO ready:

- The data module also gives the load yield of each word
  (``load_yield_o``), the term that holds a word back for a load on its
  macro or on the macro of a word it waits for. Its own accept is the urgent
  accept without the load yield, as before.
- ``sfl_dcache`` builds ``drain_accept_o`` from ``urgent_accept_o`` and
  ``load_yield_o`` with its own gates. Its own logic (the line tracking and
  the open entry) reads the data module's accept, cleared while an AMO word
  is offered (``drain_taken``), and the assertion ``a_accept_port_taken``
  checks in every test that the two agree.
- On tree ``4f68910``, ``amo_wr_ready_o`` ANDs the urgent accept of each
  bank with a decoded AMO bank and ORs the results, instead of indexing the
  urgent accept by the AMO word. On tree ``2332037`` that index was the end
  of the worst path.

Nothing seen at a port changes. Yosys (``equiv_make``, ``equiv_simple`` and
``equiv_induct``, with the macros removed) proved the data module equivalent
to that of tree ``0849565`` at 4 and 8 ways, with ``load_yield_o`` taken out
of its ports. The same check of ``sfl_dcache`` on tree ``4f68910`` at 4 and
8 ways, with ``equiv_struct`` ahead of ``equiv_simple -short`` and the other
cache modules, whose text is unchanged, left as black boxes, proved every
output and register equivalent. On tree ``4f68910``, ``lsu_throughput`` gives 96.3%
random and 97.0% sequential under RVWMO and 95.7% and 97.5% under TSO, and
``lsu_throughput_way0`` 90.9% random and 98.1% sequential, the same as the
README's figures.

.. list-table:: Unit runs of ``sfl_dcache``, ``ways4``, eight macros per way
   :header-rows: 1

   * - figure
     - tree ``0849565``
     - tree ``2332037``
     - tree ``4f68910``
   * - cells
     - 63,732 and 31 macros
     - 63,484 and 31 macros
     - 62,489 and 31 macros
   * - setup slack, WC
     - -81.9 ps, 2 failing endpoints of 12,812
     - +110.0 ps, no failing endpoint of 12,812
     - +182.4 ps, no failing endpoint of 12,812
   * - setup slack, BC
     - +514.3 ps
     - +592.5 ps
     - +629.2 ps
   * - hold slack before clock tree synthesis, WC
     - -24.0 ps on 3,272 endpoints
     - -24.0 ps on 3,272 endpoints
     - -24.0 ps on 3,272 endpoints
   * - hold slack before clock tree synthesis, BC
     - -24.0 ps on 326 endpoints
     - -24.0 ps on 326 endpoints
     - -24.0 ps on 646 endpoints
   * - worst path from ``e3_i``
     - +51.8 ps, to ``drain_accept_o``
     - +273.1 ps, to ``drain_accept_o``
     - +307.3 ps, to ``drain_accept_o``
   * - worst path from ``drain_i``
     - -81.9 ps, to ``drain_accept_o``
     - +190.7 ps to ``drain_accept_o``, and +113.3 ps to ``amo_wr_ready_o``
     - +207.9 ps to ``drain_accept_o``, and +182.4 ps to ``amo_wr_ready_o``
   * - worst path from ``amo_wr_i``
     - -3.0 ps, to ``drain_accept_o``
     - +220.1 ps to ``drain_accept_o``, and +110.0 ps to ``amo_wr_ready_o``
     - +231.6 ps to ``drain_accept_o``, and +206.1 ps to ``amo_wr_ready_o``
   * - worst path that ends at a flop
     - not measured
     - +313.5 ps
     - +442.5 ps

The figures come from ``make synth SYNTH_TOP=sfl_dcache SYNTH_BUILD=ways4``
and ``report_checks -from`` on the same netlist. The run takes about
2.5 minutes (125 s of synthesis). On tree ``4f68910`` the worst path runs
from a drain word's field (``drain_i[205]``) through the urgent accept to
``amo_wr_ready_o``. In the RTL the drain words reach the urgent accept only
while no AMO word is offered, and the ready is low then, so the path is never
sensitized. Static timing counts it all the same. The two copies of the accept stay apart only because the
data module is synthesized as a module of its own. With
``SYNTH_HIERARCHICAL=0`` ABC may merge them, and the buffer tree would return
to the port path.

In the layout the paths from ``e3_i`` to ``drain_accept_o`` gain more
wire than the other port paths, because the pins, the tag compare and the
data macros lie far apart. Tree ``2ef4e1a`` therefore lets the read way of
each load pipe enter the load yield last. From the offer and the load's
bank and row half alone, the data module marks the ways whose read meets
the macro of the yielding word in the load's bank (``load_meets``), and
for each word the load pipes whose bank holds that word or a word it waits
for (``word_held``). The module ``sfl_dcache_load_yield`` ANDs the read
ways with these marks and ORs the results, in two AND-OR stages after the
tag compare. It carries the ``keep_hierarchy`` attribute, because ABC maps the
data module as if every input arrived at once and would otherwise fold
the read way back under the drain terms. Nothing seen at a port changes.
Yosys (``equiv_make``, ``equiv_simple`` and ``equiv_induct``, with the
macros cut out by ``expose -evert``) proved every output and register of
the data module equivalent to that of tree ``d14180c`` at 4 and 8 ways.

.. list-table:: Unit runs of ``sfl_dcache``, ``ways4``, before and after the load yield change
   :header-rows: 1

   * - figure
     - tree ``d14180c``
     - tree ``2ef4e1a``
   * - cells
     - 62,489 and 31 macros
     - 64,508 and 31 macros
   * - setup slack, WC
     - +182.4 ps, no failing endpoint of 12,812
     - +190.2 ps, no failing endpoint of 12,812
   * - setup slack, BC
     - +629.2 ps
     - +627.6 ps
   * - worst path from ``e3_i``
     - +307.3 ps, to ``drain_accept_o``
     - +511.4 ps, to ``drain_accept_o``
   * - worst path from ``drain_i``
     - +207.9 ps to ``drain_accept_o``, and +182.4 ps to ``amo_wr_ready_o``
     - +215.3 ps to ``drain_accept_o``, and +190.2 ps to ``amo_wr_ready_o``
   * - worst path from ``amo_wr_i``
     - +231.6 ps to ``drain_accept_o``, and +206.1 ps to ``amo_wr_ready_o``
     - +218.8 ps to ``drain_accept_o``, and +193.7 ps to ``amo_wr_ready_o``
   * - worst path that ends at a flop
     - +442.5 ps
     - +371.4 ps

The figures come from ``make synth SYNTH_TOP=sfl_dcache SYNTH_BUILD=ways4``
and ``report_checks -from`` on the same netlist. On tree ``2ef4e1a`` the
worst path that ends at a flop runs from ``amo_wr_i`` through the AMO
select of the drain words, ``load_meets``, the load yield and the data
module's own accept to the open entry registers (``sb_open_q``). The 8-way
build was not synthesized, and no layout has been run on this tree. The
logs of ``lsu_random`` (five seeds), ``lsu_macro_conflict``,
``lsu_throughput`` and ``lsu_throughput_way0`` match those of tree
``d14180c`` line for line apart from the simulator's run times, so the
throughput figures of the README are unchanged.

The accept ports gain the most wire delay in the layout, so tree
``f931373`` builds both of them in the module ``sfl_dcache_accept_port``.
Synthesis flattens it into ``sfl_dcache``, where ABC maps each port
together with the rank compares and the open line compare that feed it. The
AMO ready is formed from the AMO word and the fills, coherence reads and
held merges on its way and macro group alone, so no bit of ``drain_i``
reaches it. The drain accept forms each word's free term both for a write
under way and for one that is not, and the under-way term selects between
them last. The port's load yield compares each word's macro group with the
load's way directly, without a select by the load's bank, and the port
decodes the fill beat itself rather than take it from the data module's
buffer tree. The data module's own accept, which drives the macros, is
unchanged, and ``a_accept_port_taken`` and ``a_amo_ready_written`` check in
every test that the ports equal it. Nothing seen at a port changes. Yosys
(``equiv_make``, ``equiv_struct``, ``equiv_simple -short -seq 2`` and
``equiv_induct -seq 2``, with the macros as black boxes) proved every
output and register of ``sfl_dcache`` equivalent to that of tree
``fbbe93c`` at 4 and 8 ways. With the open entry's block term removed from
the drain accept in a copy of the RTL, ``equiv_simple`` left the four bits
of ``drain_accept_o`` unproven, and ``equiv_induct`` then stopped on a
black-box macro.

.. list-table:: Unit runs of ``sfl_dcache``, ``ways4``, before and after the accept port change
   :header-rows: 1

   * - figure
     - tree ``fbbe93c``
     - tree ``f931373``
   * - cells
     - 63,422 and 31 macros
     - 64,067 and 31 macros
   * - setup slack, WC
     - +217.5 ps, no failing endpoint of 12,812
     - +378.4 ps, no failing endpoint of 12,812
   * - setup slack, BC
     - +644.8 ps
     - +728.4 ps
   * - worst path to ``drain_accept_o``
     - +242.5 ps, from ``drain_i``
     - +446.8 ps, from ``e3_i``
   * - worst path to ``amo_wr_ready_o``
     - +217.5 ps, from ``drain_i``
     - +637.9 ps, from ``amo_wr_i``
   * - worst path from ``fill_wr_i``
     - +520.7 ps, to ``amo_wr_ready_o``
     - +478.7 ps, to ``drain_accept_o``
   * - worst path between two other ports
     - above +400 ps
     - +378.4 ps, ``victim_set_i`` to ``victim_way_o``
   * - worst path that ends at a flop
     - +430.0 ps
     - +461.1 ps

The figures come from ``make synth SYNTH_TOP=sfl_dcache SYNTH_BUILD=ways4``
and ``report_checks`` on the same netlist. The paths from ``victim_set_i``
to ``victim_way_o`` and from ``sq_fwd_i`` to ``ld_result_o`` (+384.5 ps)
hold none of the accept logic. They were above +400 ps on tree ``fbbe93c``,
and ABC maps the top module as one netlist. The 8-way build was not
synthesized, and no layout has been run on this tree. ``lsu_throughput``
and ``lsu_throughput_way0`` give the README's figures.

To run synthesis without the hierarchical mode, set
``SYNTH_HIERARCHICAL=0`` on the command line. In the flat mode ABC receives
the whole design as one netlist and did not finish within an hour.

Layout
------

The block is laid out unit by unit, because the whole LSU, with about
880,000 cells, is far more than one layout run can place and route here.
Each unit runs through the flow's own stages from the same
``syn/config.mk`` and ``syn/constraints.sdc`` as synthesis, so its ports
carry the block's port delays. Run:

.. code-block:: sh

   make pnr PNR_TOP=sfl_cfg

``PNR_BUILD=mshr4`` (or any other list in ``rtl/builds``) lays out a unit at
reduced sizes. The work folder is ``$(BUILD)/pnr/<unit>-<build>``, which is
deleted and refilled on every run, and each stage writes its own log there
(``synth.log`` to ``final.log``). The target is not part of CI. The final
stage stops at the final report and netlist and writes no GDS.

.. list-table:: Stages of ``make pnr``
   :header-rows: 1

   * - stage
     - what runs
     - output
   * - ``synth`` to ``route``
     - the flow's synthesis, floorplan, placement, clock tree, global and
       detailed routing
     - ``results/asap7/<unit>/base/5_route.odb``
   * - ``final``
     - fill, OpenRCX extraction and the flow's final report
     - ``6_final.odb``, ``6_final.spef``, ``6_final.v``
   * - signoff
     - ``syn/pnr/signoff.tcl`` in OpenROAD, with the extracted parasitics
       and the propagated clock at WC and BC
     - ``signoff/summary.txt``, ``setup_*.rpt``, ``hold_*.rpt``
   * - check
     - ``scripts/pnr_check.sh``
     - pass or fail, with the figures below

The check fails when a report or one of its lines is missing or cannot be
parsed, and when any of these is not met:

- every signal net with two or more pins has a routed wire,
- detailed routing ends with no DRC violation, and the count in the route
  step's metrics matches the violation report,
- the worst setup and the worst hold slack are zero or more at WC and at BC.

You can run the signoff and the check again on a finished work folder with
``make pnr-check PNR_TOP=<unit>``.

.. list-table:: Layout settings in ``syn/config.mk``
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``CORE_UTILIZATION``
     - 40
     - A unit has hundreds to thousands of ports on a small core, and the
       pins need the edge length.
   * - ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 1, 2 um
     - square core with room for the power ring
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.20
     - spreads the cells above the lowest density the placer accepts
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - The repair at CTS and global route works on estimated parasitics,
       and the extracted ones differ.
   * - ``FASTROUTE_TCL``, ``SFL_GRT_ADJUST_M2``, ``SFL_GRT_ADJUST_M3``
     - ``syn/pnr/fastroute.tcl``, 0.7, 0.6, for the units in
       ``PNR_DERATED_UNITS`` (``sfl_mdp``, ``sfl_sb``, ``sfl_sq``,
       ``sfl_dtlb``, ``sfl_mshr``, ``sfl_dcache``, ``sfl_lq``)
     - Global routing keeps 70% of M2 and 60% of M3 free in these units,
       against 25% of every layer in the platform's own script, so that
       the wiring moves up from the layers where detailed routing fails
       (see "Layout results").

Every port delay is taken from the clock at one flop of the unit
(``-reference_pin``), because the neighbouring flops hang on the same clock
tree and see the same insertion delay. Before clock tree synthesis the clock
is ideal, so the reference changes no synthesis figure (the worst setup and
hold slacks of ``sfl_cfg`` and ``sfl_mdp`` are unchanged by it). Without it, each input that reaches a flop directly
needs as much hold delay as the whole clock tree. In the first attempt at
``sfl_agu`` the hold repair at CTS found 684 such endpoints, down to -147
ps, and stopped at its buffer limit after 1,318 buffers.

Unit sizes
~~~~~~~~~~

The sizes below come from unit runs of
``make synth SYNTH_TOP=<unit> SYNTH_BUILD=<build>`` on the RTL of this
release. The SQ, MSHRs and cache are taken at the smallest sizes that the
builds in ``rtl/builds`` support.

The store buffer and the DTLB are still too large at their only supported
sizes, so two build lists shrink them for layout alone. ``sb4.f`` sets
``SFL_SB_DEPTH=4`` (16 entries in every other build) and ``dtlb16.f`` sets
``SFL_DTLB_ENTRIES=16`` (48). These sizes are package constants rather than
parameters of the top, so the lists set them as defines that ``sfl_pkg``
reads. The store buffer depth must be a power of two, because its pointers
wrap on their top bit. A depth of 8 was not synthesized. Between the runs at
4 and 16 entries (37,370 and 159,459 cells) it would have about 77,000 cells,
more than routes here. The ``sb4`` and ``dtlb16`` runs were made on tree
``862ac12`` with the two lists added. Lint reads both lists like every
other build, synthesis elaborates them, and the random tests ``lsu_sb4_random`` and
``lsu_dtlb16_random`` run ``lsu_random`` at each size on the one-LSU bench
(``make test SLOW=1``, or ``ONLY`` with their names). They are not part of
CI. Both pass on seed 1. The store buffer's high-water mark and its TSO ask
window follow the depth (a quarter of the entries below full, and a quarter
of the entries), so at 4 entries the drain turns urgent at 3 entries and
only the oldest entry asks again for a lost line. The ``sb4`` cell count
above was taken before that change.

The LQ is also too large at 16 entries, its smallest supported depth, so
``lq8.f`` sets ``LQ_DEPTH=8`` for layout alone. The depth is a parameter of
the top, so the list sets it the way ``lq16.f`` does, and the RTL needed no
change. The pointers wrap at the last index, so the depth need not be a
power of two, and the age matrix, the replay pick and the CAMs are sized
by the depth. LQ_LIMIT resets to the depth and accepts 1 to the depth, and
the AGU clamps dispatch to the depth. The ``lq8`` run was made on tree ``6a49085``. It has 35,337 cells
against 65,705 at 16 entries, and +455.2 ps of setup slack at WC and
+765.1 ps at BC. The worst path at both corners runs from the
``sq_order_block_i`` port to the ``info_o`` port, which the unit run times
against the port budgets on both ends, and the worst path between flops
has +1,100.3 ps at WC. The random test ``lsu_lq8_random`` runs
``lsu_random`` at 8 entries on the one-LSU bench with ``SLOW=1``, like the
two tests above, and is not part of CI. It passes on seeds 1 to 5 on tree
``6a49085``. Lint reads ``lq8.f`` like every other list.

.. list-table:: Unit runs of ``make synth`` for layout
   :header-rows: 1

   * - unit
     - build
     - cells
     - macros
     - setup slack, WC
   * - ``sfl_cfg``
     - default
     - 1,235
     - 0
     - +1,405 ps
   * - ``sfl_agu``
     - default
     - 5,450
     - 0
     - +390 ps
   * - ``sfl_amo``
     - default
     - 5,489
     - 0
     - +689 ps
   * - ``sfl_mdp``
     - default
     - 27,827
     - 3
     - +303 ps
   * - ``sfl_lq``
     - ``lq8``
     - 35,337
     - 0
     - +455 ps
   * - ``sfl_sb``
     - ``sb4``
     - 37,370
     - 0
     - +770 ps
   * - ``sfl_sq``
     - ``sq12``
     - 41,396
     - 0
     - +371 ps
   * - ``sfl_dtlb``
     - ``dtlb16``
     - 45,381
     - 0
     - +251 ps
   * - ``sfl_mshr``
     - ``mshr4``
     - 50,747
     - 0
     - +3.5 ps
   * - ``sfl_dcache``
     - ``ways4``
     - 57,789
     - 31
     - -495 ps (81 endpoints)
   * - ``sfl_lq``
     - ``lq16``
     - 65,705
     - 0
     - +186 ps
   * - ``sfl_dtlb``
     - default
     - 77,578
     - 0
     - -42 ps (193 endpoints)
   * - ``sfl_sb``
     - default
     - 159,459 (earlier unit run above)
     - 0
     - +282 ps

Layout results
~~~~~~~~~~~~~~

Since the release of ``rst_ni`` is timed like a data input, every layout is
run again with the recovery and removal checks of the reset flops included.
The table gives the runs of that round that reached the check. In each one
the worst removal check at WC is among the worst hold paths, and the reset
net is buffered by the flow's placement repair.

.. list-table:: Layouts with ``rst_ni`` timed, ``make pnr PNR_TOP=<unit>``
   :header-rows: 1

   * - unit and build
     - cells
     - routed nets
     - DRC
     - setup slack WC / BC
     - hold slack WC / BC
     - run time
     - tree
   * - ``sfl_cfg``, default
     - 1,479
     - 1,525, all routed
     - 0
     - +1,257.5 ps / +1,557.9 ps
     - +18.6 ps / +21.6 ps
     - 5 min on three cores
     - ``b532c9a``
   * - ``sfl_agu``, default
     - 6,787
     - 7,725, all routed
     - 0
     - +307.0 ps / +706.9 ps
     - +8.3 ps / +9.7 ps
     - 11 min on three cores
     - ``b532c9a``
   * - ``sfl_amo``, default
     - 6,724
     - 7,629, all routed
     - 0
     - +499.6 ps / +834.7 ps
     - +14.0 ps / +20.2 ps
     - 47 min on three cores shared with test builds
     - ``b532c9a``
   * - ``sfl_mshr``, ``mshr4``
     - 56,704
     - 57,730, all routed
     - 0
     - +101.4 ps / +598.9 ps
     - +32.9 ps / +22.6 ps
     - 84 min on four cores shared with other layouts and test builds
     - ``bf69f63``
   * - ``sfl_mdp``, default
     - 28,650 and 3 macros
     - 28,879, all routed
     - 0
     - +82.1 ps / +567.2 ps
     - +14.2 ps / +16.9 ps
     - 108 min on three cores shared with other layouts and test builds
     - ``b532c9a``
   * - ``sfl_sq``, ``sq12``
     - 42,221
     - 42,862, all routed
     - 0
     - +61.7 ps / +596.3 ps
     - +20.1 ps / +18.7 ps
     - 74 min on three to eight cores shared with test builds
     - ``b532c9a``
   * - ``sfl_lq``, ``lq8``
     - 36,647
     - 37,690, all routed
     - 0
     - +200.6 ps / +666.4 ps
     - +23.6 ps / +20.1 ps
     - 46 min on two to eight cores shared with test builds
     - ``0849565``
   * - ``sfl_dtlb``, ``dtlb16``
     - 47,878
     - 49,643, all routed
     - 0
     - +28.8 ps / +964.6 ps
     - +10.3 ps / +12.5 ps
     - 55 min on four cores shared with test builds
     - ``7937649``
   * - ``sfl_sb``, ``sb4``
     - 39,342
     - 39,534, all routed
     - 0
     - +222.7 ps / +968.8 ps
     - +27.6 ps / +25.9 ps
     - 54 min on two to eight cores shared with test builds
     - ``0849565``

The RTL of these units in the trees named is that of this release. The
MSHR run includes the release hold and the busy ways of a set under an
ownership lookup, and the DTLB run the walk ID take-over, the line
operation permission check, the drop of an unsent D update whose owner no
longer needs it and the release of a walk ID picked from the table as the
earlier pipes of the cycle leave it. The DTLB was laid out alone in one run
of ``make pnr``. Detailed routing of these units takes 9 to 15 GB of
memory each, so the runs of ``sfl_mdp``, ``sfl_sq``, ``sfl_lq`` and
``sfl_sb`` were taken through global routing side by side and then routed
one at a time. The ORFS targets ``route`` and the final
report were started on the global routing result in the same work folder,
and ``make pnr-check`` then timed and checked each one. The run times add
the stages up to global routing and the resumed part. The runs of the
older rows below timed no path from ``rst_ni``.

.. list-table:: Units laid out with ``make pnr PNR_TOP=<unit>``
   :header-rows: 1

   * - unit and build
     - cells
     - routed nets
     - DRC
     - setup slack WC / BC
     - hold slack WC / BC
     - run time
     - tree
   * - ``sfl_cfg``, default
     - 1,478
     - 1,524, all routed
     - 0
     - +1,228 ps / +1,551 ps
     - +45.1 ps / +28.5 ps
     - 34 min
     - RTL of ``065b464``
   * - ``sfl_amo``, default
     - 6,717
     - 7,623, all routed
     - 0
     - +479.6 ps / +834.7 ps
     - +15.7 ps / +19.7 ps
     - 10 min
     - ``d145031``
   * - ``sfl_agu``, default
     - 6,812
     - 7,754, all routed
     - 0
     - +298.3 ps / +703.1 ps
     - +13.0 ps / +9.6 ps
     - 9 min
     - ``d145031``
   * - ``sfl_sq``, ``sq12``
     - 42,223
     - 42,861, all routed
     - 0
     - +54.4 ps / +594.1 ps
     - +22.0 ps / +20.6 ps
     - 67 min
     - ``d145031``
   * - ``sfl_mdp``, default
     - 28,672 and 3 macros
     - 28,902, all routed
     - 0
     - +74.3 ps / +575.3 ps
     - +16.7 ps / +17.7 ps
     - 31 min on five cores
     - ``bbac5c7``
   * - ``sfl_dtlb``, ``dtlb16``
     - 47,859
     - 49,629, all routed
     - 0
     - +44.1 ps / +985.4 ps
     - +9.9 ps / +11.7 ps
     - 47 min on five cores
     - ``6889f9f``
   * - ``sfl_lq``, ``lq8``
     - 36,631
     - 37,678, all routed
     - 0
     - +187.0 ps / +674.5 ps
     - +15.1 ps / +16.2 ps
     - 33 min on five cores
     - ``e962201``
   * - ``sfl_sb``, ``sb4``
     - 37,458
     - 37,650, all routed
     - 0
     - +238.6 ps / +994.3 ps
     - +37.6 ps / +24.5 ps
     - 40 min on five cores
     - ``bbdaba5``
   * - ``sfl_mshr``, ``mshr4``
     - 57,210
     - 58,241, all routed
     - 0
     - +114.4 ps / +621.6 ps
     - +36.8 ps / +24.6 ps
     - 59 min on five cores
     - ``1d5c5d6``
   * - ``sfl_sb``, ``sb4``, drain offer built from registers
     - 39,333
     - 39,528, all routed
     - 0
     - +210.4 ps / +997.4 ps
     - +31.4 ps / +20.5 ps
     - 56 min on five cores
     - ``6f496b2``
   * - ``sfl_dcache``, ``ways4``, first layout, not finished
     - 31 macros
     - not reached
     - not reached
     - not timed
     - not timed
     - failed in floorplan after 4 min
     - ``62b2e60``
   * - ``sfl_dcache``, ``ways4``, second layout, not finished
     - 68,863 after clock tree synthesis, and 31 macros
     - all routed in global routing, no overflow; detailed routing stopped
     - not reached
     - -143.2 ps at WC after global routing (estimate), BC not timed
     - -22.4 ps at WC after global routing (estimate), BC not timed
     - stopped after 66 min on five cores
     - ``9c64905``
   * - ``sfl_mshr``, ``mshr4``, first layout, not finished
     - 52,824 in synthesis
     - 58,447 in global routing, detailed routing stopped
     - not reached
     - -90.3 ps at WC after global routing (estimate), BC not timed
     - not timed
     - stopped after 26 min
     - ``6889f9f``
   * - ``sfl_mdp``, default, first layout, not finished
     - 27,827 in synthesis
     - detailed routing stopped
     - 1,760 after the third iteration
     - +50.6 ps at WC after global routing (estimate), BC not timed
     - not timed
     - stopped after 2 h 20 min
     - ``862ac12``
   * - ``sfl_sq``, ``sq12``, first layout, not finished
     - 43,967
     - 42,861 in global routing, detailed routing stopped
     - 2,264 after the third iteration
     - +10.4 ps at WC after global routing (estimate), BC not timed
     - +18.8 ps at WC (estimate), BC not timed
     - stopped after 96 min
     - ``6ecc112``

Each of the first ten runs passes ``scripts/pnr_check.sh``. The other
rows are runs that did not reach the check, with the figures they had
when they stopped. Their slacks come from the flow's estimate after global
routing at WC and are not signoff figures. The ``sfl_cfg`` run
took 34 minutes because its detailed routing shared the machine with other
jobs (7 minutes on tree ``4c48892``). The RTL of ``sfl_amo``, ``sfl_agu``
and ``sfl_sq`` in tree ``d145031`` is that of this release. Earlier layouts
of ``sfl_amo`` and ``sfl_agu`` on tree ``4c48892``, before the snoop hold
budget, also passed. The first attempt at ``sfl_agu`` stopped in CTS at the
hold repair's buffer limit (see above). An earlier ``sfl_cfg`` run, with the
ports timed from the clock source (tree ``600281b``), also passed.

The layout of ``sfl_mdp`` (``make pnr PNR_TOP=sfl_mdp``, tree ``862ac12``)
took 20 minutes from synthesis to the end of clock tree synthesis. After
global routing the flow's estimate gave +50.6 ps of setup slack at WC.
Detailed routing left 10,955 violations after its first iteration and 1,952
after its second, 90 minutes after it started, and 1,760 after its third.
The run was stopped there after 2 hours 20 minutes on three cores. The
second layout (tree ``bbac5c7``, the RTL of this release) used the large
units' global routing setting. Detailed routing left 7,650, 1,265, 790 and 14
violations after its first four iterations and none after the fifth, and
the whole run took 31 minutes on five cores. The DTLB at 16 entries (tree
``6889f9f``, whose DTLB RTL is that of this release) needed seven
iterations, with 10,753 violations after the first and 4 after the fifth
and sixth.

The LQ at 8 entries (tree ``e962201``, whose LQ RTL is that of this
release) routed in five iterations, with 6,880 violations after the first
and none after the fifth.

The store buffer at 4 entries (tree ``bbdaba5``, with the drain that keeps
a partly written entry leading every offer, before the offer was built
from registers) routed in five iterations, with 8,676 violations after the first
and none after the fifth.

The first layout of the cache at 4 ways (tree ``62b2e60``) failed in the
floorplan. With the block's 2 um macro halo at 40% utilization, the power
grid left a channel on M2 between two macros that it could not repair
(PDN-0179). A floorplan-only trial of the same netlist at 30% utilization
with a 5 um halo passed the power grid, and a 10 um halo at 40% left too
little room for the cells (MPL-0065). A per-unit setting for the cache is
the next step, and no full layout has been run with it.

The second layout of the cache (tree ``9c64905``) placed it at 30%
utilization with a 5 um halo, a setting of ``syn/config.mk`` for this unit
alone. The floorplan and the power grid passed, and global routing finished
with no overflow and 1,231,732 um of wire. Setup at WC did not close. The
repair after clock tree synthesis left -131.4 ps and the repair after global
routing -143.2 ps (-579.3 ps in total), on 16 endpoints of the output port
``drain_accept_o``. These are port-to-port paths from a load pipe's ``e3_i``
through its tag compare and read way into the data banks' accept of the
drain word, timed against the 781 ps budgets at both ends. The unit
synthesis of the same RTL had given them +173.4 ps, so the layout adds about
316 ps to them, because at 30% the core is larger and the pins, the tag
compare and the 31 macros are far apart. Hold at WC also missed by -22.4 ps
on paths from ``drain_i`` into the write data of the data macros, because
the clock tree reaches the macros with 406 to 721 ps of latency (307 ps of
setup skew between two macros). The run was stopped when detailed routing
began, because it could no longer pass. This is the cache's second attempt,
and it is listed as a known issue with these figures. Closing the setup
paths needs a drain accept that no longer waits for the load's way, for
example one that refuses the drain word on any load of its bank, which
costs drain bandwidth and was not made for this release.

The third layout of the cache (tree ``d14180c``, before the load yield and
accept port changes above) passed the floorplan and the power grid. Setup
at WC was -182.3 ps after placement, -83.9 ps after clock tree synthesis
and -60.0 ps after global routing, on five endpoints: ``amo_wr_ready_o``
and ``drain_accept_o[0]`` from ``drain_i`` and ``drain_accept_o[2]`` and
``[3]`` from ``e3_i``. Hold was met. Detailed routing was stopped by the
kernel's out-of-memory killer at 10% of its first iteration, beside other
jobs.

The fourth layout (tree ``75c1ede``, the cache RTL of this release, with
the load yield and the accept ports above) had -34.3 ps after placement,
closed setup after clock tree synthesis and ended global routing at
-1.9 ps at WC on a data macro's input, with 435 hold buffers and hold met.
Detailed routing used 9.6 GB at 10% of its first iteration, then grew to
the machine's 24 GB within a minute and was stopped by the kernel, with no
other large job running. No signoff figure exists for the cache. Both runs
used ``make pnr PNR_TOP=sfl_dcache PNR_BUILD=ways4`` on four and five
cores.

No layout of any unit used an ECO or a metal change, so no such script or
patch exists.

The first layout of the MSHRs at 4 entries (``make pnr PNR_TOP=sfl_mshr
PNR_BUILD=mshr4``, tree ``6889f9f``) missed setup before detailed routing.
The repair after clock tree synthesis left -73.5 ps at WC and the repair
after global routing -90.3 ps, on 3 endpoints of the output port
``amo_miss_rsp_o``. These are port-to-port paths from the AMO's miss request
through the allocation to its response, timed against the 781 ps budgets
at both ends, and the unit synthesis had given them +28.3 ps. The run was
stopped when detailed routing began, because it could no longer pass.
A unit synthesis of the same RTL shows that the paths start at a load
pipe's ``miss_req_i`` rather than at the AMO request, because the atomics
unit is served last and its answer passes every other requester's line
compare, grouping and grant count. Answering the AMO from a register in the
next cycle was tried and left out of this release: it moved the worst path
to the load pipes' ``miss_rsp_o`` at +55.9 ps in synthesis, which the
layout would lose. A trial copy that left the writeback tracker's line
compares out of the allocation decision, which is not a working design,
reached only +111.8 ps. A fix that holds the read of such a miss until its
line's release is acknowledged changes how a miss is admitted, so it needs
a design review first.

That change was reviewed (row MS-1 of the design review record) and made,
together with an AMO miss that no longer joins the other requesters' groups
and takes the highest free MSHR. The tracker compare now feeds only the new
entry's registers, and the AMO's answer waits for no grant count.
``make synth SYNTH_TOP=sfl_mshr SYNTH_BUILD=mshr4`` gives these results:

.. list-table:: MSHR unit runs at 4 entries, before and after the change
   :header-rows: 1

   * - tree
     - cells
     - setup slack, WC
     - setup slack, BC
     - worst path, WC
   * - ``9c64905``, before
     - 53,963
     - -31.1 ps, 1 of 8,316 endpoints
     - +526.0 ps
     - ``miss_req_i`` of load pipe 1 to the MSHR number on
       ``amo_miss_rsp_o``
   * - ``c293d4a``, after
     - 54,079
     - +259.2 ps
     - +667.5 ps
     - ``own_miss_req_i`` through its line compares and load pipe 1's
       grant to the MSHR number on ``miss_rsp_o``
   * - ``422d684``, with the victim exclusion of row MS-2
     - 53,554
     - +255.7 ps
     - +671.8 ps
     - the same path as on ``c293d4a``

The run before the change gave 59.4 ps less than the +28.3 ps measured on
tree ``cd2baa1``, whose allocation logic is the same. On ``422d684`` the
AMO's answer has +363.2 ps and the worst path into a flop +754.8 ps. Every
port path now has more than the 150 ps that the first layout lost on these
paths, so a second layout is worth running. It has not been run yet.

The second layout of the MSHRs at 4 entries (tree ``1d5c5d6``, with the
allocation change of design review row MS-1 and the victim selection change
of MS-2, the MSHR RTL of this release) passed. Clock tree synthesis and
global routing left no negative slack. Detailed routing left 10,080, 1,044,
493 and 6 violations after its first four iterations and none after the
fifth,
and the run took 59 minutes on five cores beside a full-size synthesis and
the tests of other work. An earlier run of the same allocation without MS-2
(tree ``1c4868d``) also had no negative slack after global routing, and was
stopped in detailed routing when MS-2 was made.

The store buffer was laid out again at 4 entries on tree ``6f496b2``,
whose drain offer is built from registers (the store buffer RTL of this
release). Detailed routing left 9,946, 964, 627 and 9 violations after its
first four iterations and none after the fifth, and the run took 56
minutes on five cores beside the CI run of another copy.

The first layout of ``sfl_sq`` at 12 entries (``make pnr PNR_TOP=sfl_sq
PNR_BUILD=sq12``, tree ``6ecc112``, with the platform's global routing
settings) went the same way. Synthesis to the end of global routing took 25
minutes, and the flow's estimate after global routing gave +10.4 ps of
setup and +18.8 ps of hold slack at WC over 43,967 instances and 42,861
nets, with no routing overflow. Detailed routing on three cores took 17 to
28 minutes per iteration and left 15,265, 3,074 and 2,264 violations after
its first three iterations, at a peak of about 10 GB. The run was stopped
there, 96 minutes after it started, and was not timed at BC.

.. list-table:: Router violations of the first ``sfl_sq`` layout by layer
   :header-rows: 1

   * - after iteration
     - M1
     - M2
     - M3
     - M4 and above, vias
     - total
   * - first
     - 325
     - 11,895
     - 2,462
     - 583
     - 15,265
   * - third
     - 141
     - 1,523
     - 465
     - 135
     - 2,264

Most of the M2 violations are end-of-line keep-out, end-of-line spacing and
shorts between neighbouring wires. Global routing had loaded M2 to 44% and
M3 to 39% of their tracks and left M6 and M7 below 1%, and detailed
routing put 73% of the wire on M2 and M3 (205,801 of 282,726 um). The area
is not short: the placer's target density was 0.57 on a core at 40%
utilization, and global routing had no overflow. Global routing of the
same placement with 70% of M2 and 60% of M3 held back moved 58% of the M2
demand and 36% of the M3 demand to M4 to M7, with no overflow and 1% more
wire. The large units therefore use those settings (see the settings table
above), and the SQ layout was started again with them.

The second layout of ``sfl_sq`` at 12 entries, with these settings (tree
``d145031``), placed the same 43,967 instances. Global routing loaded M2 to
54% and M3 to 52% of their smaller shares, M4 to 37% and M5 to 28%, with no
overflow, and the flow's estimate gave +9.2 ps of setup and +21.5 ps of
hold slack at WC. Its first detailed routing iteration took 17 minutes and
left 10,439 violations (15,265 in the first layout), 7,591 of them on M2
(11,895) and 1,274 on M3 (2,462), while M4 rose from 380 to 917. The
second iteration took 14 minutes and left 1,572 violations (3,074 in the
first layout), 1,056 of them on M2, fewer than the first layout had after
its third. Most of those left on M2 were end-of-line keep-out
violations. Detailed routing ended with none, 53 minutes after it started
on three cores of the loaded machine, and the layout passed every check of
``scripts/pnr_check.sh`` (see the table above).

Gate-level checks
-----------------

The gate-level checks run on the synthesized netlist of one unit, named by
``GATE_TOP``, at the build list that the unit is laid out with. The netlist
of the whole LSU (about 880,000 cells at full size and 498,222 in the
smallest build) is too large to simulate here in reasonable time. Synthesize
the unit at its build first and then run both checks:

.. code-block:: sh

   make synth SYNTH_TOP=sfl_cfg
   make gate

   make synth SYNTH_TOP=sfl_sq SYNTH_BUILD=sq12
   make gate GATE_TOP=sfl_sq

``make gate-reset`` and ``make gate-test`` run one check each. Both read
``$(BUILD)/synth/results/asap7/<unit>/base/1_2_yosys.v`` unless you set
``GATE_NETLIST``, for example to the netlist of a layout run in
``$(BUILD)/pnr/<unit>-<build>/results/asap7/<unit>/base``. Note that
``make synth`` empties ``$(BUILD)/synth``, so only the unit synthesized last
has its netlist there. ``GATE_BUILD`` names the list in ``rtl/builds``. It
defaults to the unit's layout build in the table below. Each unit and build
has its own work folder, ``$(BUILD)/gate/<unit>-<build>``. The targets are
not part of CI.

The netlist must have been synthesized from ``GATE_TOP`` and ``GATE_BUILD``,
because its sizes are built in, and from the unit's RTL in your tree.
``make synth`` and the synthesis step of ``make pnr`` therefore write
``netlist_source.txt`` beside the netlist, with these lines:

.. list-table:: Netlist source record
   :header-rows: 1

   * - line
     - content
   * - ``top``
     - the synthesized unit
   * - ``build``
     - the build list in ``rtl/builds``
   * - ``sources``
     - a SHA-256 digest, cut to 16 digits, of the build list,
       ``rtl/sfl_pkg.sv``, every file in ``rtl/common`` and every file in the
       unit's folder (all of ``rtl`` for the LSU top)
   * - ``tree``
     - ``git describe --always --dirty`` at the start of the run

``scripts/netlist_source.sh`` writes the record, and both checks compute it
again from your tree with ``GATE_TOP`` and ``GATE_BUILD``. They fail when
the record is missing, or when its ``top``, ``build`` or ``sources`` line
differs. The ``tree`` line is only reported, so a netlist of an older tree
passes when the unit's sources are unchanged since.

.. list-table:: Gate-level checks
   :header-rows: 1

   * - target
     - simulator and cell models
     - pass condition
   * - ``make gate-reset``
     - Icarus Verilog with the PDK's own ASAP7 cell models and the macro
       simulation models, bench ``dv/gate/tb_reset_<unit>.sv``
     - Every flop and the reset start at X. After five cycles of reset,
       every control output is known in each of the 32 cycles that follow
       (650 for ``sfl_mdp``, whose outputs must also match the expected
       predictions).
   * - ``make gate-test``
     - Verilator on the one-LSU bench built with the list's parameters and
       defines, with the netlist in place of the unit's RTL and every other
       unit as RTL
     - the unit's top-level test passes on seed 1 (``GATE_SEED``)

.. list-table:: Units with gate-level checks
   :header-rows: 1

   * - ``GATE_TOP``
     - ``GATE_BUILD``
     - control outputs checked after reset
     - top-level test
   * - ``sfl_cfg``
     - ``default``
     - ``cfg_req_ready_o``, ``cfg_rsp_valid_o``, ``apply_ack_o``,
       ``apply_status_o``, ``active_cfg_o``, ``dispatch_stop_o``,
       ``flush_req_valid_o``, ``flush_pending_o``
     - ``cfg_smoke``
   * - ``sfl_amo``
     - ``default``
     - ``head_done_o``, ``amo_done_valid_o``, ``coh_req_valid_o``,
       ``miss_valid_o``, ``cbo_done_o``, ``lock_o`` and the valid bits of
       ``word_wr_o`` and ``busy_line_o``
     - ``amo_ops``
   * - ``sfl_agu``
     - ``default``
     - ``dispatch_ready_o``, ``disp_valid_o``, ``ld_issue_ready_o``,
       ``st_issue_ready_o``, ``tag_rd_valid_o`` and the valid bits of
       ``e2_o``
     - ``lsu_split``
   * - ``sfl_mdp``
     - ``default``
     - the valid bits of ``dep_o``, and the whole of ``dep_o`` where a
       dependence is expected
     - ``mdp_pair_trains``
   * - ``sfl_dtlb``
     - ``dtlb16``
     - ``sfence_ready_o``, ``walk_req_valid_o``, ``walk_fill_ready_o`` and
       the valid bits of ``e3_o`` and ``walk_done_o``
     - ``xl_sv39_pages``
   * - ``sfl_lq``
     - ``lq8``
     - ``lq_count_o``, ``replay_valid_o``, ``violation_valid_o``,
       ``mdp_train_valid_o``
     - ``lsu_random``
   * - ``sfl_sb``
     - ``sb4``
     - ``write_ready_o``, ``own_req_valid_o``, ``own_miss_valid_o``,
       ``cbo_valid_o``, ``empty_o``, the status of ``fwd_o``, the urgent,
       in-order and word valid bits of ``drain_o`` and the valid bits of
       ``release_evt_o`` and ``busy_line_o``
     - ``lsu_random``
   * - ``sfl_sq``
     - ``sq12``
     - ``sq_count_o``, ``replay_valid_o``, ``std_ready_o``,
       ``st_done_valid_o``, ``commit_empty_o``, ``sb_write_valid_o``,
       ``amo_head_valid_o``, the status of ``fwd_o`` and the valid bits of
       ``data_evt_o``, ``addr_evt_o``, ``drain_evt_o`` and ``order_block_o``
     - ``lsu_forward``
   * - ``sfl_mshr``
     - ``mshr4``
     - every valid, ready, accepted and count output: the accepted bits of
       the three miss responses, ``snoop_req_valid_o``, ``snoop_urgent_o``,
       ``victim_req_valid_o``, ``fill_wr_valid_o``, ``install_valid_o``,
       ``fill_error_o``, ``mshr_free_o``, ``busy_count_o``, the four L2
       channel valids and readies, ``bus_err_valid_o``, ``busy_ways_o``,
       ``release_credit_o``, ``release_space_o`` and the valid bits of
       ``snoop_wait_o``, ``snoop_stop_o`` and ``fill_done_o``
     - ``lsu_hit_miss``

In the reset check every valid, ready, event and count input is held idle
and every data input is held at X, so an X that leaks from a data bus into
control is caught. The pipe payloads into the DTLB, LQ, SB and SQ
(``e2_i``, ``e3_i`` and ``ld_result_i``) are X but for their valid bits.
The active configuration, the translation settings, the PMP configuration,
the PMA table and the LQ retire pointer are held at zero, the PMP addresses
at X and the queue-empty inputs at one. The ``sfl_amo`` and ``sfl_agu``
benches hold ``active_cfg_i`` at zero, so the AGU sees queue limits of zero
and keeps ``dispatch_ready_o`` at zero. The data outputs are reported with
their unknown bit count but do not fail the check. The LQ's
``prefetch_write_o`` is among them, because it is the bit of the entry that
the op in E3 names, so it follows the X index of an idle op. With the E3
payloads held at zero instead, a one-off run outside the check found it
known in all 32 cycles.

The ``sfl_mdp`` bench drives lookups and training instead, because the
valid bits of ``dep_o`` follow idle dispatch valids even without a reset.
It must see exactly the predictions below, each one cycle after its
dispatch:

.. list-table:: Predictor reset check
   :header-rows: 1

   * - cycles after reset
     - inputs
     - expected ``dep_o``
   * - 0 to 341
     - three loads a cycle, which look up all 1,024 SSIT entries
     - no dependence, because every SSIT entry is invalid
   * - 343 to 598
     - 64 trainings, one every 4 cycles, of a store in SSIT entry *s* and
       a load in entry 512 + *s*, for *s* from 0 to 63
     - no dependence
   * - 599 to 620
     - the 64 trained loads, three a cycle
     - no dependence, because no store of the 64 sets has been dispatched
       and every LFST entry is invalid
   * - 622 to 644
     - 8 times a store in slot 0 with its load in slot 1, and the load
       alone in the next cycle
     - both loads depend on that store, with the store's SQ pointer and
       each load's LQ index

Every field that the predictor does not read is X, and the kill and SQ
events are idle.

With the reset held at X instead of asserted, one-off runs outside the
check failed. In earlier runs each bench but that of ``sfl_mdp`` failed in
all 32 cycles. On the netlists below the ``sfl_cfg`` bench failed in all 32
again, with 7 of its 8 control outputs unknown, and the ``sfl_mdp`` bench
failed in 380 of its 650 cycles, which are exactly the cycles that follow
a lookup.

Pick another top-level test with ``GATE_TEST``. A unit without a reset bench
or a listed test cannot be checked, and both targets fail for it.

Verilator does not read the user-defined primitives of the PDK's cell
models, so ``make gate-test`` builds its cell models from the functions in
the ASAP7 Liberty files with Yosys. The netlist module is renamed
``<unit>_netlist``, and a shell with the unit's own name, parameters and
ports instantiates it. The shell is generated on every run into the work
folder from the unit's RTL by ``dv/tests/model/shell.awk``, the same script
that writes the benches' shell of the LSU library. It stops the simulation
at time zero when it is given parameters other than those built into the
netlist. The bench instantiates the LSU without parameters, so the target
copies ``rtl/top/sfl_lsu.sv`` into the work folder with the list's ``-G``
values as its defaults, passes the list's defines to Verilator, and gives
the test the same values as plusargs. A unit's parameters that the list sets
take its values in the shell too, so a top that passes other sizes down is
stopped by the shell. The netlist carries no assertions, so the unit's own
assertions do not run in this test.

Every check fails when the netlist, the build list, the unit's RTL, its
reset bench or test, Icarus Verilog 13, Yosys, Verilator or the ASAP7 cell
models or Liberty files are missing, and when the build list holds a line
other than the top's file list, a ``-G`` parameter or a define.

.. list-table:: Gate-level results
   :header-rows: 1

   * - unit, build and netlist
     - ``make gate-reset``
     - ``make gate-test``
   * - ``sfl_cfg``, default, 1,236 cells, ``make synth`` of tree
       ``278fe67``
     - passed, and no unknown bit on the two data outputs
     - ``cfg_smoke`` passed on seed 1 in 8,613 cycles (280 stores checked
       against the reference model, final memory compared, two way flushes
       with 128 and 86 WriteBacks, the first in 454 cycles, 67 snoops with a
       largest answer of 27 cycles)
   * - ``sfl_amo``, default, 5,479 cells, ``make synth`` of tree
       ``edec340``
     - passed. ``miss_req_o`` has 42 and ``word_wr_o`` 109 unknown bits,
       while their valid bits are 0.
     - ``amo_ops`` passed on seed 1 in 5,863 cycles (144 AMO results in two
       passes, the first in RVWMO and the second in TSO, 432 loads checked
       and 448 stores, AMO writes included, committed to the reference
       model, final memory compared, 16 snoops with a largest answer of 27
       cycles)
   * - ``sfl_agu``, default, 5,450 cells, ``make synth`` of tree
       ``0cc119d``
     - passed. ``disp_uop_o`` has 333, ``e2_o`` 342, ``tag_rd_index_o`` 12,
       ``lq_info_idx_o`` 12 and ``sq_info_idx_o`` 6 unknown bits, while the
       valids that qualify them are 0.
     - ``lsu_split`` passed on seed 1 in 4,903 cycles (1,675 loads and 1,325
       stores checked against the reference model, final memory compared,
       14 replays, 41 snoops with a largest answer of 27 cycles)
   * - ``sfl_mdp``, default, 27,827 cells and 3 macros, ``make synth`` of
       tree ``edec340``
     - passed, with every prediction as expected in all 650 cycles.
       ``dep_o`` has 39 unknown bits at the end, while its valid bits are 0.
     - ``mdp_pair_trains`` passed on seed 1 in 2,166 cycles (20 loads and
       22 stores checked against the reference model, final memory
       compared, one replay of the first pair and none after training)
   * - ``sfl_dtlb``, dtlb16, 44,994 cells, ``make synth`` of tree
       ``edec340``
     - passed. ``e3_o`` has 513 unknown bits, while its valid bits are 0.
     - ``xl_sv39_pages`` passed on seed 1 in 8,479 cycles with 16 DTLB
       entries (11 walks with at most 4 outstanding, 11 A updates, 1,764
       loads and 1,518 stores checked against the reference model, 89
       kills, final memory compared, 138 snoops with a largest answer of 27
       cycles)
   * - ``sfl_lq``, lq8, 35,337 cells, ``make synth`` of tree ``0cc119d``
     - passed. ``info_o`` has 70, ``prefetch_write_o`` 2, ``split_data_o``
       128 and ``mdp_train_sq_idx_o`` 6 unknown bits.
     - ``lsu_random`` passed on seed 1 in 22,890 cycles with an LQ of 8
       entries (2,793 loads and 2,265 stores checked against the reference
       model, 209 kills, 22 replays, final memory compared, 403 snoops with a
       largest answer of 27 cycles, 4 error responses from the L2 model)
   * - ``sfl_sb``, sb4, 39,817 cells, ``make synth`` of tree ``0cc119d``
     - passed. ``own_req_o`` has 49, ``own_miss_req_o`` 45 and ``cbo_o`` 42
       unknown bits, while their valids are 0.
     - ``lsu_random`` passed on seed 1 in 16,351 cycles with a store buffer
       of 4 entries (1,595 loads and 1,261 stores checked against the
       reference model, 152 kills, 67 replays, final memory compared, 332
       snoops with a largest answer of 26 cycles, 7 error responses from the
       L2 model)
   * - ``sfl_sq``, sq12, 42,823 cells, ``make synth`` of tree ``5cafb56``
     - passed. ``info_o`` has 36, ``replay_o`` 64, ``st_done_o`` 73 and
       ``pc_read_o`` 64 unknown bits.
     - ``lsu_forward`` passed on seed 1 in 2,373 cycles with an SQ of 12
       entries (220 loads and 156 stores checked against the reference
       model, final memory compared, 116 snoops with a largest answer of
       27 cycles, SQ forwarding load-to-use of 4 cycles)
   * - ``sfl_mshr``, mshr4, 52,997 cells, ``make synth`` of tree
       ``5cafb56``
     - passed. ``fill_wr_o`` has 256 and ``bus_err_line_o`` 42 unknown
       bits, while their valids are 0.
     - ``lsu_hit_miss`` passed on seed 1 in 1,301 cycles with 4 MSHRs (32
       ReadShared misses, 152 loads and 8 stores checked against the
       reference model, final memory compared, 32 snoops with a largest
       answer of 27 cycles)

Every reset check passed with every control output known in all 32 cycles
after reset (650 for ``sfl_mdp``). Every netlist in the table was
synthesized by ``make synth`` and carries a source record that matches this
release, so the RTL of each unit, its build list, the package and the
common modules are the same in the tree of its netlist as here. The cell
counts are the ASAP7 standard cell instances of the netlist.

The benches of ``make gate-test`` were built with ``SIM_OPT=-O0`` and
``SIM_JOBS=1``, most of them beside a layout run. The table gives the run
time of ``make gate GATE_TOP=<unit>``, which is nearly all spent in the
bench build, and that of the test alone.

.. list-table:: Gate-level run times
   :header-rows: 1

   * - ``GATE_TOP``
     - ``make gate``
     - test
   * - ``sfl_cfg``
     - 1,364 s
     - 15 s
   * - ``sfl_amo``
     - 996 s
     - 10 s
   * - ``sfl_agu``
     - 1,195 s
     - 9 s
   * - ``sfl_mdp``
     - 991 s (``make gate-test`` only)
     - 4 s
   * - ``sfl_dtlb``
     - 1,453 s
     - 19 s
   * - ``sfl_lq``
     - 913 s
     - 33 s
   * - ``sfl_sb``
     - 1,157 s
     - 31 s
   * - ``sfl_sq``
     - 1,028 s
     - 4 s
   * - ``sfl_mshr``
     - 1,159 s
     - 2 s

The largest process of a bench build took 5.2 GiB for ``sfl_mshr``,
4.9 GiB for ``sfl_dtlb``, 4.2 GiB for ``sfl_sq`` and 2.3 GiB for
``sfl_amo``. The first build of the ``sfl_mdp`` bench was stopped when the
machine ran out of memory beside a layout run, and the second passed.
