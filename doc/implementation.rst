Implementation
==============

The core is synthesized for the ASAP7 PDK at its slow corner and timed against one 400 MHz clock. Layout
uses the stock OpenROAD-flow-scripts on the asap7 platform, reading the synthesized netlist, the same
constraints and the register-file macro. The tools behind each step, and their versions, are listed in
the Tools document. Every output goes to ``build/synth/`` or ``build/pnr/`` and is never committed.

Synthesis
---------

You run synthesis of the whole core with::

    make synth

It reads the packages, the common blocks and every unit folder of ``rtl/`` with ``rtl/include`` as the
include folder, and writes the netlist and its reports to ``build/synth/ksc_core/``. The run takes three to
six minutes on four threads. The target prints ``summary.txt`` and fails when the worst setup slack there
is negative, or when the summary has no such line. For quick feedback on one unit, you synthesize that
module alone from its own folder, the packages and the common blocks::

    make synth-unit UNIT=ksc_fma_pipe

A unit top alone takes the parameters that ``ksc_core`` gives it at its default of two sub-cores, which
``syn/syn.mk`` lists as ``SYN_PARAMS_<unit>`` (``SubCores=2`` for ``ksc_safety``). ``summary.txt`` records
them, and ``make eq-unit`` writes the reference of the unit with the same parameters.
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
       slack of the layout estimate in the top's own section and, apart from it, in the worst section of a
       module that synthesis kept whole, each with its path, the number of macros and the memory limit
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

Unit boundary check
-------------------

You check the rule of Architecture, Unit boundaries, that no combinational path passes
through a unit from an input port to an output port with::

    make boundary

It synthesizes each of the fourteen units alone, as ``make synth-unit`` does, and reuses a unit's netlist
while its sources and the synthesis script are unchanged. These are the ten units of a sub-core, the memory
pipe, the safety manager, the launch distributor and the completion merge. Static timing then walks back
from every output bit of the netlist to its startpoints and keeps those that are input ports, so a listed
path has only combinational cells between its ends. The clock and reset ports are left out. Each path is
compared with the table in Architecture, Unit boundaries. The connections of ``rtl/core/ksc_core.sv`` and
``rtl/core/ksc_subcore.sv``, joined at the ports of the sub-core, show whether the output of one listed path
drives the input of another, also where the two paths lie on either side of those ports. A select by a
genvar stands for every element, so the two sub-cores count as one there. The target prints one line per
unit and fails on an unlisted path, on two listed paths that chain, and on a unit that does not synthesize
or whose report is incomplete. Like ``make synth``, it is not run in CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File in ``build/boundary/``
     - Contents
   * - ``boundary.txt``
     - one line per unit with its paths, listed and unlisted, each path by its ports, and every failure
   * - ``<unit>.paths``
     - the paths of one unit as input bus, output bus, bit pairs and an example pair
   * - ``<unit>.log``
     - the log of static timing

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
synthesis sees both clocks aligned. The value is set by ``KSC_CLOCK_INSERTION``, which ``make pnr-layout``
gives as 700 ps for the whole core and 250 ps for a unit (``PNR_CLOCK_INSERTION``). Both come from the trees
that trial layouts built (the core's about 760 ps at its deepest register, ``ksc_rf_bank``'s about
275 ps).

Layout times each corner in a timing mode of its own, which holds its own copy of these constraints, and
from the floorplan on the virtual clock of each mode takes the arrival of the unit's tree at that corner
(``syn/corner_modes.tcl``, and the Tools document). A neighbour at the fast corner is clocked by a fast tree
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

The whole core has about 2.36 million cells after synthesis (Results, Synthesis), far more than the 40,000
cells beyond which the requirements (Verification and sign-off) allow a block to be laid out unit by unit
or at reduced size. A layout of the whole core (``make pnr-layout`` at its default design) stopped in
global routing on congestion after 3.6 hours, with 44 GB in one process, which is more than the 24 GB of
the machine. The core is therefore laid out unit by unit. Each unit is synthesized alone and laid out
whole and at full size, from the same ``syn/config.mk`` and ``syn/ksc_core.sdc``. The register file is
laid out as one of its four banks (``ksc_rf_bank``, which holds 20 macros) and its control block
(``ksc_rf_ctrl``), and the memory pipe as its five sub-modules (Memory pipe, Layout of the sub-modules).

You run the layout of a release with::

    make pnr

It takes the 19 units of ``PNR_UNITS``. These are the nine units of a sub-core besides the register file,
the register file's bank and control block, the five sub-modules of the memory pipe, the safety manager,
the launch distributor and the completion merge. Each unit is synthesized, laid out and checked by
``make pnr-unit``, and its routed netlist is then proved equal to its RTL by ``make eq-unit``
(Equivalence). The target also runs ``make gl-smoke`` and ``make gl-reset-x`` (Gate-level simulation) on
the netlist of the whole core that ``make synth`` writes, and synthesizes the core first when that netlist
is missing or older than its sources. At the end ``syn/pnr_report.py`` prints one line per unit, with the
figures of Checks of the layout (below) and a proof column, and one line per gate-level run. ``make pnr``
fails when any layout misses a check, any proof does not end equal, any gate-level run fails, or any of
them leaves no result. The proof of a unit whose layout failed is not run, and its line says so.

``make pnr`` does not check the setup slack of the core's netlist, so you also run ``make synth`` for a
release. With an up-to-date netlist it only reads the summary.

``make pnr`` runs ``PNR_JOBS`` jobs at a time. The units whose routing holds 6 GB or more run one after
another in one lane, which counts as one job, so that three layouts at once stay within 24 GB. Each unit's
synthesis runs on as many threads as its layout. A synthesis of the whole core for the gate-level runs
also takes one job, on four threads (``SYN_THREADS``). ``PNR_UNITS`` is ordered longest first, so that no
long unit starts last.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Variable
     - Default
     - Use
   * - ``PNR_UNITS``
     - the 19 units above, from ``ksc_divergence`` to ``ksc_done_merge``
     - units of ``make pnr`` and ``make pnr-report``
   * - ``PNR_JOBS``
     - 3
     - jobs at a time
   * - ``PNR_CORES``
     - 2
     - threads of each unit outside the lane of large units, and of ``make pnr-unit`` and ``make
       pnr-layout``
   * - ``PNR_LARGE_UNITS``
     - ``ksc_divergence``, ``ksc_rf_bank``, ``ksc_collector``
     - units that run one after another in one lane
   * - ``PNR_LARGE_CORES``
     - 4
     - threads of each unit in that lane

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File in ``build/pnr/runs/``
     - Contents
   * - ``<unit>.log``
     - output of the unit's synthesis, layout, checks and proof
   * - ``<unit>.layout_rc``, ``<unit>.eq_rc``
     - exit status of the layout and of the proof, which the report reads (no ``.eq_rc`` when the layout
       failed)
   * - ``<unit>.done``
     - stamp, written only when the layout and the proof both pass
   * - ``gl-smoke.log``, ``gl-reset-x.log``
     - output of each gate-level run, with a stamp ``gl-smoke.done`` or ``gl-reset-x.done`` when it passed

``make pnr`` deletes ``build/pnr/runs/`` when it starts, so every run lays out and proves every unit again.
It exits with an error when a unit's run or the report fails. Each stamp also depends on the unit's sources
(its own folder in ``rtl/``, the packages, the common blocks and the include files), ``syn/syn.mk``,
``syn/config.mk``, the constraints, the scripts and budgets in ``syn/`` and the files of ``tools/``, so that
you can remake one stamp by name, for example ``make build/pnr/runs/ksc_fetch.done``. The flow's own
makefile is called with ``-j1 -S``, because one of its steps writes a side file (the floorplan's
``2_1_floorplan.sdc``) that has no rule of its own, and a parallel make asked for it before the step had
run. The layouts themselves stay under ``build/pnr/`` as for a single unit (below).

You lay out one unit, from its own synthesis to the checks of the routed result, with::

    make pnr-unit PNR_DESIGN=ksc_scoreboard

It deletes the unit's earlier layout first, runs on ``PNR_CORES`` threads, and writes its results, reports
and logs under ``build/pnr/`` (``results/asap7/<unit>/base`` and so on). ``make eq-unit`` then proves it.
``make pnr-layout PNR_DESIGN=<design>`` lays out a netlist that synthesis has already written, ``ksc_core``
by default. ``make pnr-unit`` calls it after the unit's synthesis. Called alone, ``make pnr-layout`` keeps
the earlier results (Routing at the macros). Both targets overwrite the layout that ``make pnr`` reports on
without touching its stamps. Layout is run for a release and is not part of the per-landing checks.

The two-sub-core core has 1,393 module instances, and 1,362 of them, with all 205 macros, lie inside one of
the 19 units. Every unit instance in the core has the module, parameters and instances beneath it of the
unit as it is synthesized alone. The eight banks of the two register files are ``ksc_rf_bank`` with no
parameters set, so the one bank layout stands for all eight. The other 31 instances are ``ksc_core``, its
two ``ksc_subcore``, the two ``ksc_regfile``, ``ksc_mem_pipe``, the reset synchronizer and 24 reset release
stages. Their own statements hold about 90 cells, which only ``make synth`` and its gate-level runs
contain.

.. list-table::
   :header-rows: 1
   :widths: 40 42 18

   * - Instance
     - Logic outside every unit layout
     - Cells (estimate)
   * - ``ksc_core``
     - OR of partition activity over both sub-cores and the shared units, reset gates on the outputs
     - 30
   * - ``ksc_core.u_reset_sync`` and four ``ksc_reset_stage`` of the shared units
     - reset synchronizer and release stages
     - 12 (6 registers)
   * - ``ksc_subcore`` (two)
     - ``part_busy_o``, the OR of fetch, collector and writeback, and ten ``ksc_reset_stage`` each
     - 48 (20 registers)

The fault merge of ``ksc_core`` and the statements of ``ksc_regfile`` and ``ksc_mem_pipe`` are wiring
alone. The estimate comes from a Yosys mapping of the core with the 19 units as black boxes, not from the
project's synthesis script. ``ksc_ram_1rw`` is instantiated nowhere in the core. Paths between units are
timed only by ``make synth`` (Results, Layout), and recovery and removal of the release stages' resets
after a clock tree of the core are timed by no layout.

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
corners and for access. The side is rounded up to a whole number of rows. The table gives the figures of
the release run of ``make pnr`` (Results, Layout), with the cell area of each unit's own synthesis.

Three units take another utilization in ``syn/config.mk``. ``ksc_mem_ldbuf`` is laid out at 30 % (Memory
pipe, Layout of the sub-modules). ``ksc_divergence`` is laid out at 35 %, because at 40 % violations on M5
remained beside its stack macros (Results, Layout). ``ksc_done_merge`` is laid out at 10 %, because nearly
all of its logic lies on paths from port to port. The buffers that layout places on its ports and on
those paths grow its 88 cells to 363. At 40 %, an earlier form of the merge had a die 10.3 um wide whose rows left no room for
hold buffers, and its layout missed hold at BC by 6.4 ps.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 15 30

   * - Unit
     - Port bits
     - Cell area (um2)
     - Die side (um)
     - Set by
   * - ``ksc_divergence``
     - 3,494
     - 7,787
     - 153.4
     - cell area
   * - ``ksc_rf_bank``
     - 3,370
     - 7,337
     - 139.6
     - cell area
   * - ``ksc_collector``
     - 14,216
     - 39,209
     - 317.2
     - cell area
   * - ``ksc_mem_ldbuf``
     - 3,852
     - 6,737
     - 153.9
     - cell area
   * - ``ksc_fma_pipe``
     - 2,318
     - 32,124
     - 287.6
     - cell area
   * - ``ksc_mem_table``
     - 4,228
     - 4,671
     - 112.3
     - cell area
   * - ``ksc_int_pipe``
     - 2,318
     - 11,653
     - 174.7
     - cell area
   * - ``ksc_mem_queue``
     - 7,056
     - 28,731
     - 272.2
     - cell area
   * - ``ksc_slot_manager``
     - 4,998
     - 10,871
     - 169.0
     - cell area
   * - ``ksc_fetch``
     - 15,444
     - 8,057
     - 309.1
     - port bits
   * - ``ksc_writeback``
     - 9,180
     - 17,834
     - 215.2
     - cell area
   * - ``ksc_mem_tracker``
     - 4,890
     - 16,431
     - 206.8
     - cell area
   * - ``ksc_mem_coalescer``
     - 4,079
     - 11,603
     - 174.4
     - cell area
   * - ``ksc_scoreboard``
     - 8,273
     - 3,563
     - 165.5
     - port bits
   * - ``ksc_rf_ctrl``
     - 6,241
     - 4,084
     - 125.0
     - port bits
   * - ``ksc_safety``
     - 1,068
     - 807
     - 49.1
     - cell area
   * - ``ksc_scheduler``
     - 9,271
     - 2,430
     - 185.5
     - port bits
   * - ``ksc_launch_dist``
     - 998
     - 1,075
     - 55.9
     - cell area
   * - ``ksc_done_merge``
     - 262
     - 14
     - 15.9
     - cell area

