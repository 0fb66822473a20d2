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
     - every input but ``clk_i``
   * - Output delay, maximum and minimum
     - 1000 ps, 20 ps
     - every output
   * - Reset input
     - false path
     - from ``rst_ni``, where the design holds ``u_reset_sync`` (the core)

The ports are timed against a virtual clock that arrives as late as the clock tree inside the core,
because the registers that drive and receive the ports are clocked by a tree of the same depth. Without it,
every input misses hold by the whole insertion delay once the tree is built, and every output loses that
much setup time. Before the tree exists, ``core_clk`` carries the same delay as an ideal latency, so
synthesis sees both clocks aligned. The value is set by ``KSC_CLOCK_INSERTION``, which ``make pnr`` gives
as 700 ps for the whole core and 250 ps for a unit (``PNR_CLOCK_INSERTION``). Both come from the trees that
trial runs of ``make pnr`` built (the core's about 760 ps at its deepest register, ``ksc_rf_bank``'s about
275 ps).

Layout times each corner in a timing mode of its own, which holds its own copy of these constraints, and
from the floorplan on the virtual clock of each mode takes the arrival of the unit's tree at that corner
(``syn/corner_modes.tcl``, ``tools/README.rst``). A neighbour at the fast corner is clocked by a fast tree
too, so a port path is compared with a neighbour at its own corner. The latency keeps the spread between
the soonest and the latest register of the unit, which is pessimistic for a path from an input to an
output.

The false path from ``rst_ni`` is the only timing exception. The reset is asserted asynchronously and
released through ``ksc_reset_sync`` and the release stages (``ksc_reset_stage``, one per unit) inside the
top, so the path from the port has no clock relation. The data input of every stage is still low when the
port's reset rises, so that edge cannot upset a stage. The reset that leaves each stage is timed like any
other register output, as a recovery and removal check at every register of its unit. A unit has no
synchronizer, and its ``rst_ni`` stands for the reset of its release stage, so in a unit run the exception
is left out and the reset is timed from the port like a data input.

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

The core has about 830,000 cells, so it is laid out unit by unit, as the requirements allow past 40,000
cells. Every unit is taken from the same ``syn/config.mk`` and ``syn/ksc_core.sdc``. You lay out one unit,
from its own synthesis to the checks of the routed result, with::

    make pnr-unit PNR_DESIGN=ksc_scoreboard

``make pnr-units`` does the same for every unit in ``PNR_UNITS``, one at a time, and then prints one line
per unit. The register file is laid out as one of its four banks (``ksc_rf_bank``), which holds its 20
macros. ``make pnr`` lays out a netlist that synthesis has already written, ``ksc_core`` by default.
Layout is run for a release and is not part of the per-landing checks. It runs on two threads
(``PNR_CORES``), and its results, reports and logs go under ``build/pnr/`` (``results/asap7/<unit>/base``
and so on).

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
     - ``WC``, the libraries that the flow reads, and no corner list of the flow's own
   * - ``PNR_CORNERS``
     - ``WC BC``, one timing mode and scene each, set up by every step that times the design
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's cells of that corner and the macro library, which has one corner only
   * - ``DIE_AREA``, ``CORE_AREA``
     - a square computed from the cell area and the port bits (below), with a 2 um margin
   * - ``IO_PLACER_H``, ``IO_PLACER_V``
     - ``M4 M6`` and ``M5 M7``, two pin layers on each edge
   * - ``PLACE_DENSITY``
     - 0.60
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``, because the macros have no layout of their own
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
   * - ``POST_CTS_TCL``, ``PNR_HOLD_BUFFER_PERCENT``
     - ``syn/repair_hold.tcl``, a second hold repair after the clock tree with up to 50 % more cells as
       buffers

Die size
~~~~~~~~

The config reads the cell area from the unit's ``summary.txt`` and counts the port bits of its netlist
(``syn/port_bits.awk``). The core is a square at 40 % utilization (``PNR_UTILIZATION``). Where the edges of
that die cannot hold every pin at 0.08 um of edge each (``PNR_PIN_EDGE``), the die grows until they can.
Two layers at two tracks apart give about 0.055 um per pin, so a third of the places stay free for the
corners and for access. The side is rounded up to a whole number of rows.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 15 30

   * - Unit
     - Port bits
     - Cell area (um2)
     - Die side (um)
     - Set by
   * - ``ksc_scoreboard``
     - 4,297
     - 2,647
     - 86.1
     - port bits
   * - ``ksc_scheduler``
     - 9,226
     - 2,312
     - 184.7
     - port bits
   * - ``ksc_rf_bank``
     - 3,529
     - 7,099
     - 137.2
     - cell area

