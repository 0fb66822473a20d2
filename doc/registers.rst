The configuration port is an AMBA APB4 slave with 32-bit data and a 12-bit byte address. Accesses are
word aligned and ``paddr[1:0]`` is ignored. Out of reset ``pready_o`` is always high, so every transfer
completes in its access phase, and ``prdata_o`` and ``pslverr_o`` are valid in that phase. The address,
``pwrite``, ``pwdata``, ``pstrb`` and ``pprot`` must be valid from the setup phase on, as APB4 requires,
because the slave decodes and checks them there. The port runs on
the core clock. While the core is in reset ``pready_o`` is low, so an access waits until reset ends. APB
accesses complete while the register init sweep runs, because the sweep holds off only launches and
register-file injections.

The C header ``include/ksc_regs.h`` gives every offset, field mask and field shift below.

Access rules
~~~~~~~~~~~~

A write updates only the bytes whose ``pstrb`` bit is set, and a byte with strobe 0 keeps its old value.
The refusal checks of a write are made on the value that the register would hold after the strobed bytes
are merged. A write to a command register (``CMD``, ``INJECT_RF``, ``INJECT_MASK``) acts only on the
strobed bytes, and unstrobed bytes read as zero. Reads are allowed at any privilege.

``pslverr_o`` is raised, together with ``pready_o``, in these cases:

.. list-table::
   :header-rows: 1

   * - Access
     - Condition
   * - read or write
     - the address is not listed in the tables below
   * - write
     - ``pprot[0]`` is 0 (unprivileged)
   * - write
     - the register is read-only (RO)
   * - write
     - the write is refused by a rule of the register (see Refusal rules)

A write with ``pslverr_o`` high changes nothing. Reads of the write-only registers return 0 without an
error. Bits outside the listed fields read as 0 and are ignored on write.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B53_4301
     - [31:0] identification ("KSC", version 1)
   * - 0x004
     - ``STATUS``
     - RO
     - 0, [1] as below
     - [0] ``init_done``: the register init sweep of every sub-core has finished, [1] ``subcore1``: 1
       when the core has two sub-cores
   * - 0x008
     - ``SCRUB_INTERVAL``
     - RW
     - 256
     - [15:0] cycles between scrub reads of one row per bank, 0 stops the scrubber
   * - 0x00C
     - ``SLOT_OWNER0``
     - RW
     - 0x5555_0000
     - owner partition of slots 0 to 15, slot s in [2s+1:2s]
   * - 0x010
     - ``SLOT_OWNER1``
     - RW
     - 0xFFFF_AAAA
     - owner partition of slots 16 to 31, slot s in [2(s-16)+1:2(s-16)]
   * - 0x014
     - ``INJECT_RF``
     - WO
     - \-
     - register-file error injection, see below
   * - 0x018
     - ``INJECT_MASK``
     - WO
     - \-
     - mask-parity injection, see below
   * - 0x01C
     - ``UNOWNED``
     - RW1C
     - 0
     - [0] unowned memory response seen, [1] unowned double-bit ECC error (see Faults and interrupts)
   * - 0x020
     - ``WINDOW``
     - RO
     - 0
     - [9:0] current cycle within the 1,024-cycle window
   * - 0x024
     - ``SLOT_OWNER2``
     - RW
     - 0x5555_0000
     - owner partition of slots 0 to 15 of sub-core 1, as ``SLOT_OWNER0``. Unmapped with one sub-core
   * - 0x028
     - ``SLOT_OWNER3``
     - RW
     - 0xFFFF_AAAA
     - owner partition of slots 16 to 31 of sub-core 1, as ``SLOT_OWNER1``. Unmapped with one sub-core

With the reset owners, slots 0 to 7 of each sub-core belong to partition 0, 8 to 15 to partition 1, 16 to
23 to partition 2 and 24 to 31 to partition 3. ``WINDOW`` counts core cycles from the end of reset, modulo 1,024, and so
matches the scheduler's window counter.

Partition registers
~~~~~~~~~~~~~~~~~~~