Routing at the macros
~~~~~~~~~~~~~~~~~~~~~

The flow's own detailed router does not close on the pins of ``fakeregfile_128x64`` (the Tools document
records the failure). For a netlist that contains a macro, ``make pnr-layout`` therefore stops the flow after
global routing, writes the global routing as DEF, routes it with OpenROAD's ``detailed_route`` and its
guides (``syn/detail_route.tcl``), reads the routed DEF back (``syn/read_route.tcl``), mends it there
(below) and lets the flow go on. Only detailed routing changes hands. ``PNR_MACRO_STANDIN=0`` routes such
a unit like any other, to check the flow's own router again.

The stand-in needs memory in proportion to the nets of the unit. On ``ksc_divergence`` (65,000 nets, four
macros) it held 6.6 GB in its first round and was stopped for lack of memory on a shared host, and on
``ksc_mem_pipe`` (282,000 nets, three macros) its pin access alone would have taken about three hours.
The flow's own router closed ``ksc_divergence`` on earlier RTL with no violation, so that unit was
then laid out with ``PNR_MACRO_STANDIN=0``. On later RTL it left violations at the macros, and the stand-in
routed ``ksc_divergence`` with a peak of 9.3 GB. In a later run the stand-in ran out of memory in its
second round, so the unit is now routed by the flow's own router again, as the tag table is (below and
Results, Layout). On ``ksc_mem_pipe`` the flow's router left 1,104 violations (below).

The macro has 213 pins, each a 24 nm square on M4 at its left or right edge, on every third M4 track. M1
to M3 are blocked over the whole macro and M4 from 0.1 um inside each edge, and the macro's own power
stripes on M4 begin 0.048 um inside. The macro placer puts every macro on the M4 tracks, so each pin is
reached by an M4 stub that leaves the macro on the pin's track. No via can land on the pins of both edges,
because the edges are 8.336 um apart, which is no whole number of M5 pitches (0.048 um). OpenROAD's router
finds planar access for all 3,570 macro pins of ``ksc_rf_bank`` and via access for none.

OpenROAD's router and its ``drt::check_drc`` skip the minimum area rule for any polygon that contains part
of a pin, so a stub can end with the pin and its wire under the 0.002 um2 that M4 needs. The flow's own
checker counts such a polygon as a violation, and an earlier layout of ``ksc_rf_bank`` had seven. The
flow's router therefore mends the routing once it is read back, through the hook that ``tools/tools.mk``
names (``PNR_MEND_ROUTE_TCL``). It first mends each violation in place, then takes out the wires of any net
that still has one and routes that net again. ``5_2_read_route.log`` names those nets and gives the count
of violations left. Metal patched into the layout does not serve here. A patch that continues the pin into
the macro comes too near the power stripes, and one that lengthens the stub beyond its via was blocked by a
neighbouring wire at four of the seven pins.

The same hook mends the routing of the flow's own router when you give ``PNR_MEND_FLOW_ROUTE=1``. ``make
pnr-layout`` then stops the flow after detailed routing, mends ``5_2_route.odb`` in place
(``syn/mend_flow_route.tcl``) and lets the flow go on. ``5_2_mend_route.log`` names the nets routed again
and gives the count of violations left. ``ksc_mem_table`` and ``ksc_divergence`` are laid out this way, and
``syn/syn.mk`` sets ``PNR_MACRO_STANDIN=0`` and ``PNR_MEND_FLOW_ROUTE=1`` for both. The flow's router lands
vias on macro pins that an M5 track crosses, so ``syn/config.mk`` has their macros moved after placement
until the pins lie midway between M5 tracks (``syn/macro_pin_tracks.tcl``).

Detailed routing of ``ksc_rf_bank`` takes about 40 minutes on three threads, and the steps after it take
about one. ``make pnr-layout`` keeps a ``5_2_route.def`` that is newer than the global routing, so after a
change of the later steps you rerun them alone with::

    make pnr-layout PNR_DESIGN=ksc_rf_bank PNR_CORES=3

``make pnr-unit``, and so ``make pnr``, deletes the unit's results first and always routes again.

Every path into a data, address or enable pin of the macro needs more than 100 ps at the fast corner,
because the macro's Liberty asks 50 ps of hold and the constraints add 50 ps of uncertainty. The flow's
hold repair stops at a buffer count of 20 % of the instances, which ``ksc_rf_bank`` reaches both after the
clock tree and after global routing. ``syn/repair_hold.tcl`` repairs hold once more after the clock tree
with a cap of ``PNR_HOLD_BUFFER_PERCENT`` and legalizes the new buffers.

``ksc_writeback`` reaches the same limit without macros. On the RTL of commit 993f029 its
hold repair found 25,712 endpoints missing hold after the clock tree and stopped at its limit after 22,930
buffers. The second repair found 17,234 endpoints and added 30,342 buffers, and the repair after global
routing added 10,161 for 9,367 endpoints within its limit. These 63,433 hold buffers are 36 % of the
174,270 cells in the final layout. The worst hold path at the fast corner runs from the port ``int_rsp_i`` into a
pool entry. An earlier layout without the second repair, on earlier RTL, missed hold at the fast corner by
6.5 ps (``make pnr-unit PNR_DESIGN=ksc_writeback``).

Checks of the layout
~~~~~~~~~~~~~~~~~~~~

After the flow, ``syn/layout_checks.tcl`` reloads the final database, splits the timing into the modes of
the corners as the flow does, reads the extracted parasitics into the scene of every corner, and writes
``reports/asap7/<unit>/base/7_checks.rpt``. It deletes the report of an earlier run first, and it stops
with an error when a corner has no scene of its own, when the layout has no cells, or when a report that
it reads has a line that it cannot parse. The report holds these lines.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line
     - Contents
   * - ``cells``, ``area_um2``, ``die_um``
     - cells and their area (fill and tap cells left out), and the die
   * - ``setup_slack_ps``, ``hold_slack_ps``
     - worst slack at each corner with its start and end point, rounded down to 0.1 ps, so that a slack a
       few hundredths below zero reads negative
   * - ``parasitics``
     - routed nets of each corner's scene, and those of them without wire capacitance at early or late
       timing
   * - ``clock_period_ps``
     - period of every clock in the mode of each corner
   * - ``ports_without_delays``
     - data ports of each mode that lack a minimum or a maximum input or output delay
   * - ``unrouted_nets``
     - signal nets of two or more pins that have no wire
   * - ``open_nets``, ``wiring_faults``
     - nets whose metal leaves a pin unconnected, and every fault of the router's own wiring check (dead
       ends, rings and joints besides the opens), by the hook of ``tools/`` that ``PNR_WIRING_CHECK_TCL``
       names
   * - ``drc_violations``
     - design-rule violations found by checking the final database again (``7_drc.rpt``), where every line
       of that report must belong to a violation

``syn/pnr_report.py`` reads these reports and prints one line per unit::

    make pnr-report

A unit passes when no slack is negative, every routed net of each scene has parasitics, every clock keeps
its period of 2,500 ps, no port lacks a delay, and it has no violation, no unrouted and no open net. Dead
ends, rings and joints alone do not fail a unit. The script fails on a missing report, a line that it
cannot parse or that comes twice, a missing figure or a unit that does not pass, and prints the reasons on
the unit's line. In ``make pnr`` it also reads the exit status of each layout and proof, and a unit passes
only when both ended with 0.

Two more checkers judge the design rules of a finished unit::

    make pnr-drc PNR_DESIGN=ksc_safety

``make pnr-drc-openroad`` and ``make pnr-drc-klayout`` run each checker alone, and ``make pnr-drc`` runs
both. OpenROAD's ``drt::check_drc`` reads the final layout as DEF (``syn/final_drc.tcl``, report
``7_drc_openroad_confirmed.rpt``). KLayout runs the platform's deck ``asap7.lydrc`` on a copy of the final
GDS (report ``7_drc_klayout.lyrdb``). The flow writes some port pins on the pin datatype (251) alone, which
the deck does not read, so ``syn/drc_gds.py`` copies the port pins of the top cell to the drawing datatype
first. The GDS holds no layout of the register-file macros, so KLayout sees their pins only where the
routing draws them. Each target fails when its checker fails, leaves no report or a report line that it
cannot parse, or finds a violation, and the KLayout target also fails when the deck has not ended after
``PNR_KLAYOUT_TIMEOUT`` seconds (three hours). Neither is part of ``make pnr-report``.

The deck runs in deep (hierarchical) mode, which its own settings choose, and its latch-up rule
``ACTIVE.LUP.1`` sizes the active area of every transistor by 30 um and merges the result. That rule has
not ended on any unit (below). ``PNR_DRC_LEAVE_OUT=11/0`` deletes the ACTIVE layer from the copy, so that
the latch-up rule and every other rule on ACTIVE check nothing and the rest of the deck can end.
``PNR_DRC_FLAT=1`` flattens the copy. Both are off by default, and the target prints what it left out.

``syn/final_drc.tcl`` checks the die in boxes of ``PNR_DRC_BOX`` um (20 by default), because a check holds
every tile of its box in memory until it ends. A check of a whole die of 137 um held more than 10 GB, and
on ``ksc_safety`` a box of 40 um held 2.8 GB and one of 15 um 0.9 GB. Each check splits its box into tiles
of 7 by 7 routing cells and reads the shapes of each tile only 2 um beyond its edges. A wire that leaves
that margin is cut there, and its cut end can be reported as a spacing, end-of-line or width violation,
which no tile that holds the place in full finds. On ``ksc_rf_bank`` every one of the 123 violations of an
earlier layout lay on such a margin, on lines about 4 um apart. The script therefore checks each reported
place again in a box of its own, which runs only the tiles that hold it, and counts a violation only when
that check finds it again. It prints these counts:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Line
     - Count
   * - ``drc_boxes``
     - boxes checked
   * - ``drc_markers_whole``
     - violations found in the boxes, each counted once
   * - ``drc_check_boxes_again``
     - boxes of the second check, one for each place
   * - ``drc_markers_unconfirmed``
     - violations that the second check does not find
   * - ``drc_violations``
     - the ones found again, the figure that counts

``7_drc_openroad_confirmed.rpt`` lists every violation of the whole check with its outcome. Two shorts
placed on purpose on M2 in a copy of the routed ``ksc_safety``, one inside a tile and one across a tile
edge, were both found again with their end-of-line markers (11 violations), while the 66 markers of the
unchanged layout stayed unconfirmed.

Equivalence
-----------

You prove a routed unit netlist equal to its RTL with::

    make eq-unit PNR_DESIGN=ksc_scoreboard

It writes a flat reference of the unit from the same sources that synthesis reads, copies the routed
netlist ``6_final.v`` beside it, and runs the equivalence check in ``build/eq/<unit>/``. The register-file
macros are compared at their pins. Registers may be merged, copied or moved (mode ``replace``), and an
unknown value of the reference may take any value. Only a proof passes. A difference, an undecided proof and
a run that ends on its time limit (``EQ_WALL_S``, one hour) all fail the target.

``make pnr-unit`` has synthesis write the inner stages of its run beside the netlist (``SYN_STAGES=1``,
folder ``build/synth/<unit>/stages``). ``make eq-unit`` gives them to the check as hints, but only while the
synthesized netlist is the same file that layout read, and it prints whether it used them. The hints guide
the search and do not weaken the proof. Without them the check of ``ksc_slot_manager`` ended on its time
limit with 32 compare points undecided, the next states of the barrier's ``wait_q``, each a cone of about
111,000 gates over 1,728 inputs and registers. With them the same routed netlist was proved in 87 seconds.
A stage folder takes about 250 MB for that unit, so ``make synth`` and ``make synth-unit`` write none unless
you give ``SYN_STAGES=1``.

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
``valid`` bit of each ``retire_o`` entry. The logs go to ``build/gl/``. ``make pnr`` runs both targets
as part of the release layout (Layout).

Results
-------

