Safety manager
==============

The safety manager (``ksc_safety``) is the APB4 slave of the core. It holds the register map, runs the
state machine of each partition, collects fault events into per-partition flags and drives
``fault_status_o`` and ``irq_o``. Every configuration output is a register, so the rest of the core sees a
new value in the cycle after the APB access phase that wrote it. The registers, their refusal rules and the
state machine are specified in the interface document, section Registers. The file list is
``rtl/safety/safety.f``. The fault intake (``ksc_safety_faults``) is a module of its own, which sorts the
events of every sub-core into per-partition flags and holds the clear-pending flags.

Sub-cores
---------

The parameter ``SubCores`` (1 or 2, default 1) sets the number of sub-cores that the safety manager
serves. The partition registers, states and fault flags are shared, and every port that belongs to one
sub-core is an array indexed by the sub-core:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Per sub-core s
   * - ``core_cfg_o[s]``
     - slot owners from ``SLOT_OWNER0`` and ``SLOT_OWNER1`` (s = 0) or ``SLOT_OWNER2`` and ``SLOT_OWNER3``
       (s = 1), and the shared scrub interval
   * - ``rf_inject_o[s]``, ``mask_inject_o[s]``
     - the injection pulse, valid only in the element named by the ``subcore`` field of the write. The
       other element stays zero
   * - ``rf_init_done_i[s]``
     - ``STATUS.init_done`` is the AND over the sub-cores
   * - ``inject_busy_i[s]``
     - refuses an ``INJECT_RF`` write only when it names sub-core s
   * - ``region_zeroed_i[s][p]``
     - ends the clear-pending flag of partition p in sub-core s
   * - ``fault_evt_i[s][i]``
     - fault sources of sub-core s. The memory pipe reports on ``[0][FaultSrcMem]``, and
       ``[1][FaultSrcMem]`` must be tied off
   * - ``ecc_corrected_i[s]``, ``starve_wd_i[s]``, ``progress_wd_i[s]``
     - counted or ORed over the sub-cores
   * - ``issued_i[s]``, ``reclaimed_i[s]``
     - ``ISSUED`` and ``RECLAIMED`` bits [10:0] for s = 0 and [26:16] for s = 1

``part_resident_i``, ``part_busy_i`` and ``tags_held_i`` are ORed or summed over the whole core by the top
and are not arrays. With ``SubCores`` = 1 the module behaves as before the second sub-core was added, with
these exceptions: ``STATUS.subcore1``, ``STATE.fault_subcore`` and bits [26:16] of ``ISSUED`` and
``RECLAIMED`` read 0, ``SLOT_OWNER2`` and ``SLOT_OWNER3`` are unmapped, and an ``INJECT_RF`` or
``INJECT_MASK`` write whose ``subcore`` bit is set is refused.

APB access
----------

The slave never inserts wait states, and it splits the work of a transfer over its two phases. In the
setup phase (``psel_i`` high, ``penable_i`` low) the address is decoded, and for a write the strobed bytes
are merged with the current register value into a candidate value. The refusal checks that depend only on
configuration registers are made then and registered: the budget, collector-minimum and tag-quota sums,
the region order, range and overlap checks, the injection bit range, the ``subcore`` bit of an injection
with one sub-core and ``pprot_i[0]``. A write to ``INJECT_RF`` also registers ``inject_busy_i`` of the
register file that its ``subcore`` field names, so that flag never reaches ``pslverr_o`` in the cycle it
changes. The slave also registers the address, ``pwrite_i``, the candidate, the command bits and the set
of partitions that a slot-owner write moves slots between.

In the access phase ``pslverr_o`` is an AND-OR of these registers with the partition states of that cycle.
The rules that name a state (command legality, DISABLED for the collector minimum, tag quota and region,
DISABLED for both partitions of an owner change in any of the four owner registers) are applied there.
``prdata_o`` is selected from the held address over the register values of the access phase. An accepted
write updates its register at the end of the access phase.