Partition p (0 to 3) has its registers at 0x100 + 0x40 x p plus the offset below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0
     - [1:0] ``level`` (priority, 3 highest), [4] ``slack_en``, [8] ``irq_en``
   * - 0x04
     - ``CMD``
     - WO
     - \-
     - [0] ``enable``, [1] ``drain``, [2] ``kill``
   * - 0x08
     - ``STATE``
     - RO
     - 0
     - [2:0] ``state``, [3] ``halted``, [6:4] ``fault_class`` of the first fatal fault, [7]
       ``fault_subcore``: the sub-core in which it was found
   * - 0x0C
     - ``FAULT``
     - RW1C
     - 0
     - sticky flags: [0] ``ecc_double``, [1] ``mask_parity``, [2] ``pred_parity``, [3] ``subset``,
       [4] ``region``, [8] ``starve`` watchdog, [9] ``progress`` watchdog
   * - 0x10
     - ``BUDGET``
     - RW
     - 256
     - [10:0] the most issues of the partition in each 1,024-cycle window, beyond which it issues only by
       slack reclaim. A budget reserves no issues. In-budget partitions share the issue slot by rank
   * - 0x14
     - ``CU_MIN``
     - RW
     - 2
     - [3:0] collector units reserved for the partition while it is in budget and has work
       (Architecture, Partition rank and isolation)
   * - 0x18
     - ``TAG_QUOTA``
     - RW
     - 16
     - [6:0] outstanding memory tags the partition may hold
   * - 0x1C
     - ``REGION``
     - RW
     - base 16p, limit 16p + 16
     - [6:0] ``base`` block, [22:16] ``limit`` block (exclusive), in blocks of eight warp registers
   * - 0x20
     - ``WD_STARVE``
     - RW
     - 0
     - [15:0] starvation watchdog limit in cycles, 0 is off
   * - 0x24
     - ``WD_PROGRESS``
     - RW
     - 0
     - [15:0] progress watchdog limit in cycles, 0 is off. Each sub-core's scheduler counts from its own
       last retire of the partition
   * - 0x28
     - ``ECC_CORRECTED``
     - RW1C-count
     - 0
     - [15:0] single-bit errors corrected in rows of the partition in every register file, saturating at
       0xFFFF. Corrections of both sub-cores in one cycle add 2
   * - 0x2C
     - ``ISSUED``
     - RO
     - 0
     - [10:0] issues of the partition in the last complete window in sub-core 0, [26:16] in sub-core 1 (0
       with one sub-core)
   * - 0x30
     - ``RECLAIMED``
     - RO
     - 0
     - [10:0] issues of the last complete window made by slack reclaim in sub-core 0, [26:16] in sub-core 1
       (0 with one sub-core)
   * - 0x34
     - ``TAGS``
     - RO
     - 0
     - [6:0] memory tags held now

Offsets 0x38 to 0x3F of each partition, 0x02C to 0x0FF (0x024 to 0x0FF with one sub-core) and 0x200 to
0xFFF are unmapped. A watchdog of either sub-core's scheduler sets the partition's ``FAULT.starve`` or
``FAULT.progress`` flag.

``level``, ``budget`` and ``slack_en`` take effect at the next window boundary, where the scheduler latches
them. ``ECC_CORRECTED`` is cleared by any accepted write, whatever the data and strobes. A correction that
is counted in the same cycle as that write is lost.

Refusal rules
~~~~~~~~~~~~~

Sums are taken over the four partitions with the candidate value in place of the addressed partition's
current value.

.. list-table::
   :header-rows: 1

   * - Register
     - The write is refused when
   * - ``SLOT_OWNER0`` to ``SLOT_OWNER3``
     - for some slot whose owner changes, the old or the new owner partition is not DISABLED
   * - ``INJECT_RF``
     - ``bit0`` is above 38, or ``two_bits`` is set and ``bit1`` is above 38, or the register file is still
       busy with earlier injections and cannot take another one (the register file of the sub-core that
       ``subcore`` names). Software retries a write refused for this
       reason. An accepted injection is never dropped. With one sub-core, also when ``subcore`` is 1
   * - ``INJECT_MASK``
     - with one sub-core, ``subcore`` is 1
   * - ``CMD``
     - more than one command bit is set, or the command is not allowed in the current state (see the state
       table). A write with no command bit set is accepted and does nothing.
   * - ``BUDGET``
     - the sum of budgets would exceed 1,024
   * - ``CU_MIN``
     - the partition is not DISABLED, or the sum of minimums would exceed 8
   * - ``TAG_QUOTA``
     - the partition is not DISABLED, or the sum of quotas would exceed 64
   * - ``REGION``
     - the partition is not DISABLED, ``base`` > ``limit``, ``limit`` > 64, or the new region is not empty
       and overlaps the non-empty region of another partition