Every figure below is at the slow corner unless a corner is named. The unit tables have a column that names
the RTL of each row. A row of "this release" was measured on the RTL of release 1.0, which has one
sub-core. A row of "two sub-cores" was measured on the RTL of commit 1dde096, where ``ksc_core`` holds two
sub-cores, with the unit's parameters as ``ksc_core`` sets them. Outside ``rtl/mem`` that RTL is the same as
at commit 3ac5aa1. A row of "new opcodes" was measured on the RTL that adds the packed FP16, FDOT2 and
IDP4 instructions, with two sub-cores. A row of "commit 993f029" was measured on the RTL of that commit,
which keeps cause fault through a partition's flush and changes the scheduler's collector reservation and
reclaim grant. A row of "earlier" was measured on earlier
RTL of the unit and has not been measured again. Rerun the named target to refresh a figure.

Synthesis
~~~~~~~~~

On the RTL of release 1.0, with one sub-core, ``make synth`` gave 1,037,291 cells, 194,094 registers, 182,174 um2 and 104
macros, and met 2.5 ns with 122.3 ps (total negative slack 0), on a path from the safety manager's status
register to the scheduler's eligibility register. Its layout estimate met with 58.6 ps, on a carry of the
INT32 pipe. That netlist passed ``make gl-smoke`` (12 retires), ``make gl-smoke GL_TEST=random_1`` (920
retires) and ``make gl-reset-x``. In the table below, the rows of ``ksc_collector``,
``ksc_scheduler``, ``ksc_scoreboard`` and ``ksc_writeback`` were measured on the RTL of release 1.0, those of
``ksc_safety``, ``ksc_slot_manager``, ``ksc_launch_dist`` and ``ksc_done_merge`` on the RTL of two sub-cores,
those of ``ksc_fma_pipe`` and ``ksc_int_pipe`` on the RTL of commit c086a6c with the new opcodes, and that of
``ksc_fetch`` on the RTL of commit eed7308, and that of ``ksc_divergence`` on the RTL of commit 993f029,
each as the first step of ``make pnr-unit``. The row of
``ksc_mem_pipe`` was measured by ``make boundary`` with the same command as ``make synth-unit``, at
``SubCores`` = 2. The other rows and the worst paths below are of earlier RTL and have not been measured
again.

With two sub-cores (``ksc_core`` at its default ``SubCores`` = 2) and the new opcodes, ``make synth`` on the
RTL of commit 86c53a5 gives 2,357,677 cells, 421,235 registers, 397,232 um2 and 205 macros (84 in each
sub-core, 17 in each of the two load-data buffers and 3 in the tag table). It meets 2.5 ns with 83.2 ps
(total negative slack 0), between registers of the second load-data buffer, from ``pick_hot_q`` to
``tag_place_q``. The core's own section of the layout estimate meets with only 9.8 ps, from ``paddr_i`` to
the safety manager's ``static_error_q``. The worst section of a kept module is that of ``ksc_collector`` at
-79.7 ps, from ``busy_q[5]`` to the collector's port ``cu_busy_o[5]``. Each section times a path only to its
module's port, which it needs about 100 ps after the clock edge, and every section with a negative slack has
its worst path from a register to an output port (``ksc_slot_manager`` -74.2 ps, ``ksc_wb_pool`` -65.1,
``ksc_divergence`` -51.4, ``ksc_writeback`` -51.3, ``ksc_fma_lane`` -47.2, ``ksc_fma_pipe`` -46.8,
``ksc_int_pipe`` -39.9, ``ksc_regfile`` -38.9, ``ksc_mem_tracker`` -36.3 and ``ksc_int_lane`` -18.1). The
netlist's own timing follows these paths on to the register that the port drives in the core, and meets
there. Between registers, the estimate of the collector's section misses by 22.2 ps, from ``busy_q[0]`` to
``wait_q[9]``, and those of the tracker and the INT32 pipe meet by only 1.6 ps and 6.0 ps (a lane's
``add_b2_q`` to ``sum3_q``). The collector's own sources in ``rtl/cu`` had not changed since release 1.0 at
that commit. Its layout on the RTL of commit 993f029 meets its worst path with 191.6 ps at WC. The FMA pipe's worst path between
registers in the estimate, in the FDOT2 datapath, meets with 231.8 ps. The run took 8.9 minutes on four
threads, with a peak of 5.6 GB.

On the RTL of commit c086a6c, which has the new opcodes but not the last change of the tag table and the
load-data buffer, the same target gave 2,360,775 cells and met 2.5 ns with 174.8 ps (from ``paddr_i`` to
``static_error_q``), and the core's own section of the layout estimate with 63.5 ps. The same kept sections
were the worst.

Before the new opcodes, the same target gave 2,002,031 cells, 373,395 registers, 349,227 um2 and met 2.5 ns
with 144.6 ps, and the core's own section of the layout estimate with 59.1 ps.

