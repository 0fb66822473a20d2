Sub-core wrapper
================

The sub-core wrapper (``ksc_subcore``, ``rtl/core/ksc_subcore.sv``) holds every unit that issues and
executes, wired to each other as one core was before it had sub-cores. ``ksc_core`` places one wrapper per
sub-core (``SubCores`` of 1 or 2) around the shared units: the memory pipe, the safety manager and, with two
sub-cores, the launch distributor and the completion merge. The wrapper adds no logic beyond its reset
stages and its wiring, so each unit behaves in a sub-core exactly as its own chapter describes.

.. list-table::
   :header-rows: 1

   * - Instance
     - Unit
   * - ``u_slot_manager``
     - slot manager (``ksc_slot_manager``)
   * - ``u_fetch``
     - fetch and decode (``ksc_fetch``)
   * - ``u_scoreboard``, ``u_scheduler``
     - scoreboard and partitioned scheduler
   * - ``u_regfile``
     - register file, 64 KB
   * - ``u_collector``
     - operand collector
   * - ``u_divergence``
     - divergence unit
   * - ``u_int_pipe``, ``u_fma_pipe``
     - INT32 and FMA pipes
   * - ``u_writeback``
     - writeback arbiter

Ports
-----

The launch and completion ports have the timing of the slot manager's, and the I-cache port that of the
fetch unit. With one sub-core, ``ksc_core`` connects them to its own ports. With two, the launch port is
driven by the distributor and the completion port is read by the merge, which sets ``done_o.subcore``.
The ports toward the shared units are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Signal
     - Dir
     - Description
   * - ``part_cfg_i``, ``part_flush_i``
     - in
     - partition configuration and flush from the safety manager, the same in every sub-core
   * - ``core_cfg_i``, ``rf_inject_i``, ``mask_inject_i``
     - in
     - slot owners, scrub interval and injections of this sub-core. An injection is valid only in the
       sub-core it is aimed at
   * - ``rf_init_done_o``, ``rf_inject_busy_o``, ``region_zeroed_o``
     - out
     - register-file and region-clear status
   * - ``part_resident_o``
     - out
     - per partition, a slot, queued launch or launch-ready bit of the partition in this sub-core
   * - ``part_busy_o``
     - out
     - per partition, work in fetch, the collector or writeback. The memory pipe reports its own
   * - ``fault_evt_o``
     - out
     - fault events of the register file, collector and divergence unit. ``FaultSrcMem`` is 0 here,
       because the memory pipe reports its unowned responses itself
   * - ``ecc_corrected_o``, ``starve_wd_o``, ``progress_wd_o``, ``issued_o``, ``reclaimed_o``
     - out
     - counter events and window counts for the safety manager
   * - ``free_slots_o``
     - out
     - per partition, free owned slots less queued launches, for the distributor (Slot manager)
   * - ``rank_o``, ``issue_o``, ``slot_info_o``, ``mem_in_o``
     - out
     - issue, rank, warp identity and memory instructions toward the memory pipe
   * - ``trk_avail_i``, ``store_pending_i``, ``mem_credit_i``
     - in
     - tracker room, pending stores and queue credits from the memory pipe
   * - ``ld_wr_i``, ``ld_lend_i``, ``ld_wr_free_o``, ``ld_wr_reclaim_free_o``
     - both
     - load data toward this sub-core's banks, through the writeback arbiter, with the return of an
       ordinary and of a reclaim load place per bank
   * - ``mem_sb_clr_i``, ``mem_retire_i``
     - in
     - scoreboard release and retire lane of the memory pipe, which join the sub-core's own as
       ``SbClrMem`` and ``RetireMem``
   * - ``slot_rst_no``, ``fetch_rst_no``
     - out
     - reset of the slot manager and of fetch, active low

``ksc_core`` combines what is shared. It ORs ``part_resident_o`` of every sub-core with the distributor's,
and ``part_busy_o`` of every sub-core with the memory pipe's, for the safety manager. It places the memory
pipe's unowned-response event on sub-core 0's ``FaultSrcMem`` input of the safety manager.

Reset
-----

``rst_ni`` is the core's asynchronous reset and ``rst_release_i`` is the release from the core's reset
synchronizer. The wrapper makes one ``ksc_reset_stage`` per unit from the two, ten in all, so each reset
net stays within its unit. The shared units have stages of their own in ``ksc_core``, and every stage
releases on the same edge, the third after ``rst_ni`` rises.

While a unit is in reset, ``ksc_core`` holds the ports behind it idle. It ANDs ``slot_rst_no`` into the
sub-core's ``launch_ready_o`` and ``done_valid_o``, and ``fetch_rst_no`` into ``icache_req_valid_o`` and
``icache_rsp_ready_o``, before they reach the distributor, the merge or the core's ports. If you add a
unit to the sub-core, give it a stage of its own, and gate any port it drives in the same way.