Two regions [b1, l1) and [b2, l2) overlap when b1 < l2 and b2 < l1. An empty region (``base`` equal to
``limit``) overlaps nothing, and its partition can launch no warp.

Injection
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - ``INJECT_RF``
     - [1:0]
     - ``bank``
   * -
     - [8:2]
     - ``row``
   * -
     - [13:9]
     - ``word`` (lane)
   * -
     - [19:14]
     - ``bit0``, 0 to 31 a data bit, 32 to 38 a check bit
   * -
     - [25:20]
     - ``bit1``
   * -
     - [26]
     - ``two_bits``: flip ``bit1`` too
   * -
     - [27]
     - ``verify``: read the row again at once so the error is reported
   * -
     - [28]
     - ``subcore``: the sub-core whose register file is injected
   * - ``INJECT_MASK``
     - [4:0]
     - ``slot``
   * -
     - [5]
     - ``stack``: 0 flips the parity bit of the warp's active mask, 1 that of a stack entry
   * -
     - [9:6]
     - ``entry``: stack entry index
   * -
     - [10]
     - ``subcore``: the sub-core of the slot

An accepted write to either register gives a one-cycle pulse on ``rf_inject_o`` or ``mask_inject_o`` in
the cycle after the access phase. Both kinds of injection are read back at once, ahead of ordinary
traffic, so the error is reported without waiting for an instruction to meet it.

.. list-table::
   :header-rows: 1

   * - Injection
     - Reported in ``FAULT`` or ``UNOWNED`` and on ``irq_o``, counted from the access phase *a* of the write
   * - ``INJECT_RF`` with ``verify``, two flipped bits
     - by *a* + 14 (*a* + 10 when no earlier injection is in progress), ``ecc_double``
   * - ``INJECT_RF`` with ``verify``, one flipped bit
     - ``ECC_CORRECTED`` counts it by *a* + 14 (the row is not corrected)
   * - ``INJECT_MASK``, ``stack`` = 0
     - by *a* + 4, ``mask_parity``
   * - ``INJECT_MASK``, ``stack`` = 1, ``entry`` below the warp's stack depth
     - by *a* + 5, ``mask_parity``, and the entry traps at its pop

The limit for all of them is 16 cycles. An ``INJECT_RF`` write accepted before ``STATUS.init_done`` waits
for the end of the init sweep, and its times count from the first cycle in which ``STATUS.init_done`` is
set. A mask-parity report can wait only for mask reports of its own
partition, never for those of another partition or for an execution fault (see Fault reports). An
injection that flips two bits of an ``INJECT_RF`` row, or one bit of a stack entry, is reported once more
when an instruction reads the entry. An ``INJECT_MASK`` write
to a slot that has not been launched since reset, or with ``stack`` = 1 to an entry at or above the warp's
stack depth, is reported nowhere, because no instruction can read that entry before a push rewrites it.
An ``INJECT_MASK`` write with ``stack`` = 0 to a slot launched since reset is reported to the partition of
the warp last launched there, also after that warp has completed.
Without ``verify`` an ``INJECT_RF`` error is reported only when a collector or scrub read finds it.

Partition states
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - DISABLED
     - nothing of the partition is resident. Region, minimum, quota and slot owners can be changed.
   * - 1
     - RUNNING
     - launches are taken and warps issue
   * - 2
     - DRAINING
     - the partition finishes its launched CTAs and then disables itself
   * - 3
     - KILLING
     - issue has stopped and every warp and queued launch completes KILLED
   * - 4
     - HALTING
     - as KILLING after a fatal fault. Warps complete FAULTED and queued launches KILLED.
   * - 5
     - HALTED
     - the partition waits for software to clear its fatal flags

.. list-table::
   :header-rows: 1

   * - From
     - Event
     - To
   * - DISABLED
     - ``CMD.enable``
     - RUNNING
   * - RUNNING
     - ``CMD.drain``
     - DRAINING
   * - RUNNING, DRAINING
     - ``CMD.kill``
     - KILLING
   * - RUNNING, DRAINING, KILLING
     - fatal fault event of the partition
     - HALTING
   * - DRAINING
     - ``part_resident`` low
     - DISABLED
   * - KILLING
     - ``part_resident`` and ``part_busy`` low
     - DISABLED
   * - HALTING
     - ``part_resident`` and ``part_busy`` low
     - HALTED
   * - HALTED
     - ``FAULT[4:0]`` all clear
     - DISABLED

