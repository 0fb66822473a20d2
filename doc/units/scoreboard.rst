Scoreboard
==========

The scoreboard (``ksc_scoreboard``) keeps one pending bit for each of the 64 registers and 4 predicates of
every warp slot, 2,176 flops in all, and tells the scheduler for each warp whether the instruction at the
head of its buffer may issue. It is listed in ``rtl/fetch/fetch.f``.

Pending bits
------------

A bit is set by the issue of the instruction that writes it and cleared when that result has been written.
All changes take effect at the clock edge that ends the cycle of the event, so they are visible in the
next cycle.

.. list-table::
   :header-rows: 1

   * - Event in cycle *t*
     - Change from *t* + 1
   * - ``issue_i.valid`` with ``inst.wr_kind`` = ``WR_REG``
     - register ``inst.rd`` of ``issue_i.slot`` pending
   * - ``issue_i.valid`` with ``inst.wr_kind`` = ``WR_PRED``
     - predicate ``inst.rd[1:0]`` of ``issue_i.slot`` pending
   * - ``clr_i[k].valid`` with ``kind`` = ``WR_REG`` (any of the three ports)
     - register ``idx`` of ``clr_i[k].slot`` free
   * - ``clr_i[k].valid`` with ``kind`` = ``WR_PRED``
     - predicate ``idx[1:0]`` of ``clr_i[k].slot`` free
   * - ``warp_init_i.valid``
     - every bit of ``warp_init_i.slot`` free

Within one cycle the releases are applied first, then the issue, then the launch. A release of the same bit
that an issue sets in the same cycle cannot happen, because the scheduler never issues an instruction whose
destination is pending. A release with ``kind`` = ``WR_NONE`` changes nothing.

Hazard check
------------

``hazard_free_o[w]`` is combinational from the pending flops and ``head_i[w]``, which fetch registers. It is
low when any bit named in the table is pending for warp *w*. The path from the head registers of fetch through
this check into the scheduler crosses two unit boundaries, against the rule of ``doc/architecture.rst`` (Unit
boundaries). Synthesized alone (``make synth-unit UNIT=ksc_scoreboard``), it misses the 450 ps that a unit's
path from input to output gets in the layout estimate by 8 ps.

.. list-table::
   :header-rows: 1

   * - Condition in ``head_i[w]``
     - Bit checked
   * - ``reads_a``, ``reads_b``, ``reads_c``
     - register ``ra``, ``rb``, ``rc``
   * - ``guard_en``
     - predicate ``guard_pred``
   * - ``reads_pa``, ``reads_pb``
     - predicate ``pa``, ``pb``
   * - ``wr_kind`` = ``WR_REG``
     - register ``rd``
   * - ``wr_kind`` = ``WR_PRED``
     - predicate ``rd[1:0]``

The value is meaningless while ``head_valid`` of the warp is low. An issue in cycle *t* changes both the
pending bits and the head in *t* + 1, so the scheduler sees a consistent pair from then on and masks the
issued warp itself before that.

Timing
------

Synthesized alone at the slow corner with the core's constraints (``make -f Makefile -f syn/syn.mk
synth-unit UNIT=ksc_scoreboard``), the scoreboard meets 2.5 ns with 83 ps of setup slack in
2,648 um\ :sup:`2`. The tightest path runs from ``head_i`` to ``hazard_free_o``, which the constraints
time as a path from port to port with 40% of the period outside the unit at each end. In the core both ends
are registered in the neighbouring units, and the scheduler adds its stage-1 logic after
``hazard_free_o``.

Assertions
----------

The scoreboard asserts that an issue never sets a bit that is already pending (the scheduler must hold
back a write after write), that every release finds its bit pending, that two ports never release the same
bit in one cycle, and that no issue meets a launch of the same slot.

Tests
-----

``make test-scoreboard`` runs ``dv/unit/scoreboard/tb_ksc_scoreboard.sv``. Directed steps check a pending
register against a reader and a writer of it and against another warp, a pending predicate against the
guard and ``pb``, a release on port 2 and a launch that clears a warp. A random phase of 4,000 cycles then
issues destinations that are not pending, releases up to three distinct pending bits per cycle and
launches now and then, with new random heads for all 32 warps every cycle. It compares all 32 hazard
outputs in every cycle with a reference model of the pending bits and fails unless every kind of hazard
in the table was hit. The target runs once from reset values and once from a random initial state.