Routing at the macros
~~~~~~~~~~~~~~~~~~~~~

The flow's own detailed router does not close on the pins of ``fakeregfile_128x64`` (``tools/README.rst``
records the failure). For a netlist that contains a macro, ``make pnr`` therefore stops the flow after
global routing, writes the global routing as DEF, routes it with OpenROAD's ``detailed_route`` and its
guides (``syn/detail_route.tcl``), reads the routed DEF back (``syn/read_route.tcl``), mends it there
(below) and lets the flow go on. Only detailed routing changes hands. ``PNR_MACRO_STANDIN=0`` routes such
a unit like any other, to check the flow's own router again.

The macro has 213 pins, each a 24 nm square on M4 at its left or right edge, on every third M4 track. M1
to M3 are blocked over the whole macro and M4 from 0.1 um inside each edge, and the macro's own power
stripes on M4 begin 0.048 um inside. The macro placer puts every macro on the M4 tracks, so each pin is
reached by an M4 stub that leaves the macro on the pin's track. No via can land on the pins of both edges,
because the edges are 8.336 um apart, which is no whole number of M5 pitches (0.048 um). OpenROAD's router
finds planar access for all 3,570 macro pins of ``ksc_rf_bank`` and via access for none.

OpenROAD's router and its ``drt::check_drc`` skip the minimum area rule for any polygon that contains
part of a pin, so a stub can end with the pin and its wire under the 0.002 um2 that M4 needs. The flow's
own checker counts such a polygon as a violation, and an earlier layout of ``ksc_rf_bank`` had seven. The
flow's router therefore mends the routing once it is read back, through the hook that ``tools/tools.mk``
names (``PNR_MEND_ROUTE_TCL``). It first mends each violation in place, then takes out the wires of any net
that still has one and routes that net again. ``5_2_read_route.log`` names those nets and gives the count
of violations left. Metal added by hand does not serve here. A patch that continues the pin into the
macro comes too near the power stripes, and one that lengthens the stub beyond its via was blocked by a
neighbouring wire at four of the seven pins.

Detailed routing of ``ksc_rf_bank`` takes about 40 minutes on three threads, and the steps after it take
about one. ``make pnr`` keeps a ``5_2_route.def`` that is newer than the global routing, so after a change
of the later steps you rerun them alone with::

    make pnr PNR_DESIGN=ksc_rf_bank PNR_CORES=3

``make pnr-unit`` deletes the unit's results first and always routes again.

Every path into a data, address or enable pin of the macro needs more than 100 ps at the fast corner,
because the macro's Liberty asks 50 ps of hold and the constraints add 50 ps of uncertainty. The flow's
hold repair stops at a buffer count of 20 % of the instances, which ``ksc_rf_bank`` reaches both after the
clock tree and after global routing. ``syn/repair_hold.tcl`` repairs hold once more after the clock tree
with a cap of ``PNR_HOLD_BUFFER_PERCENT`` and legalizes the new buffers.

``ksc_writeback`` reaches the same limit without macros. Its hold repair found 19,943 endpoints missing
hold after the clock tree, most of them enabled registers that feed themselves and pool registers loaded
from the ports. Without the second repair its layout missed hold at the fast corner by 6.5 ps
(``make pnr-unit PNR_DESIGN=ksc_writeback``). With it, 22,013 buffers were added after the clock tree, and
global routing was left with 3,786 endpoints, which it repaired within the limit.

Checks of the layout
~~~~~~~~~~~~~~~~~~~~

After the flow, ``syn/layout_checks.tcl`` reloads the final database with the extracted parasitics, splits
the timing into the modes of the corners as the flow does, and writes
``reports/asap7/<unit>/base/7_checks.rpt``. It stops with an error when a corner has no scene of its own. It holds the cells and their area (fill and tap cells
left out), the die, the worst setup and hold slack at each corner with its endpoint, the signal nets of two
or more pins that have no wire, and the number of design-rule violations found by checking the final
database again (``7_drc.rpt``). ``syn/pnr_report.py`` reads these reports and prints one line per unit::

    make pnr-report