The memory pipe's three paths that missed or came close before this release were changed in the RTL
(Memory pipe). The load-write sender's search in ``ksc_mem_ldbuf`` starts from registers of each tag (its
bank's place, its partition's flush and whether its class is the best), not from a select by the tag
table's ``info_q``. The coalescer's one-line note comes from line keys that need no adder and no operand
select, which removes the path from ``agu_hi_q`` to ``one_line_q``. The tracker finds each warp's lowest free
entry from registers, so ``issue_i`` only selects a warp. ``make synth-unit UNIT=ksc_mem_pipe`` now meets 2.5 ns
with 182.2 ps on the final RTL (from a load-data buffer's ``tag_flush_q`` to its ``tag_place_q``), where it
missed by 47.0 ps, and its layout estimate meets with 2.5 ps (from the port ``issue_i`` to a tracker count). The coalescer alone meets with
17.3 ps, where it missed by 20.0 ps.

The units were measured by ``make synth-unit UNIT=<module>``, most of them as the first step of ``make
pnr-unit``, and the whole core by ``make synth``. Slacks are in picoseconds. A unit's port paths carry the
core's port budgets, so a path from an input to an output of a unit has 450 ps, and its slack says little
about that path inside the core. Every row of the table meets 2.5 ns in the netlist and between
registers. With IDP4 the worst path of ``ksc_int_pipe`` runs between registers of a lane, from the
product sum of stage 2 to the high part of stage 3, and its layout estimate meets with 8.9 ps, from the
carry register that synthesis merged across the 16 lanes to a lane's sum. With the binary16 and FDOT2
datapaths ``ksc_fma_pipe`` has 2.7 times the cells of release 1.0 (86,689). Its worst path between
registers runs in a binary16 element from stage 2 to stage 3, and its layout estimate meets with 6.2 ps,
from ``req_i`` to a lane's binary32 stage 1. The layout estimate of ``ksc_launch_dist`` is negative by
25.5 ps on its path from port to port, from ``sc_launch_ready_i`` through the hand-off arbiter to
``sc_launch_o``, which the core's budgets leave 450 ps. Its layout meets that path with 102.4 ps at WC.
The worst slack of ``ksc_collector`` lies on the port path from a unit's operand information through the
pick of the oldest ready memory instruction to ``mem_in_o``. Its layout meets ``mem_in_o`` with 226.7 ps
at WC.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 8 12 12 12 16

   * - Module
     - Cells
     - Area (um2)
     - Macros
     - Worst slack
     - Between registers
     - Layout estimate
     - RTL
   * - ``ksc_fma_pipe``
     - 235,483
     - 32,124
     - 0
     - 155.3
     - 210.7
     - 6.2
     - new opcodes
   * - ``ksc_int_pipe``
     - 83,122
     - 11,653
     - 0
     - 255.7
     - 255.7
     - 8.9
     - new opcodes
   * - ``ksc_collector``
     - 216,832
     - 32,394
     - 0
     - 37.8
     - 324.5
     - 48.2
     - this release
   * - ``ksc_divergence``
     - 42,383
     - 7,747
     - 4
     - 307.3
     - 437.3
     - 5.6
     - commit 993f029
   * - ``ksc_fetch``
     - 51,958
     - 8,049
     - 0
     - 265.6
     - 667.2
     - 9.0
     - new opcodes
   * - ``ksc_mem_pipe``
     - 475,224
     - 81,037
     - 37
     - 182.2
     - 182.2
     - 2.5
     - two sub-cores, final
   * - ``ksc_regfile``
     - 77,359
     - 33,250
     - 80
     - 117.3
     - 188.4
     - 14.3
     - earlier
   * - ``ksc_rf_bank``
     - 11,720
     - 7,119
     - 20
     - 258.5
     - 674.1
     - 48.2
     - earlier
   * - ``ksc_safety``
     - 5,530
     - 807
     - 0
     - 204.3
     - 827.7
     - 3.7
     - two sub-cores
   * - ``ksc_scheduler``
     - 16,697
     - 2,416
     - 0
     - 214.3
     - 848.8
     - 3.2
     - this release
   * - ``ksc_scoreboard``
     - 27,423
     - 3,563
     - 0
     - 413.1
     - 1773.6
     - 67.5
     - this release
   * - ``ksc_slot_manager``
     - 80,058
     - 10,871
     - 0
     - 85.9
     - 332.5
     - 4.9
     - two sub-cores
   * - ``ksc_writeback``
     - 94,875
     - 14,003
     - 0
     - 256.0
     - 337.8
     - 6.1
     - this release
   * - ``ksc_launch_dist``
     - 7,511
     - 1,075
     - 0
     - 164.6
     - 705.9
     - -25.5
     - two sub-cores
   * - ``ksc_done_merge``
     - 88
     - 14
     - 0
     - 392.9
     - 1,840.2
     - 210.4
     - two sub-cores, registered grant

Worst paths of the whole core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ten worst endpoints of ``make synth`` on earlier RTL (``endpoints.rpt``), slack in picoseconds. Every
endpoint meets 2.5 ns, and the total negative slack is zero. The worst paths run inside the collector, from
a unit's operand information through the bank read arbitration to its wait flags, and from the safety
manager's partition status into the scheduler's eligibility.

.. list-table::
   :header-rows: 1
   :widths: 44 44 12

   * - Start point
     - End point
     - Slack
   * - ``u_collector.info_q[150]``
     - ``u_collector.wait_q[10]``
     - 65.0
   * - ``u_safety.status_q[25]``
     - ``u_scheduler.elig_q[38]``
     - 71.8
   * - ``u_collector.info_q[150]``
     - ``u_collector.wait_q[16]``
     - 90.5
   * - ``u_collector.info_q[150]``
     - ``u_collector.wait_q[7]``
     - 93.0
   * - ``u_collector.info_q[150]``
     - ``u_collector.wait_q[5]``
     - 95.0
   * - ``u_collector.info_q[150]``
     - ``u_collector.wait_q[2]``
     - 97.9
   * - ``u_safety.status_q[25]``
     - ``u_scheduler.elig_q[58]``
     - 101.8
   * - ``u_safety.status_q[25]``
     - ``u_scheduler.elig_q[63]``
     - 101.8
   * - ``u_safety.status_q[25]``
     - ``u_scheduler.elig_q[26]``
     - 105.4
   * - ``u_collector.info_q[150]``
     - ``u_collector.wait_q[3]``
     - 105.7

Unit boundaries
~~~~~~~~~~~~~~~

``make boundary`` on the RTL of two sub-cores with the merge's registered grant found the four listed paths
of ``ksc_safety``, the two of ``ksc_launch_dist`` and the six of ``ksc_done_merge``, none through the other
units of a sub-core or through the memory pipe, and no two listed paths that chain, so the target passes.
It took 2.4 minutes with ``BOUNDARY_JOBS=2`` once every unit had to be synthesized again. On the earlier
merge, whose ready followed a rotation over the valids, the same rows fail on six paths from the valids to
``done_o`` and to the readies. The memory pipe was synthesized at
``SubCores`` = 2 (``make synth-unit UNIT=ksc_mem_pipe`` gives 480,948 cells and meets 2.5 ns with 29.3 ps, from
``g_sub[1].u_ldbuf.pick_q`` to ``pick_tag_q[0]``).

.. list-table::
   :header-rows: 1
   :widths: 18 26 40 16

   * - Unit
     - Input
     - Outputs
     - Bit pairs
   * - ``ksc_launch_dist``
     - ``sc_launch_ready_i``
     - ``sc_launch_o``, ``sc_launch_valid_o``
     - 1,040, 8
   * - ``ksc_done_merge``
     - ``sc_done_valid_i``, ``dist_done_valid_i``
     - ``done_valid_o``
     - 2, 1
   * - ``ksc_done_merge``
     - ``sc_done_i``, ``dist_done_i``
     - ``done_o``
     - 124, 62
   * - ``ksc_done_merge``
     - ``done_ready_i``
     - ``sc_done_ready_o``, ``dist_done_ready_o``
     - 2, 1

In the distributor the hand-off arbiter of each sub-core grants a waiting partition by that sub-core's
ready bits and selects the partition's queue head, so a path runs from the slot manager's ready register
through the distributor into the slot manager's launch queue. In the merge the grant is a register, so the
valids and records of the completion registers reach only the core's completion port, and the core's ready
reaches only the completion registers. No valid of one unit reaches the ready of another.

A probe row of ``ksc_slot_manager`` from ``launch_i`` to ``free_slots_o``, added to a copy of the table,
was reported as a chain behind the distributor's path to ``sc_launch_o``, and one from
``launch_valid_i`` to ``launch_ready_o`` as chains in both directions, so the check follows a path across
the ports of the sub-core.

Reset release
~~~~~~~~~~~~~

Registers with an asynchronous reset behind each release stage, counted in the netlist of ``make synth``
with two sub-cores by ``make synth-resets``, which follows each reset pin back through buffers and
inverters to its register or port. A stage of the sub-core stands once in each sub-core
(``g_subcore[0].u_subcore`` and ``g_subcore[1].u_subcore``), and the count is that of each, the same in
both. The two synchronizer registers and the 24 stages themselves are reset from ``rst_ni``, and 84,482
registers are counted in all.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Unit
     - Stage
     - Registers
   * - ``ksc_mem_pipe``
     - ``g_reset[1]``
     - 21,254
   * - ``ksc_fetch``
     - ``g_reset[1]`` of the sub-core
     - 10,854
   * - ``ksc_slot_manager``
     - ``g_reset[0]`` of the sub-core
     - 8,923
   * - ``ksc_divergence``
     - ``g_reset[6]`` of the sub-core
     - 4,665
   * - ``ksc_scheduler``
     - ``g_reset[3]`` of the sub-core
     - 2,374
   * - ``ksc_scoreboard``
     - ``g_reset[2]`` of the sub-core
     - 2,208
   * - ``ksc_safety``
     - ``g_reset[0]``
     - 873
   * - ``ksc_writeback``
     - ``g_reset[9]`` of the sub-core
     - 771
   * - ``ksc_collector``
     - ``g_reset[5]`` of the sub-core
     - 577
   * - ``ksc_launch_dist``
     - ``g_two.u_dist_reset``
     - 457
   * - ``ksc_regfile``
     - ``g_reset[4]`` of the sub-core
     - 424
   * - ``ksc_fma_pipe``
     - ``g_reset[8]`` of the sub-core
     - 85
   * - ``ksc_int_pipe``
     - ``g_reset[7]`` of the sub-core
     - 52
   * - ``ksc_done_merge``
     - ``g_two.u_merge_reset``
     - 6

Layout
~~~~~~

``make synth`` and then ``make pnr`` ran from a clean checkout of commit 0531fe3 on a machine with 8 cores
and 24 GB, with ``PNR_JOBS`` at its default of 3. ``make synth`` met 2.5 ns with 83.6 ps (2,589,173 cells,
456,445 registers, 205 macros) in 264 s. ``make pnr`` passed in 5,864 s (98 minutes). Every one of the 19
units met every check of Checks of the layout (above) and was proved equal to its RTL, and the netlist of
the whole core passed ``make gl-smoke`` (15 s) and ``make gl-reset-x`` (9 s). The table gives the line of
each unit. Slacks are in picoseconds, WC is the slow corner and BC the fast one. The time of a unit covers
its synthesis, layout, checks and proof. The machine used at most 14.3 GB at once (``free``, every 30 s),
and one step of the flow at most 6.6 GB (the global routing of ``ksc_collector``). The run left 48 GB
under ``build/``, 44 GB of it in the flow's results of every step, so ``make pnr`` needs about 50 GB of
free disk. The later commits change only documents, so these are the layouts of the present RTL, flow and
checks.

.. list-table::
   :header-rows: 1
   :widths: 16 8 7 7 6 7 6 6 5 5 5 8 8

   * - Unit
     - Cells
     - Area (um2)
     - Die (um)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted, open
     - Proof
     - Threads
     - Time (min)
   * - ``ksc_divergence``
     - 63,563
     - 9,532
     - 153
     - 481.0
     - 72.3
     - 973.8
     - 14.9
     - 0
     - 0, 0
     - equal
     - 4
     - 5
   * - ``ksc_rf_bank``
     - 28,964
     - 8,645
     - 140
     - 367.1
     - 68.7
     - 802.4
     - 16.4
     - 0
     - 0, 0
     - equal
     - 4
     - 40
   * - ``ksc_collector``
     - 436,716
     - 52,836
     - 317
     - 192.8
     - 72.4
     - 826.7
     - 17.7
     - 0
     - 0, 0
     - equal
     - 4
     - 24
   * - ``ksc_mem_ldbuf``
     - 38,462
     - 8,879
     - 154
     - 69.6
     - 50.7
     - 429.2
     - 37.8
     - 0
     - 0, 0
     - equal
     - 2
     - 89
   * - ``ksc_fma_pipe``
     - 288,600
     - 36,662
     - 288
     - 192.8
     - 73.2
     - 831.7
     - 5.7
     - 0
     - 0, 0
     - equal
     - 2
     - 20
   * - ``ksc_mem_table``
     - 52,406
     - 6,586
     - 112
     - 31.0
     - 71.6
     - 243.1
     - 13.0
     - 0
     - 0, 0
     - equal
     - 2
     - 7
   * - ``ksc_int_pipe``
     - 107,258
     - 13,699
     - 175
     - 381.5
     - 78.3
     - 944.7
     - 12.2
     - 0
     - 0, 0
     - equal
     - 2
     - 8
   * - ``ksc_mem_queue``
     - 350,122
     - 42,342
     - 272
     - 212.2
     - 56.5
     - 824.1
     - 10.9
     - 0
     - 0, 0
     - equal
     - 2
     - 18
   * - ``ksc_slot_manager``
     - 105,401
     - 12,932
     - 169
     - 311.2
     - 71.7
     - 887.2
     - 17.8
     - 0
     - 0, 0
     - equal
     - 2
     - 10
   * - ``ksc_fetch``
     - 97,617
     - 11,740
     - 309
     - 292.7
     - 68.6
     - 846.4
     - 16.8
     - 0
     - 0, 0
     - equal
     - 2
     - 9
   * - ``ksc_writeback``
     - 212,005
     - 25,648
     - 215
     - 292.9
     - 61.3
     - 887.1
     - 12.3
     - 0
     - 0, 0
     - equal
     - 2
     - 13
   * - ``ksc_mem_tracker``
     - 155,353
     - 19,267
     - 207
     - 150.2
     - 71.1
     - 287.3
     - 16.0
     - 0
     - 0, 0
     - equal
     - 2
     - 15
   * - ``ksc_mem_coalescer``
     - 124,259
     - 15,159
     - 174
     - 68.5
     - 47.5
     - 245.4
     - 6.6
     - 0
     - 0, 0
     - equal
     - 2
     - 12
   * - ``ksc_scoreboard``
     - 32,563
     - 4,025
     - 166
     - 474.8
     - 84.0
     - 965.3
     - 20.2
     - 0
     - 0, 0
     - equal
     - 2
     - 5
   * - ``ksc_rf_ctrl``
     - 45,880
     - 5,730
     - 125
     - 181.9
     - 54.1
     - 325.2
     - 16.1
     - 0
     - 0, 0
     - equal
     - 2
     - 6
   * - ``ksc_safety``
     - 8,456
     - 1,035
     - 49
     - 145.9
     - 79.9
     - 297.4
     - 18.4
     - 0
     - 0, 0
     - equal
     - 2
     - 2
   * - ``ksc_scheduler``
     - 28,851
     - 3,362
     - 185
     - 98.4
     - 70.9
     - 764.5
     - 16.3
     - 0
     - 0, 0
     - equal
     - 2
     - 4
   * - ``ksc_launch_dist``
     - 11,683
     - 1,434
     - 56
     - 102.3
     - 78.3
     - 267.9
     - 17.4
     - 0
     - 0, 0
     - equal
     - 2
     - 2
   * - ``ksc_done_merge``
     - 363
     - 34
     - 16
     - 331.1
     - 57.4
     - 393.7
     - 20.5
     - 0
     - 0, 0
     - equal
     - 2
     - 1

The rest of this section records the earlier runs of single units, each by ``make pnr-unit
PNR_DESIGN=<unit>`` on two or three threads and ``make eq-unit PNR_DESIGN=<unit>``, with the line of each
unit from ``make pnr-report``. Their figures are those of the RTL and flow of their rows, before the
checks of port delays, clock periods, parasitics per corner and open nets were added. Slacks are in
picoseconds, WC is the slow corner and BC the fast one. A unit's ports carry the core's port budgets
(``syn/ksc_core.sdc``). DRC is the count of the final check of the flow (``layout_checks.tcl``).

No unit layout times a path between two units laid out apart. The core's budgets of 1,000 ps on every
input and output let the driving unit's layout bring its output to the pin as late as 1,450 ps after the
clock edge (2,500 ps less 50 ps of uncertainty and 1,000 ps of output delay), while the receiving unit's
layout assumes that the data arrives at 1,000 ps. Such a net can therefore miss by up to 450 ps before any
wire between the units is counted, and only the whole core's synthesis estimate (``make synth``) bounds
it. The exception is the memory pipe's coalescer, tag table and load-data buffer, whose generated budgets
(``syn/budgets``) add up within the period on the nets that join them and on most of their nets toward the
tracker and the queues (below).

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 7 7 7 7 6 6 6 14 10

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
     - RTL
   * - ``ksc_scoreboard``
     - 32,563
     - 4,025
     - 474.9
     - 84.1
     - 965.3
     - 20.3
     - 166
     - 0
     - 0
     - proved
     - this release
   * - ``ksc_scheduler``
     - 29,262
     - 3,417
     - 110.9
     - 67.4
     - 784.8
     - 17.8
     - 185
     - 0
     - 0
     - proved
     - commit 993f029
   * - ``ksc_safety``
     - 8,456
     - 1,035
     - 145.9
     - 79.9
     - 297.4
     - 18.5
     - 49
     - 0
     - 0
     - proved
     - two sub-cores
   * - ``ksc_rf_ctrl``
     - 45,880
     - 5,730
     - 182.0
     - 54.2
     - 325.2
     - 16.1
     - 125
     - 0
     - 0
     - proved
     - this release
   * - ``ksc_int_pipe``
     - 107,258
     - 13,699
     - 381.5
     - 78.3
     - 944.8
     - 12.2
     - 175
     - 0
     - 0
     - proved
     - new opcodes
   * - ``ksc_fma_pipe``
     - 288,600
     - 36,662
     - 192.8
     - 73.2
     - 831.7
     - 5.8
     - 288
     - 0
     - 0
     - proved
     - new opcodes
   * - ``ksc_fetch``
     - 93,366
     - 11,318
     - 306.4
     - 86.5
     - 797.0
     - 15.7
     - 309
     - 0
     - 0
     - proved
     - new opcodes
   * - ``ksc_divergence``
     - 63,420
     - 9,486
     - 502.2
     - 65.7
     - 945.9
     - 15.4
     - 143
     - 0
     - 0
     - proved, 4 macros at their pins
     - commit 993f029
   * - ``ksc_collector``
     - 352,543
     - 43,207
     - 191.6
     - 64.6
     - 798.3
     - 15.0
     - 288
     - 0
     - 0
     - proved
     - commit 993f029
   * - ``ksc_writeback``
     - 174,270
     - 20,742
     - 350.3
     - 58.4
     - 906.1
     - 10.2
     - 191
     - 0
     - 0
     - proved
     - commit 993f029
   * - ``ksc_slot_manager``
     - 105,401
     - 12,932
     - 311.2
     - 71.8
     - 887.3
     - 17.8
     - 169
     - 0
     - 0
     - proved
     - two sub-cores
   * - ``ksc_rf_bank``
     - 28,964
     - 8,645
     - 367.1
     - 68.7
     - 802.5
     - 16.5
     - 140
     - 0
     - 0
     - proved, 20 macros at their pins
     - this release
   * - ``ksc_mem_tracker``
     - 112,784
     - 14,814
     - 168.1
     - 70.4
     - 307.2
     - 16.5
     - 180
     - 0
     - 0
     - proved
     - commit 993f029
   * - ``ksc_mem_queue``
     - 351,445
     - 42,329
     - 311.8
     - 53.5
     - 878.6
     - 10.4
     - 272
     - 0
     - 0
     - proved
     - two sub-cores
   * - ``ksc_mem_coalescer``
     - 121,490
     - 14,530
     - 138.6
     - 75.4
     - 296.8
     - 15.2
     - 171
     - 0
     - 0
     - proved
     - two sub-cores, final
   * - ``ksc_mem_ldbuf``
     - 32,619
     - 8,237
     - 112.7
     - 37.5
     - 426.2
     - 6.4
     - 152
     - 0
     - 0
     - proved, 17 macros at their pins
     - two sub-cores, final
   * - ``ksc_mem_table``
     - 52,587
     - 6,686
     - 42.9
     - 84.7
     - 245.3
     - 14.5
     - 112
     - 0
     - 0
     - proved, 3 macros at their pins
     - two sub-cores, final
   * - ``ksc_launch_dist``
     - 11,683
     - 1,434
     - 102.4
     - 78.4
     - 268.0
     - 17.5
     - 56
     - 0
     - 0
     - proved
     - two sub-cores
   * - ``ksc_done_merge``
     - 363
     - 34
     - 331.1
     - 57.4
     - 393.8
     - 20.6
     - 16
     - 0
     - 0
     - proved
     - two sub-cores, registered grant

The rows of ``ksc_int_pipe`` and ``ksc_fma_pipe`` were laid out on the RTL of commit c086a6c, which adds
IDP4 to the INT32 lanes and the binary16 and FDOT2 datapaths to the FMA lanes. The sources of both units
are the same at commit 86c53a5. Both ran on two threads while simulations and other layouts shared the
machine::

    make pnr-unit PNR_DESIGN=ksc_int_pipe PNR_CORES=2
    make pnr-unit PNR_DESIGN=ksc_fma_pipe PNR_CORES=2

The FMA pipe was laid out whole and at full size, from the same ``syn/config.mk`` and ``syn/ksc_core.sdc``
as every other unit, although at 235,483 cells after synthesis it is far past the 40,000 cells beyond
which a block may be laid out unit by unit or at reduced size. Its die grew from 174 to 288 um, and its
detailed routing went from 18,021 violations after the first round to none after the sixth. The layout
took 40.1 minutes, synthesis included, with at most 4.6 GB in one process, and that of the INT32 pipe 13.4
minutes with at most 1.9 GB. Both meet every layout target, and in their ``6_final.sdc`` every port bit but
``clk_i`` has a minimum and a maximum delay of its own. The worst setup path at WC of each is a port path
under the core's budgets, from ``req_i`` to a lane's binary32 stage 1 in the FMA pipe and to a lane's
``pred1_q`` in the INT32 pipe. The worst hold slack at BC is 5.8 ps in the FMA pipe, from ``req_i`` to the
first stage of a binary16 element, and 12.2 ps in the INT32 pipe, between two registers of a lane. Hold
buffers are 13.9 % of the FMA pipe's cells and 16.7 % of the INT32 pipe's. ``make eq-unit`` proved each
routed netlist equal to its RTL with the stages of synthesis as hints, in 211 s for the FMA pipe and 305 s
for the INT32 pipe.

The row of ``ksc_fetch`` was laid out on the RTL of commit eed7308, because its two decoders
(``ksc_decode``) take the new opcodes. The sources that the unit reads (``rtl/fetch``, the packages and the
common blocks) are the same as at commit 749c2e8, which added that decode. It ran on two threads while
simulations and other layouts shared the machine::

    make pnr-unit PNR_DESIGN=ksc_fetch PNR_CORES=2
    make eq-unit PNR_DESIGN=ksc_fetch

It meets every layout target. Detailed routing went from 4,911 violations after its first round to none
after its sixth, and the layout took 3.8 minutes, synthesis included, with at most 2.0 GB in one process.
The worst setup path at WC runs from ``issue_i`` to the instruction buffer ``buf_q`` and the worst hold
path at BC from ``buf_q`` to ``head_o``, both port paths under the core's budgets. Hold buffers are 21.9 %
of its cells. ``make eq-unit`` proved the routed netlist equal to its RTL in 15 s with the stages of
synthesis as hints. The same routed netlist checked against ``rtl/fetch`` of commit e09c2a4, before that
decode (``make eq-unit`` in a copy of the tree, without hints), was found different at 515 points, among
them bits of ``head_next_o``.

The rows of ``ksc_safety``, ``ksc_slot_manager`` and ``ksc_launch_dist`` were laid out on the RTL of two
sub-cores, ``ksc_safety`` at ``SubCores`` = 2, each on two threads while simulations shared the machine.
Each meets every layout target, and ``make eq-unit`` proved each routed netlist equal to its RTL with the
stages of synthesis as hints. The layouts took 3.1 minutes for ``ksc_launch_dist``, 3.8 for ``ksc_safety``
and 11.3 for ``ksc_slot_manager``, synthesis included, with at most 1.9 GB in one process, and the proofs
took 13, 23 and 207 seconds. The worst setup path at WC of ``ksc_launch_dist`` runs from
``sc_launch_ready_i`` to ``sc_launch_o``, a path from port to port under the core's budgets that
Architecture, Unit boundaries lists. The other units of a sub-core did not change for two sub-cores.

The row of ``ksc_done_merge`` is of the merge with its registered grant, laid out by ``make pnr-unit
PNR_DESIGN=ksc_done_merge PNR_CORES=2`` while simulations and other layouts shared the machine. It meets
every layout target, and ``make eq-unit`` proved the routed netlist equal to its RTL in 1.3 seconds with
the stages of synthesis as hints. The layout took 1.1 minutes, synthesis included. The worst setup path at
WC runs from ``sc_done_valid_i[0]`` to ``done_valid_o``, a path from port to port under the core's budgets,
and the worst hold path at BC is between registers of the grant's rotation. Of the 363 cells, 258 are the
buffers that placement puts on the ports and 12 are hold buffers.

The sub-modules of the memory pipe were laid out again on their RTL for two sub-cores, with ``ksc_mem_queue``,
``ksc_mem_coalescer`` and ``ksc_mem_table`` at ``SubCores`` = 2 (the tracker and the load-data buffer stand
once per sub-core and have no such parameter). The tables of ``syn/budgets`` were generated again first, as
Memory pipe, Layout of the sub-modules gives, from the netlists of the coalescer and the table at two
sub-cores. ``syn/port_budgets.py`` now takes a port that is wired to one element of a per-sub-core array as the net of
that array, and a port fed through a sub-core select as the net that it passes on. The script reported the net
``tag_part`` short by 153.0 ps and ``take_valid`` by 23.7 ps and split both in the middle, and 11 ports toward
the tracker and the queues keep the core's budgets (9 of the coalescer, and ``part_busy_o`` of the load-data
buffer and ``rsp_done_valid_o`` of the table). ``ksc_mem_tracker``, ``ksc_mem_coalescer`` and
``ksc_mem_queue`` meet every layout target, and ``make eq-unit`` proved each equal to its RTL (in 70, 82 and
273 seconds). Their layouts took 10.6, 12.6 and 14.8 minutes on two threads, with at most 4.9 GB in one
process (``ksc_mem_queue``, whose 24 queue places of two sub-cores double its cells).

