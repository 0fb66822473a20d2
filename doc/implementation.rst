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
``make synth-resets`` counts, in the netlist of the last ``make synth``, the registers behind each reset
release stage.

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
released through ``ksc_reset_sync`` and the release stages (``ksc_reset_stage``, one per unit) inside the
top, so the path from the port has no clock relation. The data input of every stage is still low when the
port's reset rises, so that edge cannot upset a stage. The reset that leaves each stage is timed like any
other register output, as a recovery and removal check at every register of its unit.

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
an output of a unit has 450 ps, and its slack says little about that path inside the core. Every unit
meets 2.5 ns between registers. The negative worst slacks of the collector, the register file and the
writeback arbiter are port paths that the README lists under unit boundaries. The row of ``ksc_rf_bank``
is from an earlier run, because the bank has not changed since.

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
     - 212,860
     - 32,441
     - 0
     - -234
     - 219
     - -210
   * - ``ksc_divergence``
     - 40,711
     - 7,589
     - 4
     - 109
     - 115
     - 15
   * - ``ksc_fetch``
     - 46,000
     - 7,487
     - 0
     - 130
     - 194
     - 17
   * - ``ksc_mem_pipe``
     - 174,406
     - 25,972
     - 3
     - 46
     - 175
     - 19
   * - ``ksc_regfile``
     - 77,654
     - 33,310
     - 80
     - -43
     - 36
     - -32
   * - ``ksc_rf_bank``
     - 11,638
     - 7,099
     - 20
     - 244
     - 674
     - 26
   * - ``ksc_safety``
     - 4,235
     - 625
     - 0
     - 86
     - 937
     - 12
   * - ``ksc_scheduler``
     - 15,782
     - 2,312
     - 0
     - 70
     - 706
     - 19
   * - ``ksc_scoreboard``
     - 18,873
     - 2,647
     - 0
     - 84
     - 2129
     - -8
   * - ``ksc_slot_manager``
     - 80,580
     - 10,890
     - 0
     - -25
     - 106
     - 30
   * - ``ksc_writeback``
     - 66,024
     - 9,585
     - 0
     - -108
     - 160
     - -96
   * - ``ksc_core``
     - 887,549
     - 153,307
     - 87
     - -242
     - -242
     - 70

Worst paths of the whole core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ten worst endpoints of ``make synth`` (``endpoints.rpt``), slack in picoseconds. All of them end in the
memory pipe. The first family runs through the load-write arbitration of the writeback arbiter and
``ld_wr_ready_o``, the second through the collector's memory hand-off ``mem_in_o``.

.. list-table::
   :header-rows: 1
   :widths: 44 44 12

   * - Start point
     - End point
     - Slack
   * - ``u_writeback.g_pool[1].u_pool.entry_q[2388]``
     - ``u_mem_pipe.trk_count_q[52]``
     - -241.5
   * - ``u_collector.info_q[1736]``
     - ``u_mem_pipe.pend_q[64]``
     - -215.2
   * - ``u_collector.info_q[1736]``
     - ``u_mem_pipe.pend_q[65]``
     - -205.4
   * - ``u_writeback.g_pool[1].u_pool.entry_q[2388]``
     - ``u_mem_pipe.trk_count_q[53]``
     - -204.8
   * - ``u_writeback.g_pool[1].u_pool.entry_q[2388]``
     - ``u_mem_pipe.trk_count_q[51]``
     - -203.6
   * - ``u_collector.info_q[1736]``
     - ``u_mem_pipe.pend_q[110]``
     - -200.2
   * - ``u_collector.info_q[1736]``
     - ``u_mem_pipe.pend_q[158]``
     - -199.2
   * - ``u_collector.info_q[1736]``
     - ``u_mem_pipe.pend_q[246]``
     - -199.2
   * - ``u_collector.info_q[1736]``
     - ``u_mem_pipe.pend_count_q[4]``
     - -196.9
   * - ``u_collector.info_q[1736]``
     - ``u_mem_pipe.pend_count_q[1]``
     - -196.9

The total negative slack of the same run is -33,964 ps. The worst path of the layout estimate has 69.6 ps,
from ``u_slot_manager.warp_init_q[70]`` to ``u_slot_manager.u_barrier.wait_q[10]``.

Reset release
~~~~~~~~~~~~~

Registers with an asynchronous reset behind each release stage, counted in the netlist of ``make synth``
by ``make synth-resets``, which follows each reset pin back through buffers and inverters to its register
or port. The two synchronizer registers and the twelve stages themselves
are reset from ``rst_ni``. Before the release stages, one synchronized reset net drove 42,720 registers.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Unit
     - Stage
     - Registers
   * - ``ksc_fetch``
     - ``g_reset[2]``
     - 10,854
   * - ``ksc_slot_manager``
     - ``g_reset[1]``
     - 8,722
   * - ``ksc_mem_pipe``
     - ``g_reset[10]``
     - 8,665
   * - ``ksc_divergence``
     - ``g_reset[7]``
     - 4,621
   * - ``ksc_scheduler``
     - ``g_reset[4]``
     - 2,366
   * - ``ksc_scoreboard``
     - ``g_reset[3]``
     - 2,176
   * - ``ksc_safety``
     - ``g_reset[0]``
     - 669
   * - ``ksc_writeback``
     - ``g_reset[11]``
     - 644
   * - ``ksc_collector``
     - ``g_reset[6]``
     - 333
   * - ``ksc_regfile``
     - ``g_reset[5]``
     - 256
   * - ``ksc_fma_pipe``
     - ``g_reset[9]``
     - 85
   * - ``ksc_int_pipe``
     - ``g_reset[8]``
     - 52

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
