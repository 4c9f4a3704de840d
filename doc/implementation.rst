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
``SYNTH_BUILD=min`` selects another list from ``rtl/builds``. The target is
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
     - ``results/asap7/sfl_lsu/base/1_synth.odb`` and ``1_2_yosys.v``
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
ends at an output port. The flow flattens the design, so a unit is the first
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

The results below are for the default build. In the RTL that was
synthesized, ``sfl_amo`` and ``sfl_mdp`` are still placeholders that tie their
outputs to zero, so the atomics path and the three SSIT register-file copies
are not in the netlist.

.. list-table:: Results of ``make synth``, default build
   :header-rows: 1

   * - result
     - value
   * - cell count
     - not measured
   * - macros
     - not measured
   * - worst setup slack, WC
     - not measured
   * - worst setup slack, BC
     - not measured
   * - worst hold slack, WC and BC
     - not measured
   * - five worst paths
     - not measured

No run of ``make synth`` has finished yet, so every result above is not
measured. In the flat mode of the flow, ABC receives the whole design as one
netlist of about 535,000 generic gates, and its timing-driven mapping ran for
more than an hour of CPU time without finishing. The hierarchical mode of the
flow maps each module above 1,000 gate equivalents on its own. You can select
it for one run with the environment:

.. code-block:: sh

   SYNTH_HIERARCHICAL=1 make synth