On that RTL ``ksc_mem_table`` did not route. The flow's router left 282 violations after 5 rounds (130 metal
spacing, 80 shorts, 57 end-of-line keep-out), 253 of them at the left pin edge of the right-hand macro, and
trials with a macro halo of 4 um and with 25% utilization left 768 and 432. Every signal pin of
``fakeregfile_128x64`` lies on one edge, on M4, and the macro placer had put that macro at an x where an M5
track (x = 0.012 + 0.048 k um) crosses its pins. The router then lands a via on each pin, and the M4 metal
around it reaches the macro's power stripes, which begin 0.048 um inside its edge. The macro whose pins lay
midway between two tracks had almost no violation. Moving the ports away from the edge behind the macro
changed nothing (330 violations). ``syn/macro_pin_tracks.tcl`` now runs after macro placement for this
design (``POST_MACRO_PLACE_TCL`` in ``syn/config.mk``) and moves each macro sideways by less than half a
track pitch, so that its pins lie midway between two M5 tracks and are reached by a stub from outside.

On the memory pipe's RTL before its last change and the budgets generated from it (``tag_part`` had
498.5 ps to spare and ``take_valid`` 18.2 ps, while ``tag_buffered`` was short by 124.3 ps), ``ksc_mem_table``,
``ksc_mem_tracker`` and ``ksc_mem_coalescer`` were laid out again on two threads and met every layout target,
and ``make eq-unit`` proved each equal to its RTL (17, 64 and 82 seconds). The layouts took 10.9, 12.0 and
14.3 minutes, synthesis included, with at most 2.1 GB. OpenROAD's design-rule check of that tag table found
none of its 782 markers again, in 42 minutes on one thread, and the same check of the tracker and the
coalescer did not run to its end. The tracker and the coalescer did not change in the last change, but the
coalescer's budgets did, and its ``take_part_o`` and ``take_tag_o`` are now 81.7 and 79.9 ps tighter. The
coalescer was laid out again under them, as the paragraph on the load-data buffer below gives.

In the last change, the table's ``tag_buffered_o`` became a register loaded from its next tag states and
sub-cores, and each load-data buffer keeps its own buffered flags for its search (Memory pipe, Responses and
the load-data buffer). The budgets generated again from that RTL leave no net short, and ``take_valid`` has
the least margin, 37.7 ps (Memory pipe, Layout of the sub-modules). ``ksc_mem_table`` and ``ksc_mem_ldbuf``
were then laid out side by side on two threads each while simulations shared the machine::

    make pnr-unit PNR_DESIGN=ksc_mem_table PNR_CORES=2
    make pnr-unit PNR_DESIGN=ksc_mem_ldbuf PNR_CORES=2 PNR_UTILIZATION=30

The tag table meets every layout target. Its macros moved by -0.014, 0.013 and 0.016 um, the flow's router
went from 15,843 violations after its first round to none, and the mend found no marker. Its worst setup
path at WC runs from ``part_flush_i`` to ``rsp_done_valid_o`` with 42.9 ps, a path from port to port under
the core's budgets, and its worst hold path at BC from ``take_tag_i`` to a write address of the offsets
macro with 14.5 ps. The layout took 20.3 minutes, synthesis included, with at most 1.1 GB in one process,
and ``make eq-unit PNR_DESIGN=ksc_mem_table`` proved it equal to its RTL in 81 seconds.
OpenROAD's design-rule check of this layout (``make pnr-drc-openroad PNR_DESIGN=ksc_mem_table PNR_CORES=1``)
reported 928 markers in its 36 boxes and had checked 348 of them again, each in a box of its own, none found
again, after 35 minutes, when these figures were written. It has not run to its end.

At the 35 % of ``syn/config.mk``, on the RTL with the table's register but before the buffer's own flags,
global routing of the load-data buffer failed on congestion after the hold repair had added 2,702 buffers,
with 9 % of the die over capacity beside the macros at its right-hand edge, so it was laid out at 30 %
instead, which ``syn/config.mk`` now sets. Its global routing then passed with 1,836 hold buffers added. The
first run of the stand-in router's detailed routing, on two threads, was stopped at 70 % of its second
round with 4,901 violations, and the detailed routing was run again from the saved global routing on four
threads (``make pnr-layout PNR_DESIGN=ksc_mem_ldbuf PNR_CORES=4``). It went from 7,866 violations after its first
round to none in 53 minutes, with a peak of 6.6 GB. The layout meets every layout target, with 112.7 ps of
setup slack at WC and 6.4 ps of hold slack at BC, and ``make eq-unit PNR_DESIGN=ksc_mem_ldbuf`` proved it
equal to its RTL. Its OpenROAD design-rule check has not been run.

``ksc_mem_coalescer`` was laid out again under the budgets generated from the final RTL, whose
``take_part_o`` and ``take_tag_o`` are 81.7 and 79.9 ps tighter (``make pnr-unit
PNR_DESIGN=ksc_mem_coalescer PNR_CORES=2``, 10 minutes). It meets every layout target, with 138.6 ps at WC and
15.2 ps of hold at BC, and ``make eq-unit`` proved it equal to its RTL.

On the earlier RTL, ``ksc_mem_ldbuf`` had not changed, but its port budgets had, so it was laid out again with
its new table.
The stand-in router took it from 7,554 violations after its first round to none in 39 minutes, the mend
left no marker, and the layout took 49.9 minutes with a peak of 5.6 GB. It meets every layout target and
was proved equal to its RTL in 5 seconds.