The outcome of every transfer is the same as if the whole check ran in the access phase, except for the
injection busy flag. Configuration registers change only by APB writes, and the write of a transfer is in
place before the setup phase of the next one, so a back-to-back transfer sees it. A fault event or a
change of residency between the two phases moves only the state, which is read in the access phase. The
busy flag of the setup phase can miss the pulse of an injection accepted in the cycle before, which is
still on its way to the register file's queue. The register file keeps one queue entry free for exactly
that pulse (``inject_busy_o`` is high from one free entry), so an injection accepted on the older flag
always finds room. A busy flag that falls between the two phases still refuses the write, as it would have
one cycle earlier. The setup registers have no reset, because the core's reset ends a few cycles after
that of the port and a setup phase may fall in between.

Cycle timing
------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - t
     - APB access phase of a write, or a pulse on ``fault_evt_i``, ``starve_wd_i``, ``progress_wd_i`` or
       ``ecc_corrected_i``
   * - t + 1
     - register, ``FAULT`` flag and state updated. ``part_cfg_o``, ``core_cfg_o``, ``fault_status_o`` and
       ``irq_o`` show it. ``rf_inject_o`` or ``mask_inject_o`` pulses for an accepted injection write.

A fault is thus visible one cycle after its event, against a limit of 16 (``make test-safety`` measures
it), whatever the other sub-core reports in the same cycle. A state change caused by
``part_resident_i`` or ``part_busy_i`` falling in cycle t is seen in cycle t + 1 as well.

Fault sources
-------------

``fault_evt_i`` has ``NumFaultSrc`` = 7 + ``NumParts`` entries per sub-core, indexed by the ``FaultSrc``
constants of ``ksc_pkg``. All entries of every sub-core are taken in every cycle, and each valid event sets
the flags of the partition it names, so events of every partition, source and sub-core in one cycle all
reach ``FAULT``, ``fault_status_o`` and ``irq_o`` in the next cycle. No source waits for another.

Of several fatal events for one partition in one cycle, the intake keeps the class of sub-core 0's lowest
source index, or of sub-core 1's lowest when sub-core 0 has none. The sub-core of that event is recorded
with the class in ``STATE.fault_subcore`` and ``fault_status_o[p].fault_subcore``. Both hold until every
fatal flag of the partition is clear, and then return to 0 together.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Index
     - Constant
     - Source
   * - 0
     - ``FaultSrcRfRead``
     - register file, double-bit error of a collector read, one partition granted per cycle in rotation
   * - 1
     - ``FaultSrcRfScrub``
     - register file, double-bit error of a scrub read
   * - 2
     - ``FaultSrcPred``
     - register file, parity error of the predicate read
   * - 3
     - ``FaultSrcDivExec``
     - divergence unit, execution fault of the resolve stage
   * - 4
     - ``FaultSrcRegion``
     - collector, register read outside the partition's region
   * - 5
     - ``FaultSrcMem``
     - memory pipe, response whose tag is not outstanding (unowned)
   * - 6
     - ``FaultSrcRfVerify``
     - register file, double-bit error of the verify read of an injection
   * - 7 to 10
     - ``FaultSrcDivMask`` + p
     - divergence unit, bad stack entry read back or mask parity error of a warp of partition p

Each sub-core's register file counts the corrections in its own banks on ``ecc_corrected_i[s]``. A
partition's ``ECC_CORRECTED`` adds the corrections of both sub-cores, so two in one cycle add 2, and it
saturates at 0xFFFF. A watchdog pulse of either sub-core's scheduler sets the partition's flag.

The interface document gives the cycles from detection in each unit to ``irq_o`` (section Fault reports)
and the class that is recorded when events of one partition meet (section Faults and interrupts).

Partition state machine
-----------------------

