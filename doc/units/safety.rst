Safety manager
==============

The safety manager (``ksc_safety``) is the APB4 slave of the core. It holds the register map, runs the
state machine of each partition, collects fault events into per-partition flags and drives
``fault_status_o`` and ``irq_o``. Every configuration output is a register, so the rest of the core sees a
new value in the cycle after the APB access phase that wrote it. The registers, their refusal rules and the
state machine are specified in the interface document, section Registers. The file list is
``rtl/safety/safety.f``.

APB access
----------

The slave never inserts wait states, and it splits the work of a transfer over its two phases. In the
setup phase (``psel_i`` high, ``penable_i`` low) the address is decoded, and for a write the strobed bytes
are merged with the current register value into a candidate value. The refusal checks that depend only on
configuration registers are made then and registered: the budget, collector-minimum and tag-quota sums,
the region order, range and overlap checks, the injection bit range and ``pprot_i[0]``. A write to
``INJECT_RF`` also registers ``inject_busy_i`` of the register file, so that flag never reaches
``pslverr_o`` in the cycle it changes. The slave also registers the address, ``pwrite_i``, the
candidate, the command bits and the set of partitions that a slot-owner write moves slots between.

In the access phase ``pslverr_o`` is an AND-OR of these registers with the partition states of that
cycle. The rules that name a state (command legality, DISABLED for the collector minimum, tag quota and
region, DISABLED for both partitions of an owner change) are applied there. ``prdata_o`` is selected from
the held address over the register values of the access phase. An accepted write updates its register at
the end of the access phase.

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
it). A state change caused by ``part_resident_i`` or ``part_busy_i`` falling in cycle t is seen in cycle
t + 1 as well.

Fault sources
-------------

``fault_evt_i`` has ``NumFaultSrc`` = 7 + ``NumParts`` entries, indexed by the ``FaultSrc`` constants of
``ksc_pkg``. All entries are taken in every cycle, and each valid event sets the flags of the partition it
names, so events of every partition and every source in one cycle all reach ``FAULT``, ``fault_status_o``
and ``irq_o`` in the next cycle. No source waits for another.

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
it. The safety manager therefore keeps a clear-pending flag per partition, which is set in the cycle in
which the state becomes RUNNING. It falls in the cycle after ``region_zeroed_i[p]`` is seen high, or after
the partition reaches DISABLED or HALTED, which a kill or halt during the clear leads to.

A double-bit event of a register-file maintenance read, on ``fault_evt_i[FaultSrcRfScrub]`` or
``fault_evt_i[FaultSrcRfVerify]``, is treated as unowned when its partition is DISABLED or its
clear-pending flag is high in the cycle the event arrives. It sets ``UNOWNED[1]`` and nothing else, so
the partition records no fatal flag and the event moves no state. Both flags are read from registers in
that cycle. A scrub find in such a region is thus reported, because it may point to a hard fault of the
RAM, and a verified injection into the region is reported within its limit in ``UNOWNED`` instead of in
``FAULT``. Collector read errors and the other sources are not affected.

The outcome depends only on the cycle in which the event arrives, and a scrub read is reported three
cycles after the read (Register file, Scrubber). The table gives the outcome for a scrub
double-bit error in a row of the region against every cycle of the enable.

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
     - ``region_zeroed_i[p]`` high
     - unowned
   * - w + 2 and later
     - clear-pending flag low
     - against the partition, fatal

An event that arrives in cycle w + 2 or later comes from a read made in cycle w - 1 or later. The clear
wrote every row of the region by cycle w. A row written in the three cycles from its read on is reported
unowned by the register file itself, and a row written earlier was read after its clear. An event counted
against the partition is therefore an error in the zeroed row, which is a new fault.

Assertions check that the clear-pending flag is high whenever the partition is RUNNING or DRAINING and
``region_zeroed_i[p]`` is low, and that a maintenance event of a partition that is DISABLED or
clear-pending sets ``UNOWNED[1]`` and no fatal flag of that partition.

Other state
-----------

``WINDOW`` is a free-running 10-bit counter of the safety manager. It starts at 0 when reset ends, as the
scheduler's window counter does, so the two agree. ``STATUS.init_done``, ``ISSUED``, ``RECLAIMED`` and
``TAGS`` read registered copies of their input ports, so a read shows the value of the cycle before the
access phase and no input reaches ``prdata_o`` in the same cycle.

Checks
------

The module carries assertions on the budget sum, region order and range, a legal state encoding, halting on
a fatal event, fault flags set one cycle after their event, the status and interrupt outputs matching the
registers, and no update by an unprivileged write.

``make test-safety`` runs ``dv/unit/safety/tb_ksc_safety.sv``, which reads every reset value, checks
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

Not built
---------

Nothing of the register map is left out. A fatal event for a DISABLED partition from a source other than
the register file's scrub and verify reads records its flag and class and leaves the partition DISABLED,
and ``CMD.enable`` is not refused while fatal flags are set.