A unit passes when no slack is negative and it has no violation and no unrouted net. The script fails on a
missing report, a line that it cannot parse, a missing figure or a unit that does not pass, and prints the
reason on the unit's line.

Two more checkers judge the design rules of a finished unit::

    make pnr-drc PNR_DESIGN=ksc_rf_bank

OpenROAD's ``drt::check_drc`` reads the final layout as DEF (``syn/final_drc.tcl``, report
``7_drc_openroad.rpt``), and KLayout runs the platform's deck ``asap7.lydrc`` on the final GDS (report
``7_drc_klayout.lyrdb``). The GDS holds no layout of the register-file macros, so KLayout sees their pins
only where the routing draws them. The target fails when either checker leaves no report, and is not part
of ``make pnr-report``.

``syn/final_drc.tcl`` checks the die in boxes of ``PNR_DRC_BOX`` um (40 by default), because a check
of the whole die at once held more than 10 GB for ``ksc_rf_bank`` and was stopped for lack of memory. Each
check splits its box into tiles of 7 by 7 routing cells and reads the shapes of each tile only 2 um beyond
its edges. A wire that leaves that margin is cut there, and its
cut end can be reported as a spacing, end-of-line or width violation, which no tile that holds the place
in full finds. On ``ksc_rf_bank`` every one of the 123 violations of an earlier layout lay on such a
margin, on lines about 4 um apart. The script therefore checks each reported place again in a box of its
own, which runs only the tiles that hold it, and counts a violation only when that check finds it again.
It prints these counts:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Line
     - Count
   * - ``drc_boxes``
     - boxes checked
   * - ``drc_markers_whole``
     - violations found in the boxes, each counted once
   * - ``drc_markers_unconfirmed``
     - of these, the ones that the check of their own box does not find
   * - ``drc_violations``
     - the ones found again, the figure that counts

``7_drc_openroad_confirmed.rpt`` lists every violation of the whole check with its outcome. A violation
that was placed on purpose in a copy of a routed layout was found again by the box check.

Equivalence
-----------

You prove a routed unit netlist equal to its RTL with::

    make eq-unit PNR_DESIGN=ksc_scoreboard

It writes a flat reference of the unit from the same sources that synthesis reads, copies the routed
netlist ``6_final.v`` beside it, and runs the equivalence check in ``build/eq/<unit>/``. The register-file
macros are compared at their pins. Registers may be merged, copied or moved (mode ``replace``), and an
unknown value of the reference may take any value. Only a proof passes. A difference, an undecided proof and
a run that ends on its time limit (``EQ_WALL_S``, one hour) all fail the target.

Gate-level simulation
---------------------

The synthesized netlist of the whole core runs in the simulator with the PDK's cell models, their timing
left out, and the simulation model of the register-file macro::

    make synth
    make gl-smoke
    make gl-reset-x