A command in any other state is refused. A fatal fault event in the same cycle as an accepted
``CMD.drain`` or ``CMD.kill`` wins, and the partition goes to HALTING. A partition is resident while it has a
resident warp, a queued launch, a completion that has not been accepted, or a register clear in progress,
in either sub-core or in the launch distributor. It is busy while a fetch tag, collector unit, pipe entry,
memory queue place or memory tag of it remains in either sub-core or in the memory pipe.

When a partition enters RUNNING from DISABLED, the core first writes zero to every row of its region
(rows 2 x ``base`` to 2 x ``limit`` - 1 in all four banks), and ``launch_ready_o[p]`` rises only when the
last of these writes has been made. A latent double-bit error left in an unused row of the region by an
earlier fault therefore cannot halt the partition again after recovery. A bank takes one clear row every
other cycle, so with no write-port contention the clear of a 16-block region (32 rows of each bank) takes
about 65 cycles. ``make test-top-latent_enable`` saw the last clear write 66 cycles and ``launch_ready_o``
69 cycles after the access phase of the enable.

A partition owns the rows of its region only while it runs. A double-bit error that the scrubber, or the
verify read of an ``INJECT_RF`` write, finds in the region of a DISABLED partition, or of a RUNNING one
whose clear is not yet done, is reported in ``UNOWNED[1]`` and never sets a flag of that partition. So a
latent error that the clear removes cannot halt the partition, and a verified injection into the region
during the clear is reported but does not halt it. The rule holds for the whole path of a scrub read,
including reads made before the enable and reported during the clear.

While a partition is DRAINING and still holds a warp or a launch, ``launch_ready_o[p]`` stays high
whenever its launch queue has room. A draining partition that holds nothing closes the port, because each
of its launches would be REJECTED. With one sub-core, a launch whose CTA index already has a launched or
completed warp in the partition is launched as usual, so a CTA that was partly launched when the drain began
can finish and pass its barriers. With two sub-cores, a launch is launched as usual only while its CTA is in
progress in the distributor and its sub-core still holds a warp or launch of the partition (Interface,
Launch distribution). Every other launch is completed REJECTED. The partition becomes DISABLED once nothing
of it is resident.

Faults and interrupts
~~~~~~~~~~~~~~~~~~~~~

A fatal fault event is an event on ``fault_evt_i`` with ``unowned`` = 0 and a class other than NONE, except
a scrub or verify event of the register file for a partition that is DISABLED or still clearing its region
in the register file of the sub-core that reports the event, which counts as unowned. It sets the ``FAULT`` flag of its class (``fault_class`` - 1) for its partition,
records the class in ``STATE.fault_class`` if none is recorded yet, and moves the partition to HALTING as
in the state table.
Of several fatal events for one partition in one cycle, the one on the lowest source index gives the
recorded class, sub-core 0's sources before sub-core 1's, and ``STATE.fault_subcore`` records the sub-core
of that event. The register file of each sub-core counts the rows of its own four banks, and the region
clear after an enable runs in both register files. A fatal event for a DISABLED, HALTING or HALTED partition sets its flag and leaves the state
unchanged. ``STATE.fault_class`` and ``STATE.fault_subcore`` return to 0 when all fatal flags are clear.

Watchdog pulses set ``FAULT.starve`` or ``FAULT.progress`` and change no state. An unowned event sets
``UNOWNED[0]`` when it comes from the memory pipe and ``UNOWNED[1]`` otherwise. ``UNOWNED[1]`` is thus set
by a double-bit error of a scrub or verify read in a row of no region, in the region of a DISABLED or
still-clearing partition, or in a row that a write of every lane replaced right after its scrub read. A
flag that is set by an event and cleared by a write in the same cycle stays set.

``irq_o[p]`` is ``CTRL.irq_en`` AND any ``FAULT`` flag of partition p. ``irq_o`` and ``fault_status_o``
are registered. An event in cycle t is visible in ``FAULT``, ``STATE``, ``fault_status_o`` and ``irq_o`` in
cycle t + 1, within the limit of 16 cycles (measured by ``make test-safety``).