The state of each partition is a register in ``part_cfg_o[p].state``. The transitions are those of the
state table in the interface document. Within one cycle the safety manager applies, in order: the
register write, counter updates, new fault flags (which win over a write-one-to-clear of the same flag),
the first fatal class, and then the state step, in which a fatal event wins over a command. HALTED moves to
DISABLED at the end of the access phase of the write that clears the last fatal flag.

``fault_status_o[p]`` is a register loaded with the next state, ``halted`` (next state HALTING or HALTED)
and the next recorded class, so it always equals the ``STATE`` register. ``irq_o[p]`` is a register loaded
with the next ``CTRL.irq_en`` AND any next ``FAULT`` flag. ``part_flush_o[p]`` is a register loaded with
next state KILLING or HALTING, so it is high exactly while the state is KILLING or HALTING and the units
that receive it see no decode of the state.

Region clear after enable
-------------------------

A partition owns the rows of its region only while it runs. When it enters RUNNING from DISABLED, the slot
manager first zeroes its region, so a latent double-bit error left there by an earlier fault must not halt
it. The clear runs in the register file of every sub-core, and the two clears can end in different
cycles. The safety manager therefore keeps a clear-pending flag per sub-core and partition, which is set
in the cycle in which the state becomes RUNNING. The flag of sub-core s falls in the cycle after
``region_zeroed_i[s][p]`` is seen high, or after the partition reaches DISABLED or HALTED, which a kill or
halt during the clear leads to.

A double-bit event of a register-file maintenance read, on ``fault_evt_i[s][FaultSrcRfScrub]`` or
``fault_evt_i[s][FaultSrcRfVerify]``, is treated as unowned when its partition is DISABLED or the
clear-pending flag of that partition in sub-core s is high in the cycle the event arrives. It sets
``UNOWNED[1]`` and nothing else, so the partition records no fatal flag and the event moves no state. Both
flags are read from registers in that cycle. A scrub find in such a region is thus reported, because it
may point to a hard fault of the RAM, and a verified injection into the region is reported within its
limit in ``UNOWNED`` instead of in ``FAULT``. Collector read errors and the other sources are not
affected.

The outcome depends only on the cycle in which the event arrives and on the sub-core that reports it, and a
scrub read is reported three cycles after the read (Register file, Scrubber). The table gives the outcome
for a scrub double-bit error in a row of the region of one sub-core against every cycle of the enable,
where w is the cycle of the last clear write in that sub-core's register file.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
     - Outcome of a scrub event arriving in this cycle
   * - up to e
     - partition DISABLED, e is the access phase of ``CMD.enable``
     - unowned
   * - e + 1
     - state RUNNING, clear-pending flag high
     - unowned
   * - s
     - the first write of the clear reaches the register file
     - unowned
   * - w
     - the last write of the clear reaches the register file
     - unowned
   * - w + 1
     - ``region_zeroed_i[s][p]`` high
     - unowned
   * - w + 2 and later
     - clear-pending flag low
     - against the partition, fatal

An event that arrives in cycle w + 2 or later comes from a read made in cycle w - 1 or later. The clear
wrote every row of the region by cycle w. A row written in the three cycles from its read on is reported
unowned by the register file itself, and a row written earlier was read after its clear. An event counted
against the partition is therefore an error in the zeroed row, which is a new fault.

Assertions check that the clear-pending flag of each sub-core is high whenever the partition is RUNNING or
DRAINING and that sub-core's ``region_zeroed_i[s][p]`` is low, and that a maintenance event of a partition
that is DISABLED or clear-pending in the reporting sub-core sets ``UNOWNED[1]`` and no fatal flag of that
partition.

Other state
-----------

``WINDOW`` is a free-running 10-bit counter of the safety manager. It starts at 0 when reset ends, as the
schedulers' window counters do, so they agree. ``STATUS.init_done``, ``ISSUED``, ``RECLAIMED`` and
``TAGS`` read registered copies of their input ports, so a read shows the value of the cycle before the
access phase and no input reaches ``prdata_o`` in the same cycle. ``STATUS.subcore1`` is a constant of the
parameter.