The rows of ``ksc_scheduler``, ``ksc_collector``, ``ksc_writeback`` and ``ksc_mem_tracker`` were laid out
on the RTL of commit 993f029. There the scheduler reserves collector units and grants reclaimed issues by
new rules, and the collector's hand-off, the writeback and the tracker keep cause fault through a
partition's flush. The sources of these units are the same at commit 3517428, which changed only the
completion merge. Each unit was laid out alone on three threads, with the settings of its earlier
layouts, while simulations shared the machine::

    make pnr-unit PNR_DESIGN=ksc_collector PNR_CORES=3
    make pnr-report
    make eq-unit PNR_DESIGN=ksc_collector

Each meets every layout target, and ``make eq-unit`` proved each routed netlist equal to its RTL with the
stages of synthesis as hints. The detailed routing of each had no violation left after its sixth round.
Times include synthesis, and the peak is that of the largest process.

.. list-table::
   :header-rows: 1
   :widths: 22 26 16 12 12 12

   * - Unit
     - Router violations after the first round
     - Hold buffers (% of cells)
     - Layout (min)
     - Peak (GB)
     - Proof (s)
   * - ``ksc_scheduler``
     - 1,583
     - 13.8
     - 2.8
     - 0.9
     - 11
   * - ``ksc_collector``
     - 33,432
     - 24.2
     - 17.4
     - 5.5
     - 216
   * - ``ksc_writeback``
     - 6,793
     - 36.4
     - 6.9
     - 2.6
     - 43
   * - ``ksc_mem_tracker``
     - 3,604
     - 18.9
     - 5.9
     - 2.0
     - 44

In the collector the router then ran two more short passes, which found 4 and 3 spacing violations on M2
and cleared each in one round. Every worst setup path at WC is a port path under the core's
budgets. In the scheduler it runs from ``part_cfg_i`` to the eligibility register ``elig_q``, in the
collector from the operand information ``info_q`` to ``mem_in_o``, in the writeback from ``ld_lend_i`` to
``wr_data_q``, and in the tracker from ``mem_in_i`` to ``mem_in_entry_o``, a path from port to port that
the RTL before this change has too. The worst hold path at BC runs from ``issue_q`` to ``issue_o`` in the
scheduler, from ``int_rsp_i`` into a pool entry in the writeback, and between two registers in the
collector (a staging queue's ``entry_q`` to its ``req_q``) and in the tracker (``trk_count_q`` to
``finished_q``). Against the layouts of the RTL before, the worst setup slack at WC fell from 112.3 to
110.9 ps in the scheduler, from 226.7 to 191.6 ps in the collector, from 410.2 to 350.3 ps in the writeback
and from 172.1 to 168.1 ps in the tracker. The worst hold slack at BC fell from 13.2 to 10.2 ps in the
writeback and from 16.8 to 16.5 ps in the tracker, and rose in the scheduler and the collector.

The units that exact slack reclaim changed were laid out again on the RTL of commit 9a74ada, which the
later commits leave unchanged: the collector with its reclaim unit and reclaim places, the writeback
arbiter with its reclaim entries and load places, the scheduler, fetch, the divergence unit, the memory
tracker, queues, coalescer and load-data buffer, and the scoreboard, whose function argument was renamed.
The memory pipe's budgets were generated again from that RTL first (``syn/port_budgets.py``), and the tag
table was laid out again under its new budgets. The collector and the writeback arbiter (drop path and side
drain), the coalescer (registered look-ahead) and the load-data buffer (read slices) changed again, the
budgets were generated again, and those four and the tag table were laid out on the RTL of commit bdd7113,
which their rows give. Each ran on one to four threads, with other layouts and CI's stages sharing the
machine, by the same targets as above::

    make pnr-unit PNR_DESIGN=ksc_collector PNR_CORES=2
    make pnr-report PNR_UNITS=ksc_collector
    make eq-unit PNR_DESIGN=ksc_collector

.. list-table::
   :header-rows: 1
   :widths: 16 9 8 7 7 7 7 6 5 6 12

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
   * - ``ksc_collector``
     - 436,716
     - 52,836
     - 192.9
     - 72.5
     - 826.8
     - 17.7
     - 317
     - 0
     - 0
     - equivalent
   * - ``ksc_writeback``
     - 212,005
     - 25,648
     - 293.0
     - 61.4
     - 887.2
     - 12.4
     - 215
     - 0
     - 0
     - equivalent
   * - ``ksc_divergence``
     - 63,563
     - 9,532
     - 481.0
     - 72.3
     - 973.9
     - 15.0
     - 153
     - 0
     - 0
     - equivalent
   * - ``ksc_scheduler``
     - 28,851
     - 3,362
     - 98.4
     - 70.9
     - 764.6
     - 16.3
     - 185
     - 0
     - 0
     - equivalent
   * - ``ksc_fetch``
     - 97,617
     - 11,740
     - 292.8
     - 68.7
     - 846.5
     - 16.8
     - 309
     - 0
     - 0
     - equivalent
   * - ``ksc_scoreboard``
     - 32,563
     - 4,025
     - 474.9
     - 84.1
     - 965.3
     - 20.3
     - 166
     - 0
     - 0
     - equivalent
   * - ``ksc_mem_tracker``
     - 155,353
     - 19,267
     - 150.2
     - 71.2
     - 287.3
     - 16.0
     - 207
     - 0
     - 0
     - equivalent
   * - ``ksc_mem_queue``
     - 350,122
     - 42,342
     - 212.3
     - 56.6
     - 824.1
     - 10.9
     - 272
     - 0
     - 0
     - equivalent
   * - ``ksc_mem_table``
     - 52,406
     - 6,586
     - 31.1
     - 71.7
     - 243.2
     - 13.1
     - 112
     - 0
     - 0
     - equivalent
   * - ``ksc_mem_coalescer``
     - 124,259
     - 15,159
     - 68.6
     - 47.6
     - 245.5
     - 6.7
     - 174
     - 0
     - 0
     - equivalent
   * - ``ksc_mem_ldbuf``
     - 38,462
     - 8,879
     - 69.7
     - 50.8
     - 429.3
     - 37.8
     - 154
     - 0
     - 0
     - equivalent

Every unit meets every layout target. Against the layouts of the RTL before exact slack reclaim, the worst
setup slack at WC went from 191.6 to 192.9 ps in the collector, from 350.3 to 293.0 ps in the writeback,
whose worst path now ends in the retire register through the side drain's choice, from 110.9 to 98.4 ps in
the scheduler, from 306.4 to 292.8 ps in fetch, from 502.2 to 481.0 ps in the divergence unit and from
168.1 to 150.2 ps in the tracker. ``make boundary`` passed on the RTL of commit 9a74ada and was not run on
the later RTL. The collector took 766 s on two threads with a peak of 6.6 GB, the writeback 424 s on one
thread, the coalescer 242 s and the tag table 240 s, and the load-data buffer 2,751 s on four threads with
a peak of 6.3 GB. The routed netlist of each was proved equal to its RTL (206 s for the collector, 33 s for
the writeback, 37 s for the coalescer and 12 s for the tag table). OpenROAD's design-rule check
(``make pnr-drc-openroad``) ran to its end on the writeback (1,042 markers in 77 minutes), the coalescer
(1,276 markers in 60 minutes) and the tag table (828 markers in 21 minutes), and none of their markers was
found again in its own box. On the collector it was stopped after 478 of its 2,833 boxes had been checked
again, none of whose markers was found again, and on the load-data buffer it was not run. With a hold margin
of 60 ps the load-data buffer met hold but missed setup at WC by 32.9 ps on the port path from
``tag_part_i`` to ``part_busy_o``, where the hold repair had put two buffers, so its margin is 40 ps.

The divergence unit took four attempts. The stand-in router reached 21,004 violations after its first
round and then ran out of memory at 9.2 GB in its second. The flow's router on the saved global routing
left 310 violations at the pin edge of one stack macro, which lay on an M5 track, as on the tag table.
With the macros moved so that their pins lie between M5 tracks (``syn/macro_pin_tracks.tcl``) two
end-of-line violations on M5 remained at 40 %, and at 35 % none. Those settings were given on the command
line for that run and are now the unit's own in ``syn/config.mk`` and ``syn/syn.mk``, from which the unit
has not been laid out again. Its die grew from 143 to 153 um.

In unit synthesis of the present RTL, the collector's netlist meets with 129.2 ps toward ``mem_in_o`` and
its layout estimate with 7.5 ps (from ``issue_i`` to the region-fault register), and the writeback's with
177.7 and 30.3 ps (``make synth-unit``).

``ksc_mem_ldbuf`` is laid out at 30 % utilization with a hold margin of 40 ps (``syn/config.mk``). With the
flow's margin of 20 ps its layout on earlier RTL missed hold at BC by 23.3 ps after detailed routing, on a
path from a register to ``ld_wr_o``. At 40 ps the repairs after the clock tree added 4,861 and 11,760 hold
buffers and the one at global routing 1,063 more, the router went from 8,146 violations after its first
round to none after its eighth, and the layout meets hold at BC with 37.8 ps and setup at WC with 69.7 ps.

The coalescer's look-ahead ``ctx_free_next_o`` is formed from its registers alone, so no path runs from the
queues through the coalescer back into the queues. The coalescer alone meets with 151.2 ps in synthesis,
the load-data buffer with 251.4 ps, now that each of its four macro slices has its own copy of the read
tag, and the whole pipe (``make synth-unit UNIT=ksc_mem_pipe``) with 42.3 ps, from ``mem_in_i`` to a
queue's credit. That figure moved between 36 and 123 ps over runs of nearly the same RTL. The budgets
generated from it add up on every net between the sub-modules, ``take_valid`` with 43.4 ps to spare.

All seventeen designs laid out on the RTL of release 1.0 met every layout target and were proved equal
to their RTL (``ksc_safety`` and ``ksc_divergence`` were laid out and proved by the same targets). The
memory pipe was laid out as its five sub-modules and the register file as its bank and its control block
(``ksc_rf_bank`` stands for the four identical banks). Every gate of that core outside ``ksc_core``,
``ksc_subcore`` and their reset stages lay in a routed layout that met the targets. The eight units whose synthesis rows were of release 1.0 are ``ksc_collector``,
``ksc_fetch``, ``ksc_fma_pipe``, ``ksc_int_pipe``, ``ksc_scheduler``, ``ksc_scoreboard``,
``ksc_slot_manager`` and ``ksc_writeback``. In the final constraints that ``make pnr-unit`` wrote for
them (``6_final.sdc``), every port bit but ``clk_i`` has a minimum and a maximum delay of its own. Each of
them took 3 to 18 minutes on two threads, synthesis included, the longest being ``ksc_collector``, and
each proof under four minutes. The proof of ``ksc_slot_manager`` needed the stages of synthesis as hints
(Equivalence). The worst setup path of every routed unit is a port path with the core's budgets, except
in ``ksc_int_pipe``, where it runs from the merged carry register to a lane's sum. The worst hold slack at
the fast corner lies between 12.3 and 20.3 ps, mostly below the 20 ps margin at which hold repair aims,
because the repair of the flow stops at its buffer limit after the clock tree and ``syn/repair_hold.tcl``
then closes what is left. Hold buffers are a large share of the cells (about 38 % of ``ksc_writeback``,
24 % of ``ksc_collector``, 23 % of ``ksc_fetch``, 18 % of ``ksc_int_pipe`` and 17 % of ``ksc_fma_pipe``),
because the port clock of each corner carries the whole spread of that corner's tree.

``ksc_divergence`` was routed on earlier RTL by the flow's own router (``PNR_MACRO_STANDIN=0``), but on
the RTL of this release that router left 597 violations after four rounds, all at the pin edges of the two
macro columns, and 866 with a macro halo of 6 um instead of 2 um. Its layout of that RTL was routed by the
stand-in (``make pnr-unit PNR_DESIGN=ksc_divergence``), whose detailed routing went from 17,710 violations
in its first round to none in its eighth, in 1 hour 39 minutes on two threads with a peak of 9.0 GB.

The row of ``ksc_divergence`` in the table is of its RTL at commit 993f029, which keeps cause fault through
a partition's flush. Its sources are the same at commit 3517428. It was laid out the same way, by the
stand-in, on three threads while other layouts and simulations shared the machine::

    make pnr-unit PNR_DESIGN=ksc_divergence PNR_CORES=3