``make gl-smoke`` runs the top-level smoke test on the netlist, and ``GL_TEST=<test>`` runs another of the
top-level tests. ``make gl-reset-x`` runs ``dv/gl/ksc_reset_x_tb.sv``, which starts the netlist with every
register unknown, holds the reset for 16 cycles with all inputs idle and then checks every valid, ready,
interrupt and status output for unknown bits in each of the 200 cycles after the reset ends. The outputs
checked are ``launch_ready_o``, ``done_valid_o``, ``icache_req_valid_o``, ``icache_rsp_ready_o``,
``mem_req_valid_o``, ``mem_rsp_ready_o``, ``pready_o``, ``pslverr_o``, ``fault_status_o``, ``irq_o`` and the
``valid`` bit of each ``retire_o`` entry. The logs go to ``build/gl/``.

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
is from an earlier run, because the bank has not changed since. The rows of ``ksc_fetch``,
``ksc_safety``, ``ksc_scoreboard`` and ``ksc_slot_manager`` were measured alone after their port paths were
registered, with the constraints as they stood before the reset input of a unit was timed as a data input,
and before synthesis aimed at 88% of the period (``tools/README.rst``). The row of ``ksc_core`` is from
``make synth`` with that aim, on the RTL of commit 325d643, which is the RTL of this release of the
documents. On commit 47563e6 the same aim gave -33 ps and the default aim -332 ps (layout estimate 5 ps,
153,994 um2).
The scoreboard grew by a third, because it checks both possible next heads of every warp. The slot manager
misses its worst slack by 60 ps on a path from ``store_pending_i`` through the barrier counts to
``u_barrier.wait_q``, which its change did not touch. The same module before the change met with 7.6 ps,
so the figure moves by that much from one netlist to the next, and the unit does not meet the target now.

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
     - 41,108
     - 7,627
     - 4
     - 198
     - 198
     - 18
   * - ``ksc_fetch``
     - 51,657
     - 8,032
     - 0
     - 112
     - 611
     - 30
   * - ``ksc_mem_pipe``
     - 169,339
     - 25,751
     - 3
     - 51
     - 116
     - 13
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
     - 4,202
     - 623
     - 0
     - 129
     - 755
     - 12
   * - ``ksc_scheduler``
     - 15,782
     - 2,312
     - 0
     - 70
     - 706
     - 19
   * - ``ksc_scoreboard``
     - 27,604
     - 3,571
     - 0
     - 385
     - 1789
     - 247
   * - ``ksc_slot_manager``
     - 76,379
     - 10,544
     - 0
     - -60
     - 103
     - 3
   * - ``ksc_writeback``
     - 66,024
     - 9,585
     - 0
     - -108
     - 160
     - -96
   * - ``ksc_core``
     - 904,417
     - 154,737
     - 87
     - 74
     - 74
     - 71

Worst paths of the whole core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ten worst endpoints of ``make synth`` (``endpoints.rpt``) on the RTL of commit 325d643, slack in
picoseconds. Every endpoint meets 2.5 ns, and the total negative slack is zero. The worst paths run inside
the memory pipe, from the coalescer's remaining-lane register to its state, and inside the collector, from
a unit's operand information through the bank read arbitration to its wait flags.

.. list-table::
   :header-rows: 1
   :widths: 44 44 12

   * - Start point
     - End point
     - Slack
   * - ``u_mem_pipe.u_coalescer.remaining_q[64]``
     - ``u_mem_pipe.u_coalescer.state_q[5]``
     - 74.2
   * - ``u_mem_pipe.u_coalescer.remaining_q[64]``
     - ``u_mem_pipe.u_coalescer.state_q[4]``
     - 93.0
   * - ``u_mem_pipe.u_coalescer.remaining_q[64]``
     - ``u_mem_pipe.line_last_q``
     - 115.9
   * - ``u_collector.info_q[995]``
     - ``u_collector.wait_q[2]``
     - 138.8
   * - ``u_collector.info_q[995]``
     - ``u_collector.wait_q[5]``
     - 155.4
   * - ``u_collector.info_q[995]``
     - ``u_collector.wait_q[4]``
     - 162.7
   * - ``paddr_i[7]``
     - ``u_safety.static_error_q``
     - 171.0
   * - ``u_mem_pipe.u_coalescer.remaining_q[96]``
     - ``u_mem_pipe.u_coalescer.state_q[7]``
     - 176.4
   * - ``u_collector.info_q[995]``
     - ``u_collector.wait_q[20]``
     - 181.0
   * - ``u_collector.info_q[1740]``
     - ``u_collector.wait_q[0]``
     - 185.3

The worst path of the layout estimate has 71.0 ps, from the port ``paddr_i[7]`` to
``u_safety.static_error_q``. Earlier runs of the day missed 2.5 ns on three families of paths, each now
closed: the divergence unit's stage register to its exited flags (-33 ps on commit 47563e6), the
writeback's pool entries through the load-write arbitration to the memory pipe's tracker counts (-394 ps
on commit 86aff34 with the default aim), and the collector's bank read arbitration (-332 ps on commit
47563e6 with the default aim).

Reset release
~~~~~~~~~~~~~

Registers with an asynchronous reset behind each release stage, counted in the netlist of ``make synth``
(RTL of commit 325d643) by ``make synth-resets``, which follows each reset pin back through buffers and inverters to its register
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
     - 8,727
   * - ``ksc_mem_pipe``
     - ``g_reset[10]``
     - 8,672
   * - ``ksc_divergence``
     - ``g_reset[7]``
     - 4,622
   * - ``ksc_scheduler``
     - ``g_reset[4]``
     - 2,366
   * - ``ksc_scoreboard``
     - ``g_reset[3]``
     - 2,208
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

