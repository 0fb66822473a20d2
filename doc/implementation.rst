Implementation
==============

The core is synthesized for the ASAP7 PDK at its slow corner and timed against one 400 MHz clock. Layout
uses the stock OpenROAD-flow-scripts on the asap7 platform, reading the synthesized netlist, the same
constraints and the register-file macro. The tools behind each step, and their versions, are listed in
``tools/README.rst``. Every output goes to ``build/synth/`` or ``build/pnr/`` and is never committed.

Synthesis
---------

You run synthesis of the whole core with::

    make synth

It reads the packages, the common blocks and every unit folder of ``rtl/`` with ``rtl/include`` as the
include folder, and writes the netlist and its reports to ``build/synth/ksc_core/``. The run takes three to
six minutes on four threads. For quick feedback on one unit, you synthesize that module alone from its own
folder, the packages and the common blocks::

    make synth-unit UNIT=ksc_fma_pipe

``make synth-units`` does the same for every unit top in turn and writes one line per unit to
``build/synth/units.txt``. A unit that does not synthesize is listed as failed, and the target fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File in ``build/synth/<top>/``
     - Contents
   * - ``<top>.v``
     - gate-level netlist
   * - ``summary.txt``
     - cells, registers, area, worst setup slack and its path, the worst slack between registers, the
       slack of the layout estimate, the number of macros and the memory limit
   * - ``paths.rpt``, ``endpoints.rpt``
     - the ten worst setup paths in full and as one line each
   * - ``internal_path.rpt``, ``internal_endpoints.rpt``
     - the worst path from register to register in full, and the ten worst as one line each
   * - ``estimate.rpt``
     - the worst paths of the layout estimate
   * - ``cells.rpt``, ``area.rpt``, ``results.rpt``
     - cell usage and area
   * - ``synth.log``
     - the log

Three slack figures are reported, because they answer different questions. The worst setup slack times
the netlist as written, with wires estimated from the cell area and an ideal clock. The slack between
registers leaves out the port budgets of the constraints, which matter for a unit synthesized alone. The
layout estimate adds the port buffers, the clock tree and the buffering of wide nets that layout will do.
It is the closer figure where the netlist still drives a net of high fan-out from one small cell. None of
them replaces the timing after routing.

Hold is not timed by synthesis. It is checked and repaired in layout, at both corners.

Constraints
-----------

``syn/ksc_core.sdc`` holds the constraints of the core, in picoseconds as the ASAP7 libraries are. Unit
runs use the same file, so a unit's ports get the budgets of the core's ports.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock ``core_clk``
     - 2500 ps
     - ``clk_i``
   * - Virtual clock ``core_clk_io``
     - 2500 ps
     - reference of every port delay
   * - Clock uncertainty
     - 50 ps
     - both clocks, setup and hold
   * - Clock tree insertion delay
     - 700 ps (core), 250 ps (unit)
     - source latency of ``core_clk_io``, ideal latency of ``core_clk``
   * - Input delay, maximum and minimum
     - 1000 ps, 20 ps
     - every input but ``clk_i`` and ``rst_ni``
   * - Output delay, maximum and minimum
     - 1000 ps, 20 ps
     - every output
   * - Reset input
     - false path
     - from ``rst_ni``

The ports are timed against a virtual clock that arrives as late as the clock tree inside the core,
because the registers that drive and receive the ports are clocked by a tree of the same depth. Without it,
every input misses hold by the whole insertion delay once the tree is built, and every output loses that
much setup time. Before the tree exists, ``core_clk`` carries the same delay as an ideal latency, so
synthesis sees both clocks aligned. The value is set by ``KSC_CLOCK_INSERTION``, which ``make pnr`` gives
as 700 ps for the whole core and 250 ps for a unit (``PNR_CLOCK_INSERTION``). Both come from the trees that
trial runs of ``make pnr`` built (the core's about 760 ps at its deepest register, ``ksc_rf_bank``'s about
275 ps), so you must revise them when the tree changes.

The false path from ``rst_ni`` is the only timing exception. The reset is asserted asynchronously and
released through ``ksc_reset_sync`` inside the top, so the path from the port has no clock relation. The
synchronized reset that leaves the synchronizer is timed like any other register output, as a recovery and
removal check at every register it resets.

Libraries and macros
--------------------

Synthesis maps to the RVT standard cells of the slow corner (SS, 0.63 V, 100 C, NLDM), with the cells that
the platform keeps out of layout barred (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``). The Liberty file of the
register-file macro ``fakeregfile_128x64`` is read last, because the first library sets the time unit and
the macro library is in nanoseconds.

``ksc_ram_1r1w`` builds every array of more than 4,096 bits whose depth is a multiple of 128 from columns of
``fakeregfile_128x64``, 128 words of 64 bits with a bit write mask. The simulation model
``rtl/macros/fakeregfile_128x64.sv`` is for the simulator only and is never given to synthesis, so the
instance stays the Liberty cell. ``summary.txt`` counts the macro instances. An array built from registers
may hold at most 4,096 bits, and synthesis stops with an error at a larger one. ``SYN_MEMORY_MAX_BITS``
raises that limit for a trial run only, and ``summary.txt`` records the limit that was used.

Layout
------

You run layout with::

    make synth
    make pnr