The stand-in's pin access took 17 minutes, and its detailed routing went from 20,226 violations after the
first round to 4,955, 4,149, 247, 37, 4, 4 and none in its eighth, in 63 minutes more with a peak of 9.3
GB, the most of any step. The mend then solved 8 windows and left no marker. The whole layout took 84
minutes, synthesis included. It meets every layout target, and ``make eq-unit
PNR_DESIGN=ksc_divergence`` proved the routed netlist equal to its RTL in 23 seconds with the stages of
synthesis as hints. Hold buffers are 15,078 of its 63,420 cells (23.8 %). The worst setup path at WC runs
from the port ``rank_i`` to the intake's stored read data (``u_intake.u_store.g_flop.rd_data_q``), a port
path under the core's budgets, and the worst hold path at BC from ``ctrl_in_i`` into an entry of the same
store (``mem_q``). Against the layout of release 1.0, the worst setup slack at WC rose from 453.5 to 502.2
ps and the worst hold slack at BC fell from 16.3 to 15.4 ps.

``ksc_rf_bank`` was routed by the stand-in. Its detailed routing took about 45 minutes on two threads, and
the router's mending pass left no violation. An earlier layout of ``ksc_slot_manager``, on earlier RTL,
used the whole hour of ``make eq-unit`` and left 64 compare points undecided, among them the barrier's
``release_q`` with a cone of about 88,000 gates.

The memory pipe is wiring only over its tracker, instruction queues, coalescer, tag table and load-data
buffer, and each is laid out as a design of its own from the same configuration and constraints. As a whole
it did not lay out on earlier RTL: the stand-in router's pin access alone would have taken about three
hours, and the flow's router left 1,104 violations at two macro columns and in a congested area. The
tracker and the queues carry the core's port budgets. The coalescer, the load-data buffer and the tag table
carry budgets on the ports that join them, generated from the whole pipe's timing by
``syn/port_budgets.py`` into ``syn/budgets`` and read by ``syn/ksc_core.sdc`` (Memory pipe, Layout of the
sub-modules). Ten of their ports toward the tracker and the queues keep the core's budgets,
because the split budget would not fit.
The coalescer was changed so that its high half takes the instruction from registers loaded with the low
half, which removed its port-to-port paths (it missed by 36.7 ps alone before). The load-data buffer
needed 35 % utilization for the hold buffers in front of its 17 macros (``syn/config.mk``, now 30 %), and the
stand-in routed it in 47 minutes to no violation.

The tag table is routed by the flow's own router, and that routing is then mended in place (Routing at
the macros). Its three macros stand at the bottom, left and right edges of the core. Detailed routing
left 4 violations after 4 rounds, all at the left pin edge of the right-hand macro near (100, 100) um:
spacing and end-of-line spacing on M4 between the wire of one pin, the macro and its ground stripe, and a
short on M5 between the wires of two neighbouring pins. The tightest area of global routing lay about
15 um to the left of them and 10 um lower, with 6.3 % of the die over capacity, and held none. The first
pass of the mend left all 4, and routing the three nets again cleared them. The layout took 5.1 minutes
on three threads with a peak of 1.1 GB::

    make pnr-unit PNR_DESIGN=ksc_mem_table PNR_MACRO_STANDIN=0 PNR_MEND_FLOW_ROUTE=1 PNR_CORES=3

``make eq-unit PNR_DESIGN=ksc_mem_table`` proved the routed netlist equal to its RTL in 22 s. A second run
of the same command on two threads took 7.0 minutes and wrote the same netlist and DEF. The worst setup
path at WC runs from the stored facts of a tag (``info_q``) to ``tag_part_o``, whose budget from the
whole pipe is 2,120.6 ps.

Without the mend, the same 4 violations made extraction refuse the layout, so it had no timing after
routing, although its global routing met with 23.6 ps of setup at WC and 20.0 ps of hold at BC. The
stand-in router had 39,969 violations at 90 % of its first round after 37 minutes and was stopped. The
flow's router with 30 % utilization instead of 40 % left 393 violations, 323 of them on M4 at the macros'
pins, and unrouted nets, so the utilization stays at 40 %.

``ksc_regfile`` as a whole (four banks and 80 macros) has not been laid out. It is wiring only, so it is
laid out as its bank (``ksc_rf_bank``, which stands for the four identical banks) and its control block
(``ksc_rf_ctrl``: the scrubber, the injector, port sharing, the write-back buffer, fault reports, the init
sweep and the predicate file). Each bank now chooses its own read and write sources, so no request, write
data or read data passes through the control block, whose die fell from 453 um to 125 um (Register file,
Read and write sources). Before that change the control block missed setup by 339.8 ps at WC on the write
data that passed from ``wr_i`` to the bank under the 450 ps port-to-port budget. The bank's detailed
routing by the stand-in took 51 minutes, from 8,673 violations to none.

Design rules by the other checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

OpenROAD's check (``make pnr-drc-openroad PNR_DESIGN=<unit>``) has confirmed no violation on the layouts in
the table below. Every marker of its boxes lay within 0.1 um of a line 2 um beyond a tile edge, where the
check cuts wires. The flow's own check (``7_drc.rpt``) also reports none on these layouts. Except on
``ksc_safety``, the second check of these runs gathered the markers of one tile into one box. That found 9
markers again on ``ksc_fma_pipe``, at three places, and 27 on ``ksc_slot_manager``, at 21 places, all on such
lines. A box of its own for each of these places, as the script now uses, found nothing there. An inspection
of the GDS at the first place of ``ksc_fma_pipe`` showed the M3 wire of ``net3662`` running unbroken across
the 8 nm gap that the marker reports. That inspection is not a check, and no target repeats it. A box that
holds another runs every tile that the smaller one runs, so the units where the gathered boxes found nothing
have nothing in boxes of their own either. The table gives the figures of each run, in boxes of 20 um unless a
size is named. The first six rows ran on one core (``PNR_CORES=1``), and ``ksc_mem_table``, the five rows
from ``ksc_rf_bank`` to ``ksc_mem_queue`` and ``ksc_fetch`` on two threads (``PNR_CORES=2``) while other
layouts shared the machine, so their times are longer than the check alone would take:

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 12 12 16 16

   * - Unit
     - Boxes
     - Markers
     - Found again
     - Time (min)
     - Peak memory (GB)
     - Box (um)
   * - ``ksc_safety``
     - 9
     - 66
     - 0
     - 2.4
     - 1.4
     - 20
   * - ``ksc_divergence``
     - 25
     - 467
     - 0
     - 16.5
     - 3.3
     - 30
   * - ``ksc_scoreboard``
     - 81
     - 384
     - 0
     - 16.6
     - 2.2
     - 20
   * - ``ksc_int_pipe``
     - 81
     - 378
     - 0
     - 27.4
     - 2.3
     - 20
   * - ``ksc_fma_pipe``
     - 81
     - 638
     - 0 (9 in gathered boxes)
     - 38.2
     - 2.5
     - 20
   * - ``ksc_slot_manager``
     - 81
     - 1,185
     - 0 (27 in gathered boxes)
     - 46.0
     - 2.9
     - 20
   * - ``ksc_mem_table``
     - 36
     - 863
     - 0
     - 24.1
     - 2.5
     - 20
   * - ``ksc_writeback``
     - 100
     - 962
     - 0
     - 78.9
     - 3.2
     - 20
   * - ``ksc_rf_ctrl``
     - 49
     - 503
     - 0
     - 18.7
     - not measured
     - 20
   * - ``ksc_rf_bank``
     - 49
     - 236
     - 0
     - 6.9
     - 1.5
     - 20
   * - ``ksc_mem_ldbuf``
     - 64
     - 199
     - 0
     - 6.9
     - 1.8
     - 20
   * - ``ksc_mem_coalescer``
     - 81
     - 1,245
     - 0
     - 80.9
     - 3.2
     - 20
   * - ``ksc_mem_tracker``
     - 81
     - 689
     - 0
     - 50.8
     - 2.9
     - 20
   * - ``ksc_mem_queue``
     - 100
     - 833
     - 0
     - 75.7
     - 3.3
     - 20
   * - ``ksc_fetch``, new opcodes
     - 256
     - 909
     - 0
     - 88.4
     - 3.1
     - 20
   * - ``ksc_safety``, two sub-cores
     - 9
     - 82
     - 0
     - 1.4
     - 1.6
     - 20
   * - ``ksc_launch_dist``, two sub-cores
     - 9
     - 75
     - 0
     - 1.6
     - 1.2
     - 20
   * - ``ksc_done_merge``, two sub-cores
     - 1
     - 0
     - 0
     - 0.1
     - 0.3
     - 20
   * - ``ksc_scheduler``, commit 993f029
     - 100
     - 291
     - 0
     - 11.8
     - 2.2
     - 20
   * - ``ksc_mem_tracker``, commit 993f029
     - 81
     - 661
     - 0
     - 38.6
     - 2.9
     - 20
   * - ``ksc_divergence``, commit 993f029
     - 25
     - 392
     - 0
     - 16.3
     - 3.3
     - 30

``ksc_mem_table`` was checked on two threads (``PNR_CORES=2``) in the final form of the script, with a box
of its own around each place (650 boxes). The three rows that name two sub-cores are of those layouts
(Results, Layout), checked on two threads by ``make pnr-drc-openroad``, which found none of their markers
again in boxes of their own.

The rows that name commit 993f029 are of the layouts on that RTL (Results, Layout), checked one after the
other on three threads by ``make pnr-drc-openroad PNR_DESIGN=<unit> PNR_CORES=3``. The 291 markers of
``ksc_scheduler`` and the 661 of ``ksc_mem_tracker``, mostly end-of-line keep-out on M2 to M6, corner
spacing on M2 and metal spacing on M3, all lie within 0.1 um of a line 2 um beyond a tile edge by the
coordinates of their reports. None was found again, in 217 and 532 boxes of their own. The rows of
``ksc_writeback`` and ``ksc_mem_tracker`` that name no commit are of their layouts before it.

``ksc_divergence`` was checked on one core instead, in boxes of 30 um as on its release 1.0 layout, while
other layouts and simulations shared the machine (``make pnr-drc-openroad PNR_DESIGN=ksc_divergence
PNR_CORES=1 PNR_DRC_BOX=30``). Its 392 markers are mostly end-of-line keep-out (246), metal spacing and
corner spacing on M2 to M4, and none was found again in 294 boxes of their own. Its row that names no
commit is of its release 1.0 layout.

The layouts of the five rows from ``ksc_rf_bank`` to ``ksc_mem_queue`` were made again from the final RTL for
these runs (``make pnr-unit``), and each gave the same slacks as its row in Results, Layout. Every one of
their 3,202 markers lies within 42 nm of a line 2 um beyond a tile edge, measured from the coordinates of the
reports with tiles of 7 routing cells (3.99 um) from the die origin. No GDS was inspected for these runs.
The row of ``ksc_fetch`` is of its layout with the new opcodes in Results, Layout, and its 909 markers lie
within 42 nm of such lines as well.

On the release 1.0 layout of ``ksc_scheduler`` an earlier form of the script, with boxes of 40 um, found
205 markers and none of them again. The check has not been run to its end on ``ksc_collector``, and not at
all on its layout of commit 993f029. On its release 1.0 layout, 225 boxes found 3,389 markers on two threads,
every one of them within 0.1 um of a line 2 um beyond a tile edge. Their check again (2,693 boxes) was
stopped after 42, because it ran at about 6 boxes a minute and would have taken about seven hours, so no
marker of ``ksc_collector`` has been confirmed or cleared.

On ``ksc_mem_tracker`` and ``ksc_mem_queue`` an earlier form of the check, which checked the markers of
one tile again in one shared box, confirmed 8 and 13 markers of M1 to M3 spacing, corner spacing and
end-of-line keep-out near the lines where its tiles cut wires. The final form, in the table above, found
the same 689 and 833 markers in its first pass and none of them again in boxes of their own.

The platform's KLayout deck has not run to its end on any unit. Its latch-up rule ``ACTIVE.LUP.1`` sizes
the active area of every transistor by 30 um and merges the result, and on a small die each of these
shapes overlaps nearly all the others. On ``ksc_safety`` (14,011 instances, 14,248 shapes of n-type
transistors) the deck reached that rule after about 1.5 minutes and was stopped after 8 more minutes in it,
at 3.3 GB. On a flattened copy it was stopped after 3 minutes in that rule at 4.8 GB, still growing by
about 1 GB a minute. The deck itself sets deep mode, 8 threads and tiles of 1 mm, and deep mode switches the
tiles off. It reads no variable but its input and report files, so neither the mode nor the rule can be
changed from KLayout's command line. On the larger units the deck was stopped in earlier runs after 15 to
41 minutes in the rules of the layers below metal, on ``ksc_scheduler`` in ``GATE.AUX.2``, which sizes
every gate by 1 mm.