The units below were laid out by ``make pnr-unit PNR_DESIGN=<unit>`` with the flow of commit 7b12d4a,
which times each corner in its own mode, and checked by ``make eq-unit PNR_DESIGN=<unit>``.
``ksc_scoreboard`` and ``ksc_scheduler`` were run on the RTL of commit 43989f5. ``ksc_rf_bank`` keeps the
layout of the RTL of commit 0c40944 and the flow of commit 9b5b454, which had one port latency for both
corners, and its row was timed again on that layout by ``make pnr-checks PNR_DESIGN=ksc_rf_bank`` with the
modes of commit 7b12d4a. Its hold repair therefore never saw the modes. The line of each unit is
printed by ``make pnr-report``. Slacks are in picoseconds, WC is the slow corner and BC the fast one. A
unit's ports carry the core's port budgets (``syn/ksc_core.sdc``).

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 8 8 8 8 8 6 6 16

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Die (um)
     - DRC
     - Unrouted
     - Equivalence
   * - ``ksc_scoreboard``
     - 21,929
     - 2,909
     - 23.8
     - 65.8
     - 239.5
     - 20.4
     - 86
     - 0
     - 0
     - proved
   * - ``ksc_scheduler``
     - 29,734
     - 3,448
     - 50.0
     - 63.2
     - 732.5
     - 17.9
     - 185
     - 0
     - 0
     - proved
   * - ``ksc_rf_bank``
     - 25,172
     - 8,416
     - 91.3
     - 35.7
     - 261.9
     - -11.0
     - 137
     - 7
     - 0
     - proved, 20 macros at their pins

``ksc_scoreboard`` and ``ksc_scheduler`` meet every layout target. Their worst paths are:

.. list-table::
   :header-rows: 1
   :widths: 20 16 32 32

   * - Unit
     - Check
     - Start point
     - End point
   * - ``ksc_scoreboard``
     - setup WC
     - ``head_i[428]``
     - ``hazard_free_o[3]``
   * - ``ksc_scoreboard``
     - hold BC
     - ``pred_pend_q[42]``
     - ``pred_pend_q[42]``
   * - ``ksc_scheduler``
     - setup WC
     - ``part_cfg_i[220]``
     - ``issue_q[0]``
   * - ``ksc_scheduler``
     - hold BC
     - ``reclaimed_q[10]``
     - ``reclaimed_o[10]``

In each mode the virtual clock follows the tree of that corner. Before, one latency spanned both corners (about 90 to 240 ps for ``ksc_rf_bank``), so a hold check at a
port compared a fast-corner path with a slow-corner neighbour, and hold repair stopped at its buffer limit.
With the modes, hold repair of ``ksc_scheduler`` found 2,150 endpoints after the clock tree and 467 after
global routing, and closed them within its limit. Both units came out smaller than with one latency
(24,486 and 37,514 cells before), because they needed fewer hold buffers.

``ksc_rf_bank`` has not been laid out again with the modes, because its detailed routing alone takes about
50 minutes. Timed with the modes, its old layout has no port path that misses hold, and its worst hold
path at the fast corner is a path between registers (``addr_q[11]`` to ``dec_q[11]``, -11.0 ps), which was
hidden behind the port misses of -89.5 ps before. Whether hold repair closes it in a new layout has not
been tried.

``ksc_rf_bank`` was routed at the macros by the stand-in router, which reported no violation. The
checkers disagree on the result:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Checker
     - Violations
     - Kinds
   * - The router's own count at the end of detailed routing
     - 0
     -
   * - Check of the final database (``make pnr-checks``)
     - 7
     - Min Area on M4, each a short stub between a macro data pin (``wdata_in``) and its via
   * - OpenROAD's ``drt::check_drc`` on ``6_final.def`` (``make pnr-drc``)
     - 123
     - 76 end-of-line keep-out, 19 metal spacing, 16 corner spacing, 10 end-of-line spacing, 2 minimum
       width, 81 of them on M3 and 30 on M4, and no Min Area
   * - KLayout with the platform's deck on ``6_final.gds`` (``make pnr-drc``)
     - not known
     - stopped unfinished after 13 minutes, still in the rules of the layers below metal

