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
   * - every input but ``clk_i`` and ``rst_ni``
     - maximum 781 ps (30%), minimum 26 ps (1%)
     - The core and the L2 keep 30% of the cycle on their side of a port.
       The minimum is below the fastest flop clock-to-output at the fast
       corner (about 34 ps).
   * - every output
     - maximum 781 ps (30%), minimum -26 ps (-1%)
     - The receiver keeps 30% of the cycle. The minimum covers its hold time
       and the clock skew between the blocks.
   * - ``rst_ni``
     - false path
     - The reset is released by the core's reset synchronizer, which times it
       at the core level, where the reset tree is built.

Before placement the clock is ideal, there are no wire parasitics, and the
reset is one unbuffered net, so only data paths are timed. Hold slack is
reported but is not a pass criterion until the clock tree exists.

Results
-------

The figures below come from one run of ``make synth`` on the default build,
with the flow's hierarchical mode. The run was made on the design as it stood
before the last store-buffer and atomics changes of the same release, so the
store buffer's final drain selection is not in this netlist. Synthesis took
104 minutes on an eight-core machine that other jobs were loading, against
the aim of about an hour.

.. list-table:: Results of ``make synth``, default build
   :header-rows: 1

   * - result
     - value
   * - cells
     - 842,271 standard cells and 62 macros (32 ``fakeram_256x64``,
       27 ``fakeregfile_64x64``, 3 ``fakeregfile_128x64``)
   * - worst setup slack, WC
     - -1,761 ps, 21,582 of 85,693 endpoints violate
   * - worst setup slack, BC
     - +518 ps
   * - worst hold slack, WC and BC
     - +7.1 ps and -0.4 ps (two endpoints), before clock tree synthesis

.. list-table:: Cells, flops and slack by unit (``make synth``)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - setup slack, WC
     - setup slack, BC
     - worst path, WC
   * - ``u_lq``
     - 300,950
     - 25,014
     - -660 ps
     - +844 ps
     - SB head pointer to the LQ violation register
   * - ``u_sq``
     - 149,666
     - 17,437
     - +140 ps
     - +1,168 ps
     - SQ head to the SQ count
   * - ``u_sb``
     - 122,802
     - 10,859
     - -1,761 ps
     - +518 ps
     - SB head pointer through the drain selection back to the head
   * - ``u_dcache``
     - 96,273
     - 6,963
     - -1,155 ps
     - +805 ps
     - SB head pointer to the drain tracking register
   * - ``u_dtlb``
     - 75,612
     - 7,658
     - -700 ps
     - +617 ps
     - ``xlate_cfg_i`` to the walk slot owner
   * - ``u_mshr``
     - 63,521
     - 7,524
     - -231 ps
     - +1,073 ps
     - SB head pointer to the MSHR table
   * - ``u_mdp``
     - 27,316
     - 2,244
     - +986 ps
     - +1,470 ps
     - training register to the SSIT write data
   * - top, ``u_agu``, ``u_cfg`` and ``u_amo`` (flattened into the top)
     - 6,065
     - 485
     - +538 ps (``u_agu``), +1,336 ps (``u_cfg``)
     - +1,214 ps, +1,588 ps
     - kill to the E2 register; apply request to the flush state

The largest contributors are the load queue (its 64 by 64 age matrix, the
three store-address CAMs and the two lost-line CAMs), the store queue with
its two forwarding searches, and the store buffer, whose 1 KiB of data sits
in flops as the plan requires. Their size is what the plan expects for
structures searched every cycle. The store buffer's selection of up to four
drain words from sixteen entries, in program order under TSO and by epoch
under RVWMO, is the worst path, and it also feeds the cache's drain tracking,
the MSHR table and the LQ through the buffer's busy line. These paths fail by
up to 1.8 ns at the slow corner and must be pipelined in the RTL (register
the drain selection a cycle ahead of the array write). The DTLB's walk-slot
update from the translation inputs fails by 0.7 ns. No timing exception was
added and the clock was not relaxed. This is the first of the two timing
attempts, and the negative slack stands as a known issue.

To run synthesis without the hierarchical mode, set
``SYNTH_HIERARCHICAL=0`` on the command line. In the flat mode ABC receives
the whole design as one netlist and did not finish within an hour.