With ACTIVE left out, the rest of the deck ran to its end on ``ksc_safety`` (``make pnr-drc-klayout
PNR_DESIGN=ksc_safety PNR_DRC_LEAVE_OUT=11/0``) in 20.5 minutes on one core, with a peak of 1.5 GB, and
reported 677 violations in 13 of its 258 rules. Three rules on V1 (``V1.M1.EN.1`` twice and
``V1.M2.AUX.2``) took 10 of those minutes. A flattened copy was no faster up to those rules, and the deck
has not been run on the larger units (130,000 to 700,000 instances). Every rule on ACTIVE, among them
``ACTIVE.*``, ``GATE.ACTIVE.*``, ``GCUT.ACTIVE.S.1``, the enclosures of ACTIVE by NSELECT and PSELECT and
the latch-up rule, checked nothing in this run. Each place was matched to the cells and shapes that lie
there, and one place of each kind was inspected in the GDS. The judgements below come from that
inspection and are not a check:

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Rule
     - Count
     - Place and judgement
   * - ``GATE.S.1``
     - 77
     - At fillers ``FILLERxp5``, every one. The gates there stand on the 54 nm pitch, and the marker spans
       the 88 nm between the gates on either side of the filler's gate. That gate ends 0.5 nm short of
       the gates of the logic cells, the likely cause. Not a fault of the layout.
   * - ``LIG.LISD.S.7``, ``LIG.S.4-5``, ``LIG.SDT.S.8``, ``V0.S.1``, ``V1.S.4``
     - 16, 4, 4, 8, 12
     - Inside the library cells ``DFFHQNx1``, ``DFFASRHQNx1`` and ``TIEHIx1``, once for each orientation.
       These lie in the PDK's own cell layouts, which the layout cannot change.
   * - ``M4.S.5``, ``M5.S.5``
     - 478, 58
     - Routed wires on adjacent tracks that run side by side for less than 44 nm, for example a wire that
       ends at a via where the next track's wire begins. Real under the deck. The rule is not in the
       technology LEF, so the router does not know it.
   * - ``M4.S.3``, ``M4.S.4``
     - 10, 4
     - A wire end less than 40 nm from the M4 pad of a power-grid via on the adjacent track. Real under the
       deck, and also not in the technology LEF.
   * - ``V2.M3.AUX.2``, ``V4.M5.AUX.2``, ``V5.M6.AUX.2``
     - 1, 2, 3
     - Inside via cells: five in the power grid's via arrays, whose cuts are narrower than the straps they
       join, and one in the router's ``VIA56``, not traced to its instances.

Gate level
~~~~~~~~~~

The whole core of this release was synthesized by ``make synth`` (1,039,479 cells, 193,402 registers, 104
macros) and simulated at gate level.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Target
     - Outcome
   * - Smoke test
     - ``make gl-smoke``
     - Passed: 6 s of wall time.
   * - Random test ``random_1``
     - ``make gl-smoke GL_TEST=random_1``
     - Passed: 920 retires checked, 34 s of wall time.
   * - Reset from unknown values
     - ``make gl-reset-x``
     - Passed: no control output held an unknown bit in the 200 cycles after reset (3 s of wall time).

As a probe of the reset check, the same testbench with the reset never asserted was run once on a copy
of an earlier netlist. It failed with 2,200 unknown samples (``irq_o`` and the ``retire_o`` valid bits
among them), so the check sees an output that reset does not set.

The netlist of two sub-cores from ``make synth`` on the final RTL (Results, Synthesis) was simulated in the
same way. The testbench leaves out its parameter assignment of ``ksc_core`` under ``KSC_GATE_LEVEL``, which
``make gl-smoke`` defines, because the netlist has no parameters, and so it runs with two sub-cores, as the
netlist has.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Target
     - Outcome
   * - Smoke test
     - ``make gl-smoke``
     - Passed, 12 retires, 30 s of wall time.
   * - Random test ``random_1``
     - ``make gl-smoke GL_TEST=random_1``
     - Passed, 920 retires checked (455 on sub-core 0 and 465 on sub-core 1), 107 s of wall time.
   * - Reset from unknown values
     - ``make gl-reset-x``
     - Passed: no control output held an unknown bit in the 200 cycles after reset, 37 s of wall time.

The netlist with the new opcodes, from ``make synth`` on the RTL of commit 86c53a5 (Results, Synthesis), was
simulated with the testbench of that commit, whose random kernels draw IDP4 and the packed FP16 and FDOT2
instructions.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Target
     - Outcome
   * - Smoke test
     - ``make gl-smoke``
     - Passed, 12 retires, 69 s of wall time.
   * - Random test ``random_1``
     - ``make gl-smoke GL_TEST=random_1``
     - Passed, 904 retires checked (472 on sub-core 0 and 432 on sub-core 1), 155 s of wall time.
   * - Reset from unknown values
     - ``make gl-reset-x``
     - Passed: no control output held an unknown bit in the 200 cycles after reset, 26 s of wall time.

The twelve kernels of ``random_1`` hold 904 instructions, each retired once, and 61 of them are new: 35
IDP4, 6 HADD2, 5 F2H2, 4 HMIN2, 4 FDOT2, 3 HFMA2, 3 H2F and 1 HMAX2. No HMUL2 was drawn. The test has no
listing of its kernels, so they were counted from one more run of the same test on the same netlist, with a
copy of the testbench outside the repository that prints every kernel word. That run passed, and its
summary lines matched those of the first run. The netlist of commit c086a6c passed the same three runs
with the same retire counts.

Not run
~~~~~~~

The following steps of a release have not been run or did not finish:

- layouts of ``ksc_mem_pipe`` and ``ksc_regfile`` as a whole (above);
- OpenROAD's design-rule check to its end on ``ksc_collector`` and on ``ksc_scheduler`` in its final form
  (Design rules by the other checkers);
- KLayout's design-rule deck to its end on any unit, because its latch-up rule does not end, and the deck
  without ACTIVE on any unit but ``ksc_safety``;
- layout of the whole core, whose global placement ran out of memory in an earlier trial (604 um square
  floorplan, 87 macros, stopped at a peak of 7.4 GB), and so recovery and removal of the reset after a
  clock tree of the core;
- the other top-level tests at gate level, and gate-level runs of the routed unit netlists;
- hold timing before layout, which synthesis does not check.

With two sub-cores, the following have not been run or did not pass:

- OpenROAD's design-rule check of the final layouts of ``ksc_mem_ldbuf`` and ``ksc_mem_coalescer`` (not
  run) and of ``ksc_mem_table`` (stopped unfinished);
- KLayout's deck on every new layout;
- layouts of the units of a sub-core other than ``ksc_slot_manager``, ``ksc_int_pipe``, ``ksc_fma_pipe``,
  ``ksc_fetch``, ``ksc_scheduler``, ``ksc_collector``, ``ksc_writeback`` and ``ksc_divergence``, whose RTL
  did not change;
- OpenROAD's design-rule check of the layouts of ``ksc_int_pipe`` and ``ksc_fma_pipe`` with the new opcodes;
- OpenROAD's design-rule check of the layouts of ``ksc_collector`` and ``ksc_writeback`` on the RTL of
  commit 993f029, which was left out for time (the collector's would take about seven hours);
- a layout of the whole core, or of ``ksc_mem_pipe`` as a whole, at two sub-cores.

Run time of CI
--------------

``.ci/run`` runs ``make ci``, whose six stages run side by side on one count of ``JOBS`` (every processor
by default). The table gives the processor time of each part, measured part by part on the shared
eight-core development machine at a load of 9 to 14, and the wall time of whole runs.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Part
     - Processor time
   * - Lint (Verilator and slang, one and two sub-cores)
     - about 120 s
   * - Elaboration check
     - about 7 s
   * - Unit testbenches
     - about 100 s
   * - Top-level tests, from one build of the testbench
     - about 9,000 s, most of it the 40 deep random seeds at 65 to 110 s each
   * - Coverage in Verilator
     - about 1,000 s to build and 4,800 s to run
   * - Mutants
     - about 430 s
   * - Formal proofs and their simulator runs
     - about 1,400 s
   * - All of ``make ci``
     - about 16,000 to 17,500 s

On a clean clone of the final RTL, with ``HOME`` empty, ``.ci/run`` passed in 3,762 s (62.7 minutes) on
eight cores, with every stage passing (coverage 3,693 s, test 3,761 s, formal 1,163 s, mutants 1,202 s, lint
276 s and elaboration 13 s of wall time, side by side). Layouts and the proofs' test bugs took four to five of
the cores for the first 53 minutes of that run (load 11 to 17), so the figure is higher than an idle machine
would give, which the processor time puts at about 36 minutes. A run restricted to two cores with
``taskset -c 6,7`` (``nproc`` 2), on an earlier form of the same scripts and beside the same load, had finished
103 of 160 simulator tests and 78 of 117 coverage runs after 85 minutes, which projects to 155 to 160 minutes,
and it was stopped unfinished. Neither figure meets its aim (30 minutes on eight cores, within CI's two hours on
two cores), and the README lists the miss.

The figures above predate a change to the deep random test, which used to run far past its target. Its
drains, each of 10,000 to 50,000 cycles, ran one after another and held back the pause of the launches, and
the last few warps then took 20,000 to 140,000 cycles under the slow port phases. A seed now starts its
events between 10% and 40% of the target and runs each drain beside the later events. It stops launching
once the warps in flight are expected to reach the target, every event has ended and every range it checks
is met, and from then on the ports answer at once. The expected retires of a warp are its kernel's length
scaled by the retire ratio of the warps that completed, because loops make a warp retire more than its
length. With that change the 40 CI seeds simulate 3,145,482 cycles instead of 4,711,866 and the four
two-sub-core seeds 327,848 instead of 431,362, each seed measured by ``make test-top-deep_random_<n>`` or
``make test-top-sc_deep_random_<n>``. The figures before the change are those of the run above, which the
unchanged test gives again seed for seed on the RTL measured. At that run's processor time per cycle the
change saves about 1,700 s. Every seed still passes with at least 40,000 retires and every range of
the test, and across the 40 seeds the deepest stack is 16 and 144 kills and halts met memory instructions.

Both stages start their longest runs first, so that no long run is left to start last. Coverage runs the
deep random seeds and then the runs that took 80 s or more, longest first. The top-level tests start with
the two-sub-core random seeds and the tests that took 80 s or more, then the 40 seeds.

The packed FP16 and dot-product instructions nearly triple the cells of each FMA lane, and the simulator's
time grows with them. The 31 top-level tests that the run above and the next one both finished took
4,200 s of processor time against 3,334 s, about a quarter more, and the table above does not include that.
``.ci/run`` on a clean clone of commit 48f652e, restricted to two cores with ``taskset -c 6,7`` and with
other runs on the remaining cores, was stopped after 80 minutes. It had then finished the coverage build,
the unit testbenches, 34 top-level tests and 7 coverage runs, all passing, with 9,408 s of processor time,
and formal, mutants, lint and elaboration had not started. At that rate the whole run takes about three
hours on two cores.

``make ci`` was then run in the same clone, brought to the final commit, on six job slots of the eight-core
machine, with a layout on four threads beside it for the first half hour. Lint passed after 206 s,
elaboration after 18 s, mutants after 1,450 s and formal after 1,669 s. The coverage stage ended after
3,768 s and failed on one run: ``sc_kill_holding`` in Verilator on seed 41 no longer reached a kill with a
memory instruction of sub-core 0 in flight, because the new opcodes in the flooding kernels change its
stimulus. That run now uses seed 42 (``dv/tests/subcore.mk``), passed, and the coverage report then passed
with 99.2% of lines, 98.8% of branches and 351 of 351 cover points. The test stage took 4,400 s, with 12,956 s of the simulator's processor time over its 151 tests against 9,736 s in the run above. Its one failure was the same test on seed 41, and its rerun on seed 42 passed before the stage's summary, which then passed. On the present RTL, ``.ci/run`` on a clean clone of commit 9b2399e with ``HOME`` empty passed in 1,590 s
on the eight-core machine with no layout beside it (coverage 1,517 s, test 1,589 s, formal 621 s, mutants
554 s, lint 125 s and elaboration 5 s of wall time, side by side), with 5,636 s of the simulator's processor
time over 160 top-level tests. That meets the aim of 30 minutes on eight cores. The two-core aim was not
measured on this RTL and is taken as unmet.

On the present RTL, ``.ci/run`` on a clean clone of commit bdd7113 with ``HOME`` empty passed, with
``make ci`` taking 3,053 s on the eight-core machine while layouts took four to six of its cores (test
3,053 s, coverage 2,900 s, formal 845 s, mutants 725 s, lint 221 s and elaboration 8 s of wall time, side by
side), with 6,337 s of the simulator's processor time over 172 top-level tests. The time on an idle machine
was not measured.