``make pnr`` takes the netlist of ``build/synth/ksc_core/`` through the stock flow, from floorplan to
routed layout, and writes its results, reports and logs under ``build/pnr/`` (``results/asap7/ksc_core/base``
and so on). ``PNR_DESIGN=<module>`` lays out one unit instead, from the netlist of ``make synth-unit``.
Layout is run for a release and is not part of the per-landing checks.

``syn/config.mk`` holds the settings, in the flow's own variables.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - ``PLATFORM``
     - ``asap7``
   * - ``SYNTH_NETLIST_FILES``
     - the synthesized netlist, so the flow does not synthesize again
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_128x64`` from the platform
   * - ``CORNER``, ``CORNERS``
     - ``WC`` for repair, ``WC BC`` for timing
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's cells of that corner and the macro library, which has one corner only
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``, ``PLACE_DENSITY``
     - 40 %, 1, 2 um, 0.60
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``, because the macros have no layout of their own
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps

Results
-------

Every figure below is at the slow corner unless a corner is named, and was measured on the RTL as it stood
when the table was written. Rerun the named target to refresh a figure.

Synthesis
~~~~~~~~~

The units were measured by ``make synth-unit UNIT=<module>`` (all of them in one run of ``make
synth-units``), ``ksc_rf_bank`` by ``make synth-unit UNIT=ksc_rf_bank`` and the whole core by ``make synth``.
Slacks are in picoseconds. A unit's port paths carry the core's port budgets, so a path from an input to
an output of a unit has 450 ps, and its slack says little about that path inside the core.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 12 14 14 14

   * - Module
     - Cells
     - Area (um2)
     - Macros
     - Worst slack
     - Between registers
     - Layout estimate
   * - ``ksc_fma_pipe``
     - 86,773
     - 11,554
     - 0
     - 84
     - 571
     - 84
   * - ``ksc_int_pipe``
     - 69,380
     - 9,738
     - 0
     - 58
     - 58
     - 103
   * - ``ksc_collector``
     - 206,066
     - 31,068
     - 0
     - -462
     - 174
     - -442
   * - ``ksc_divergence``
     - 36,699
     - 6,933
     - 4
     - 136
     - 136
     - 4
   * - ``ksc_fetch``
     - 46,000
     - 7,487
     - 0
     - 130
     - 194
     - 17
   * - ``ksc_mem_pipe``
     - 160,951
     - 23,743
     - 3
     - -188
     - 56
     - 26
   * - ``ksc_regfile``
     - 77,828
     - 33,701
     - 80
     - -374
     - 18
     - -318
   * - ``ksc_rf_bank``
     - 11,638
     - 7,099
     - 20
     - 244
     - 674
     - 26
   * - ``ksc_safety``
     - 3,752
     - 535
     - 0
     - -249
     - 891
     - -323
   * - ``ksc_scheduler``
     - 15,884
     - 2,303
     - 0
     - 55
     - 870
     - 14
   * - ``ksc_scoreboard``
     - 18,873
     - 2,647
     - 0
     - 84
     - 2129
     - -8
   * - ``ksc_slot_manager``
     - 83,821
     - 11,180
     - 0
     - -224
     - 220
     - 14
   * - ``ksc_writeback``
     - 45,521
     - 6,527
     - 0
     - -477
     - 1276
     - -370
   * - ``ksc_core``
     - 811,805
     - 143,388
     - 87
     - -607
     - -607
     - -429

Layout
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Design
     - Target
     - Outcome
   * - ``ksc_fma_pipe``
     - ``make synth-unit UNIT=ksc_fma_pipe``, then ``make pnr PNR_DESIGN=ksc_fma_pipe``
     - Routed with no router violation. Worst setup slack 97 ps over both corners. Five endpoints miss hold,
       the worst (output ``rsp_o``, fast corner) by 1 ps.
   * - ``ksc_rf_bank``
     - ``make synth-unit UNIT=ksc_rf_bank``, then ``make pnr PNR_DESIGN=ksc_rf_bank``
     - After global routing, worst setup slack 34 ps and no hold violation. Detailed routing ends with
       1,056 violations, all within half a micron of a ``fakeregfile_128x64`` and most on M4 at its pins, and the final report stops
       because extraction refuses the faulty layout. OpenROAD's detailed router, run by hand on the same
       global routing, finished with no violation, so the fault lies with the router and not with the
       floorplan or the macro.
   * - ``ksc_scheduler``
     - ``make synth-unit UNIT=ksc_scheduler``, then ``make pnr PNR_DESIGN=ksc_scheduler``
     - Stops at pin placement, because its 9,222 port bits need more edge than a die at 40 % utilization
       has. The other units with thousands of port bits have the same limit, so layout unit by unit is
       not possible at this utilization.
   * - ``ksc_core``
     - ``make synth``, then ``make pnr``
     - Not completed. The floorplan (604 um square, 87 macros) and pin placement finish, but global
       placement was stopped twice by the host running out of memory, at a peak of 7.4 GB.

Not run
~~~~~~~

The following steps of a release are not run yet:

- layout of the whole core to a routed, clean result, and timing after routing at both corners;
- detailed routing around the macros by a router that closes on their pins;
- the proof that each routed netlist equals its RTL;
- the top-level test on the synthesized netlist, and the start from unknown values through reset;
- hold timing before layout, which synthesis does not check.