OpenROAD's check finds the same 123 on ``5_2_route.def``, the router's own output, so they are not made
by the steps after routing, and the router and the check of the same OpenROAD do not agree on its own
layout. The platform's KLayout deck has no minimum-area rule for any metal layer, so even a finished run
cannot judge the seven Min Area stubs. None of the counts has been traced to its cause, so the routing of
``ksc_rf_bank`` at its macros is not yet shown to be clean. The same unit routed by the flow's own router
(``PNR_MACRO_STANDIN=0``) was left with 4,305 violations, 4,252 of them within 0.5 um of a macro, and
extraction refused it.

``ksc_scoreboard`` took 79 s and ``ksc_scheduler`` 122 s of flow on two threads. ``ksc_rf_bank``'s
detailed routing took 52 minutes on two threads on a loaded host, and the rest of its flow under two
minutes. Each equivalence proof took one to two minutes. The reset input of a unit is timed like a data
input, except in the row of ``ksc_rf_bank``, whose layout predates that change.

``ksc_fma_pipe`` was laid out by ``make pnr PNR_DESIGN=ksc_fma_pipe`` with the earlier settings (a die at
40 % utilization and a fixed port clock). It was routed with no router violation and 185 ps of setup slack
over both corners, and 68 endpoints missed hold, the worst (output ``rsp_o``, fast corner) by 6 ps.

As a trial of ``make pnr-units`` itself, ``make pnr-units PNR_UNITS=ksc_safety`` was run on the same RTL
with the flow of commit 2530f32. ``ksc_safety`` met every target (5,911 cells, 725 um2 on a 42 um die,
setup 74.6 ps and hold 44.4 ps at WC, setup 246.4 ps and hold 18.4 ps at BC, no violation, no unrouted
net) in 84 s, and ``make eq-unit PNR_DESIGN=ksc_safety`` proved it equal to its RTL. The safety manager's
RTL is still changing, so this figure holds only for that commit.

The die of ``ksc_scheduler`` is set by its 9,226 port bits, of which ``head_i`` (32 instruction-buffer
heads of 124 bits) holds 3,968. The scoreboard reads the same heads. The die is then 185 um square for
3,448 um2 of cells (10 % utilization).

Gate level
~~~~~~~~~~

The whole core was synthesized by ``make synth`` on the RTL of commit 325d643 (904,417 cells, 155,676
registers, 87 macros) and simulated at gate level. The same three runs had passed on the netlist of commit
0c40944 before the reset release stages, in 13, 61 and 8 s.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Target
     - Outcome
   * - Smoke test
     - ``make gl-smoke``
     - Passed: one launch, 12 retires checked, 4 s of wall time.
   * - Random test ``random_1``
     - ``make gl-smoke GL_TEST=random_1``
     - Passed: 12 launches, 923 retires checked, 17 s of wall time.
   * - Reset from unknown values
     - ``make gl-reset-x``
     - Passed: no control output held an unknown bit in the 200 cycles after reset (2 s of wall time).

As a probe of the reset check, the same testbench with the reset never asserted was run once on a copy.
It failed with 2,200 unknown samples (``irq_o`` and the ``retire_o`` valid bits among them), so the check
sees an output that reset does not set. Gate-level simulation of the whole core takes seconds to a minute
per test, so it is not the limit on how many tests can run.

Not run
~~~~~~~

The following steps of a release have not been run on the present flow:

- layout of the units whose RTL changed for timing and throughput (``ksc_fma_pipe``, ``ksc_int_pipe``,
  ``ksc_slot_manager``, ``ksc_fetch``, ``ksc_collector``, ``ksc_writeback``, ``ksc_safety``,
  ``ksc_divergence``, ``ksc_mem_pipe`` and the register file around its banks), and so their equivalence
  after routing, and a new layout of ``ksc_scoreboard``, whose hazard check is now registered;
- layout of the whole core, whose global placement ran out of memory on this host in an earlier trial
  (604 um square floorplan, 87 macros, stopped at a peak of 7.4 GB);
- the other top-level tests at gate level, and gate-level runs of the routed unit netlists;
- hold timing before layout, which synthesis does not check.