Checks
------

The module carries assertions on the budget sum, region order and range, a legal state encoding, halting
on a fatal event and on no other, fault flags set one cycle after their event, the status and interrupt
outputs matching the registers, and no update by an unprivileged write. For the sub-cores they check that
an injection pulse follows its write in the named sub-core only, that at most one sub-core gets a pulse,
that the recorded sub-core is that of a fatal event of the partition and is sub-core 1 only when sub-core
0 had none, that ``fault_subcore`` is 0 whenever no class is recorded, and that sub-core 1's memory source
stays idle.

``make test-safety`` runs ``dv/unit/safety/tb_ksc_safety.sv`` twice, with ``SubCores`` = 1 and 2, and
fails if either run fails. Each run reads every reset value, checks
unmapped, read-only and unprivileged accesses, byte strobes, every refusal rule on both sides of its limit,
every state transition and refused command, fatal and report-only fault reporting with the interrupt
latency, the watchdog and unowned flags, events of all partitions in one cycle (the four divergence mask
lanes together, every source together, and 24 random sets of sources and partitions), each of which must
reach its partition's ``FAULT`` flags, class, state and ``irq_o`` in the next cycle, scrub and verify
events of a DISABLED or clear-pending partition reported unowned in every cycle from before the enable's
access phase until the region clear is done or a kill during it has ended, the corrected-error counter and
both injection pulses. Two ``INJECT_RF`` writes in back-to-back transfers, with either or both verified,
must give two pulses on ``rf_inject_o`` two cycles apart, each with its own fields. A busy flag that is
high only in the setup phase of the second write refuses it, and one that rises only in its access phase
does not.

The sub-core checks run at both settings, with expected values that the testbench derives from the register
rules and the parameter:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - What is expected
   * - Registers of sub-core 1
     - ``STATUS.subcore1``, ``init_done`` only when every sub-core is done, ``SLOT_OWNER2`` and
       ``SLOT_OWNER3`` reset values, writes, byte strobes and the owner rule, ``core_cfg_o[1]`` for every
       slot and ``core_cfg_o[0]`` untouched, ``ISSUED`` and ``RECLAIMED`` [26:16]. With one sub-core the two
       owner registers are unmapped and the upper halves read 0
   * - Injection routing
     - for every target sub-core and every busy sub-core, a pulse in the target only with its fields, and a
       refusal only when the target is busy. With one sub-core a set ``subcore`` bit is refused, and an
       unstrobed byte holding it is not
   * - Events of both sub-cores in one cycle
     - all partitions with mask lanes of sub-core 1 alone, lanes split between the sub-cores, sub-core 1 on
       lower source indices than sub-core 0, every source of both and 16 random sets (two sub-cores only).
       Each partition's flags, class, ``fault_subcore``, state and ``irq_o`` in the next cycle, and
       ``STATE`` and ``UNOWNED`` as read
   * - First fault
     - class and ``fault_subcore`` held across a later event of the other sub-core and a partial clear, both
       0 after the last fatal flag is cleared
   * - Region clear per sub-core
     - scrub and verify events of each sub-core at every cycle from e - 1 to e + 10, with the two
       sub-cores' ``region_zeroed_i`` rising at e + 2 and e + 7 in either order. Unowned until two cycles
       after the reporting sub-core's ``region_zeroed_i`` rises, and events of both sub-cores in one cycle
       with only one of them clearing
   * - Counters
     - corrections of both sub-cores in one cycle counted twice, those of the cycle of a clearing write
       lost, saturation from 0xFFFE by two at once (two sub-cores only), watchdogs of either sub-core


Not built
---------

Nothing of the register map is left out. The coverage build of ``make coverage`` runs the testbench at its
default of one sub-core only. A fatal event for a DISABLED partition from a source other than
the register file's scrub and verify reads records its flag and class and leaves the partition DISABLED,
and ``CMD.enable`` is not refused while fatal flags are set.
