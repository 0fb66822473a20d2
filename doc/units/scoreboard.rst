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

``hazard_free_o[w]`` leaves a register. In each cycle the scoreboard takes the head that warp *w* will show
in the next cycle, ``head_after_pop_i[w]`` when ``issue_i`` pops *w* and ``head_next_i[w]`` otherwise (both
given by fetch), checks it against the next pending bits and registers the result. The scheduler therefore
sees in cycle *t* the check of the head of cycle *t* against the pending bits of cycle *t*, exactly as when
the check was made from ``head_o`` in the same cycle. The output is low when any bit named in the table is
pending for warp *w*.

.. list-table::
   :header-rows: 1

   * - Condition in the head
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
issued warp itself before that. A dependent instruction behind the issued one is therefore checked against
the new destination from *t* + 1, as before. After reset every output is high, because no bit is pending.

Timing
------

Every path through the scoreboard starts at a register of a neighbouring unit (the issue packet, the
releases, the launch and the next head of fetch) and ends in the scoreboard's own registers, and the output
leaves a register. The figures of the unit synthesized alone (``make synth-unit UNIT=ksc_scoreboard``) are
given in Implementation, Results.

Assertions
----------

The scoreboard asserts that an issue never sets a bit that is already pending (the scheduler must hold
back a write after write), that every release finds its bit pending, that two ports never release the same
bit in one cycle, and that no issue meets a launch of the same slot.

Tests
-----

``make test-scoreboard`` runs ``dv/unit/scoreboard/tb_ksc_scoreboard.sv``. Directed steps check a pending
register against a reader and a writer of it and against another warp, a pending predicate against the
guard and ``pb``, a release on port 2 and a launch that clears a warp. The first steps show the dependent
head through ``head_after_pop_i`` in the cycle of the issue, so the check must see the new destination in
the next cycle. A random phase of 4,000 cycles then issues destinations that are not pending, releases up
to three distinct pending bits per cycle and launches now and then, with new random values of both next
heads for all 32 warps every cycle. It keeps the head that each warp shows, compares all 32 hazard outputs
in every cycle with a reference model of the pending bits and fails unless every kind of hazard in the
table was hit. The target runs once from reset values and once from a random initial state.
