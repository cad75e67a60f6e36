Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked concrete
cases through it. A second set of cases came later from a reading of the plan and the requirements.
Each row gives the failing case, its severity, the fix now in the design or the reason for none, and
the test or run that covers it. A row whose test does not exist yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - Close times counted from an entry's start and saturated at 65.5 us refuse a class for most
       of a 450 us entry, or, read as "far", let a 1,518-byte frame start 0.5 us before the close.
       CQF with a 125 us cycle fails the same way.
     - high
     - Close times are stored from the entry's end (0 when the gate closes there), and the time
       left is the time to the next entry start plus the stored value, saturated.
     - Gate engine unit testbench (entries of 100 us to 1 ms, time left checked every cycle). Not
       written yet: top-level test with entries of 100 us to 1 ms at 1 and 10 Gb/s.
   * - R2
     - Popping and charging at commit lose or misplace a frame when the rate drops inside the
       lead, ``tx_ready_i`` is low at the start, or the time steps.
     - high
     - Reservation without pop. The pop happens when the first word is transferred, and a slipped
       start, a rate change or a step cancels the reservation with the frame left at its head.
     - ``rate_change`` and ``random_traffic`` (``tx_ready_i`` low between fragments) at the top
       level. The transmit path unit testbench cancels on ``tx_ready_i`` low, a rate change and a
       step inside the lead, at 1 and 10 Gb/s. The gate engine unit testbench steps backward and
       forward in mid-cycle and into long entries. A top-level step inside the lead is not written
       yet.
   * - R3
     - The background copy-back overwrites admin entries that software writes after the completion
       interrupt, so the next change installs a list software never wrote.
     - high
     - Admin writes and ``CONFIG_CHANGE`` are refused until the copy-back ends, and the completion
       interrupt is raised only then.
     - Gate engine unit testbench (admin write and ``CONFIG_CHANGE`` during the copy-back, a write
       refused in the cycle before the release and accepted in the release cycle, read-back of both
       banks after every change). Top-level test not written yet.
   * - R4
     - A class overtakes its own preempted frame when ``mac_verified_i`` falls or the class becomes
       express while a remainder is pending.
     - high
     - A class with a pending remainder is masked from both selectors until the remainder's last
       word, and the transmit path takes up a new express or preemptable status only when the
       class has nothing reserved, on the wire or pending. A remainder left when preemption stops
       finishes as continuation fragments without further cuts.
     - Preemption unit testbench (``make unit UNIT=preempt``): verified drop mid-fragment, verified
       drop and status change with a remainder pending, each checking that the class's next frame
       leaves after the remainder. Top-level tests and the ordering proof not written yet.
   * - R5
     - A lump charge at commit breaks the credit bounds, stalls remainders and misses fragment
       overhead.
     - high
     - Credit is charged at the port rate as bytes are sent, with the frame's own overhead on
       its first fragment and no preemption overhead, and remainders need no credit. The controller reports every fragment's planned wire bytes at
       its start and a cut fragment's final wire bytes when the cut is decided, and the shaper
       charges a cut fragment for its cut length.
     - Shaper unit testbench: every cycle of every class against a credit model, with random
       fragments, cuts, gates, modes and rates, and loCredit asserted in the phases that start
       frames only on eligibility. The preemption unit testbench checks that the last report for
       every fragment equals its wire bytes. loCredit is proved at 4 classes by k-induction
       (``formal/credit_bounds``). hiCredit is checked in the shaper unit testbench.
   * - R6
     - An idleSlope in bits per second exceeds the port rate after a rate drop, and credit grows
       without bound.
     - high
     - idleSlope is a fraction of the port rate with four precomputed increments, and credit
       saturates.
     - Shaper unit testbench: a backlogged class at f = 0.75 keeps its share at 10 Gb/s, after a
       change to 1 Gb/s made with negative credit, and after a change to 5 Gb/s, each within
       three frames over its window. ``make unit UNIT=shaper`` prints the error per window. No
       top-level test in this branch.
   * - R7
     - A hold does not stop preemptable frames or remainders starting, so an express window opens
       late.
     - high
     - No hold in force is part of preemptable eligibility, for new frames in selection and for
       remainders in the controller, and a hold makes the fragment on the wire yield.
     - Preemption unit testbench at four rates: a 119-byte frame started one cycle before the
       hold, a backlogged preemptable class, no preemptable start under the hold and the express
       frame exactly at its window. Hold yield and resume one lead after the release. Top-level
       test not written yet.
   * - R8
     - The express blocking bound ignores ``ADD_FRAG_SIZE`` and the output rounding.
     - medium
     - The largest uncuttable frame is 119 + 64 x ``ADD_FRAG_SIZE`` fabric bytes, and the bound is
       stated in cycles per rate, with the decision latency of -1 cycle apart.
     - Preemption unit testbench: measured wait equal to the bound at four rates and four
       ``ADD_FRAG_SIZE`` values. The top-level measurement is not written yet.
   * - R9
     - A lead of about 4 cycles cannot meet the 2-cycle gate accuracy target.
     - high
     - The lead is the counted worst case, 12 cycles, and the first word is released at exactly
       the sample plus the lead.
     - Transmit path unit testbench (release cycle at four rates) and ``release_timing`` at the top
       level. The gate accuracy test is not written yet.
   * - R10
     - The list compile and copy-back cost is understated, so a base time set 15 us ahead slips a
       cycle.
     - medium
     - Budget of 8 accesses per entry, worst-case compile time stated, and a change time before it
       moves forward by whole cycles.
     - Gate engine unit testbench (base time just inside and outside the compile time).
   * - R11
     - Raising a reservation while the pool is full lets a class take a cell that does not exist.
     - medium
     - Every grant needs a free cell, and shared cells are counted net of other classes' unused
       reservations.
     - ``buffer_full`` at the top level. The enqueue unit testbench raises a reservation with the
       pool empty and checks that the frame is refused, then that shared cells are counted net of
       the other classes' unused reservations, with every decision checked against its model.
   * - R12
     - The entry cut by the cycle time can be shorter than the executor's pace.
     - medium
     - Entry 0 of the operational list is held in registers, and only the cut entry can be short.
     - Gate engine unit testbench (last entry cut to 4, 7 and 10 ns, that is 1 to 3 cycles).

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - A list change made while an uncuttable express frame is on the wire at 1 Gb/s can close its
       gate under it, because the fit was checked before the change time existed.
     - high
     - The change time is at least the lead plus the wire time of a ``MaxFrame`` frame at
       1 Gb/s after the request, otherwise it moves forward by whole cycles.
     - Built in the gate engine with the largest allowed frame. Gate engine unit testbench (change
       requested 2 us before a boundary of a 10 us list with a past base time, and the margin
       checked on every request). Not written yet: the top-level test with a frame on the wire.
   * - S2
     - A frame longer than every window of its class, or one that no longer fits after a rate drop,
       blocks its class forever.
     - high
     - The compiler records each class's longest window, and a head frame that cannot fit it at the
       current rate is dropped and counted. The gate engine builds the longest window and its unit
       testbench checks it every cycle. Selection issues the drop and the buffer manager returns the
       frame's chain without reading it.
     - ``tx_select`` unit testbench (the window boundary at every rate, and drops against
       candidates in flight), ``buffer_mgr`` unit testbench (random head drops, and drops in up to
       seven classes at once while another class sends) and ``config_drop_nowindow`` at the top
       level.
   * - S3
     - A hold left by the old list, or kept across a time step, blocks preemptable traffic forever or
       leaves a protected window without its hold.
     - high
     - The hold state is stored in every entry, carried cyclically, and loaded at each entry, swap
       and resync. It is cleared when the list is disabled.
     - Gate engine unit testbench (hold across a list change and a time step): a change lands in a
       hold entry of a list whose new list has no hold, and a step lands on a plain entry after a
       hold entry. Top-level test not written yet.
   * - S4
     - After a reset in mid-frame the tail of the frame is accepted as a new frame and sent with a
       good FCS.
     - high
     - ``s_axis_tuser_i`` carries a start-of-frame bit. Words without it outside a frame are
       discarded and counted.
     - ``reset_mid_traffic`` and ``bad_frames`` at the top level, and the enqueue unit testbench.
   * - S5
     - A preempted remainder whose gate never reopens stops every preemptable class.
     - high
     - A waiting remainder is discarded when the longest open window of its class cannot hold its
       shortest legal next fragment at the current rate. Its cells return, the frame count
       advances and the encoder treats the next start fragment as abandoning it. The buffer
       manager closes the started frame in its read channel and returns its chain in one step.
     - Preemption unit testbench: a window 1 ns too short discards, an exact one keeps the
       remainder, and another preemptable class sends next. ``buffer_mgr`` unit testbench: random
       discards, some with a frame reserved behind. Top-level list change not written yet.
   * - S6
     - A pending change cannot be cancelled, so a time step far back locks scheduling out for a day.
     - high
     - The admin list is locked only from the swap to the end of the copy-back. Before the swap, a
       new ``CONFIG_CHANGE`` replaces the pending change, as in IEEE 802.1Q, and an admin write
       cancels it.
     - Gate engine unit testbench (cancel by an admin write and by a same-value register write,
       replacement by a new request, replacement after a step back of a day). Top-level test not
       written yet.

Review of the landed design
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - L1
     - The gate engine's mutant rows were outside ``make mutants``. m028 survived because the end
       of the copy-back was not fixed, and m025 and m029 were only argued equivalent.
     - medium
     - The lock is released in an exact cycle after the swap. A new cycle that starts from a
       current plan is no longer planned twice, so a wrong next-cycle plan shows at the gates. m025
       and m026 have miter proofs that take under a minute.
     - ``make mutants`` (m027 to m029 killed by the unit testbench, m025, m026 and m030 proved)
   * - L2
     - A change cancelled a few cycles before a boundary that it would have cut left its plan in
       force, and time left was too small for about 4 cycles.
     - high
     - A cancel drops the cut of the next cycle and an extension of the running cycle at once.
     - Gate engine unit testbench (cancel 1 to 8 cycles before a cycle that the change cuts inside
       entry 0, gates and time left checked every cycle). With the old next-cycle plan the time left
       of entry 0 is 1,000 ns short. No top-level gate accuracy check of this case is written yet.
   * - L3
     - Rewriting an admin register with its own value did not cancel a pending change.
     - medium
     - The engine cancels on the register file's write strobe.
     - Gate engine unit testbench (same-value rewrite)
   * - L4
     - The gate exclusion proof stopped at depth 22, before the first entry boundary of the new
       list.
     - medium
     - A swap task starts from an armed change and checks the time left across the swap and two
       entry boundaries of the new list (depth 21). It reaches the wrap of the new list but does
       not check it, and it assumes the planner's state at its start without a proof. It passed
       before the time left in an extended cycle was taken to the change time and does not finish
       within the limit since.
     - ``make formal PROOF=gate_exclusion_swap``
   * - L5
     - The four fakeram7 models were copies, and the Icarus run of the gate engine testbench took
       about 10 minutes.
     - low
     - One parameterized model behind four wrappers, and a shorter Icarus sequence.
     - ``make unit UNIT=gate_engine`` on both simulators
   * - L6
     - A cancel a few cycles before the end of a cycle that the pending change extends ended the
       cycle at its own end, although a time left that counted on the extension was already
       reported. A frame started on it would run through the closed gate. The same holds for any
       time left that reaches past the change time.
     - high
     - The change becomes final, and the list is locked, 16,800 ns before the change time and from
       the start of the last entry of a cycle that the change extends.
     - Gate engine unit testbench (cancels before an extended cycle's end refused, gate exclusion
       assertion on)
   * - L7
     - The fragment stream model ran with Rumur's deadlock detection off and an invariant that
       restated the rules' guards by hand and excused every state with hold set, so a state stuck
       with hold set passed.
     - medium
     - Rumur's own deadlock detection is on. A finished round starts a fresh one, so the legitimate
       end state has a successor, and the hand-written guard and the hold exception are gone.
     - ``make model`` (a probe that blocks resume is reported as a deadlock)

Review of later interface changes
---------------------------------

We worked concrete cases by hand through four changes: the registered cell request and abort of
the enqueue, the early step detection on the 1588 ports, the list lock check of admin list window
writes in the access phase, and the fraction of the transmit instant that the exact fit of
selection and the cut before a close use. Each row gives the cases worked and what was run. A row
that found no fault is a review result and does not make the change verified.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - C1
     - No fault found in the registered cell request and abort. Cases worked against the buffer
       manager's counts, open-frame slots and pending queue: two frames of one class whose
       requests fall in consecutive cycles at the reservation limit (129-byte frame, then a start
       word), a start word that aborts the live frame and requests a cell for another class in
       the same cycle, aborts in two consecutive cycles, a ``CELL_LIMITS`` write with a request
       in flight, one free cell with two classes asking in consecutive cycles, a transmit return
       and a head drop in the decision cycle, and reset with a request in flight. In every case
       the counts with the register added back equal the counts the buffer manager shows one
       cycle later, and the aborted cells equal its ``requested`` count for the frame.
     - none
     - none needed
     - ``make unit UNIT=enqueue`` passed on both simulators.
       ``make test TEST=release_cell_edge SIM=verilator`` passed: frames of 129, 132, 257 and 260
       bytes, whose ``tlast`` word needs its own cell, leave 18 cycles after ``tlast`` at every
       rate, against 16 for the lengths of ``release_timing`` and the limit of 28. Not run on
       Icarus.
   * - C2
     - No fault found in the early step detection. Cases worked: a step arriving 0 to 5 cycles
       before a planned start, forward changes of 734,003 and 734,004 fraction units (just under
       and just over 3.2 ns plus 8 ns), a normal advance and a step across a second boundary,
       backward steps into the previous second, two steps in consecutive cycles (``step_o`` held
       to s + 17), and a change between the first two cycles after reset release. The bounds
       agree with the full detector for nanosecond values below one second, and a planned start
       in s + 1 to s + 26 sees ``step_o`` in its start cycle or in its reservation.
     - none
     - none needed
     - Read only. ``gate_step_lead`` covers distances 0 to 6 and was not run in this review.
   * - C3
     - No fault found in the lock check of list window writes. Cases worked: setup phase in R - 1
       and access phase in R (accepted), access phase from R - 1 with wait states running into R
       (refused), a window write whose first access cycle is the cycle in which the pending
       change is made final (it cancels the change), and a window write followed by
       ``CONFIG_CHANGE`` and the reverse. Register writes in that cycle are the fault in C4. The
       list port checks the lock in the cycle the request is first valid, which is the first
       access cycle.
       The refusals in the release cycle after a short list change came from the tests, which
       counted S in ps. On the time grid the ports miss the change time by a few fs, and S is one
       cycle later (``gate_copyback_short_alone``).
     - none
     - none needed
     - Read only. No regfile or gate engine test was run in this review.
   * - C4
     - A write of 0x0044 to 0x005C or of ``CONFIG_CHANGE`` whose access phase is in cycle W, the
       cycle in which the executor raises ``near_o`` with the change pending, is accepted without
       ``PSLVERR`` because ``LIST_LOCKED`` reads 0 until W + 1. Its strobe (``admin_write`` or
       ``config_change_o``) reaches the change flow in W + 1, when the state is already the swap,
       so the change is neither cancelled nor replaced. The new list runs on the old snapshot, an
       admin register reads a value that is not in force, and a ``CONFIG_CHANGE`` is lost. An
       admin list window write in W is not affected, because the list port raises its cancel in
       the first access cycle.
     - medium
     - The register file raises ``admin_write`` and ``config_change_o`` in the access cycle,
       decoded from its registered access state, so the lock check and the cancel or replacement
       fall in one cycle for the registers as for the window. No APB input reaches the change
       flow. Not fixed: ``LIST_LOCKED`` still reads 1 from W - 2, so writes in W - 2 and W - 1
       are refused where List change accepts them, and before a cycle that the change extends
       with its lock at the start of the last entry, a cancel in the last unlocked cycle still
       comes after the executor has counted on the extension (README, known issues).
     - ``make unit UNIT=gate_engine``: strobes from two cycles before to one cycle after the last
       unlocked cycle before a cycle that the change cuts, cancel and replacement taken in the
       last unlocked cycle and ignored once locked (passes).
       ``unit:gate_engine/lock_edge_extension``: the same before an extended cycle whose lock
       starts at an earlier entry (passes). The lock at the start of the last entry is not
       reached by a test. ``gate_lock_edge_write`` (Verilator) was run on the fixed register file before
       it was added here: every write up to W - 3 was accepted and cancelled the change, and
       every write from W - 2 on was refused with the list locked. With the previous register
       file the same run accepted the write in W - 3 and left the change pending.
   * - C5
     - No fault found in the scaling of the fraction and in the exact fit, apart from C6 and C7.
       Cases worked, with u the fraction of the instant in 2^-16 ns as the engine holds it: u = 0, 1
       and 0xFFFF and one unit either side of every tenth (``frac_tenths`` of 0, 1 and 10, and k
       just below the k-th tenth against k + 1 just above it), frames that end exactly on the close,
       1 ps after it and 0.1 ns before it at 10, 5 and 2.5 Gb/s (``tenths_left`` against
       (D + 12) x 8, 16 and 32) and at 1 Gb/s (``time_left`` against (D + 12) x 8, strictly greater
       when the fraction is not 0, which equals (D + 12) x 80 <= T for every fraction from 1 to 10),
       and the cut before a close of a remainder at each rate (R = 200 at 10 Gb/s with L = 100 ns
       and c = 3 plans 112 bytes, 99.2 ns against 99.7 ns). A close saturated at 65,535 ns only
       shortens the time left. A time left saturated at 262,143 ns gives T = 2,621,430 - c, which
       fits the 22 bits of ``tenths_left``, and a closed gate sends time left, fraction and T of 0,
       while an open one has a time left of at least 1 ns (``open_has_time``), so 10 x T - c never
       wraps. Counted from the 1588 inputs, the time base registers the time and its fraction
       together in stage 8 and hands both over in stage 11. The fraction is scaled in stage 12,
       rounded in 13 and delayed to 14, beside the executor's move in 12 and the time-left stages 13
       and 14, and the output stage registers both in 15, which with the 12-cycle lead is the 27
       cycles the time base adds. A forward or backward step puts the executor into the resync in
       the cycle the stepped time reaches it, so that sample and the later ones read closed with a
       fraction of 0, and the samples before it pair the old time with its own fraction.
     - none
     - none needed
     - Read, plus a script that compared the rounding with ceil(10 x f) for all 65,536 values of
       ``ptp_frac_i``. ``make unit UNIT=tx_select SIM=verilator`` passed, with 2,016 frames that
       just fit and 1,984 that just miss against its picosecond reference for fractions of 0 to 10
       tenths. ``make unit UNIT=gate_engine`` and Icarus were not run in this review.
   * - C6
     - The time base adds the lead of 27 cycles as 86 ns and 26,214 units of 2^-16 ns, but
       27 x 3.2 ns is 86 ns and 26,214.4 units. The instant that the engine rounds is therefore
       0.4 unit (6.1 fs) early, and ``frac_tenths`` is one tenth too small where the true
       fraction lies less than 0.4 unit above a tenth. This holds for exactly four values of
       ``ptp_frac_i`` (6,554, 19,661, 39,322 and 52,429, giving u = 32,768, 45,875, 0 and
       13,107). With ``ptp_frac_i`` = 39,322 the instant is 0.4 unit past a whole ns, so the
       fraction must be 1 and T = 10 x L - 1, but the engine sends 0 and T = 10 x L. At 10 Gb/s
       with L = 84 ns a 93-byte frame ((93 + 12) x 8 = 840) is selected, and its FCS ends
       6.1 fs after the close. At 1 Gb/s the same case takes the ``>=`` compare instead of ``>``.
     - low
     - Fixed. The engine adds the lead's remainder below one unit, in tenths of a unit (4 for 27
       cycles, derived from the lead), to the rounding constant of ``frac_tenths_q``, which makes
       it ceil((10 x u + 4) / 65,536). The gate engine unit testbench now keeps its lead exact in
       thousandths of a unit and rounds the exact instant.
     - ``make unit UNIT=gate_engine SIM=verilator`` passes with the case "fraction of the instant
       for every ptp_frac_i", which drives all 65,536 values of ``ptp_frac_i`` under a running
       list and checks ``frac_tenths`` of every open gated class. With the old rounding constant
       on a scratch copy it failed at exactly the four values (0, 2, 5 and 7 tenths against 1, 3, 6
       and 8). Icarus with ``+short`` drives only the four values.
   * - C7
     - A change of the time of day below the step threshold reaches the gates 15 cycles late.
       The state of sample t is computed from the 1588 inputs of cycle t - 15 plus 27 x 3.2 ns,
       which equals the instant t + 12 x 3.2 ns only while the time advances by exactly 3.2 ns a
       cycle. A change of up to 3.2 + 8 ns is not a step, so after a change of 3.2 + 7 ns in cycle
       s the samples s to s + 14 use an instant 7 ns early and a time left 7 ns long. With a
       64 ns window of class 3, a 60-byte frame waiting at 10 Gb/s (57.6 ns) and that change five
       cycles before the first sample that sees the window open, the frame is sent and the
       top-level gate model reports its bytes on the wire 3 ns after the close (the gate closes
       53.8 ns after the instant the selection used). A change of less than 3.2 ns that is not
       negative moves the instant the other way. With two changes of 0.2 ns in consecutive cycles
       before the same window, the frame is selected for an instant 2.8 ns before its gate opens.
       A time-sync unit that corrects its phase by a few ns at once does both, and one whose rate is
       off by r moves the instant by 48 ns x r (4.8 ps at 100 ppm).
     - high
     - Fixed. A change that differs from 3.2 ns by more than 1/256 ns but is not a step is a time
       adjustment. The early step detector finds it on the ports with four more registered bounds,
       and it raises ``step_o`` exactly as a step does, so the planned starts in s + 1 to s + 26
       are cancelled and a preemptable fragment on the wire yields. It causes no resync. The
       specification (Time of day) gives the classes of a change, the cancel window and the error
       left by changes within the tolerance and by a rate offset.
     - Probes on a scratch copy of the top-level testbench, not in the repository, run with
       ``make test TEST=name SIM=verilator``. ``probe_jump_7`` failed with the two gate model errors
       above and ``probe_slow_6`` with the selection of a closed gate. The same window without a
       change (``probe_jump_0``) passed, and so did one change of 0.2 ns (``probe_jump_m3``),
       because that selection instant lay 3.2 ns after the opening. No top-level test changes the
       time by other than 3.2 ns except in steps. The gate engine unit testbench makes changes of
       11.2 and 2.2 ns, but it takes the instant from the inputs 15 cycles earlier, as the design
       does. The gate engine unit testbench now has cases for changes of 209,460 and 209,971
       units (advances) and 209,459, 209,972, 0 and 734,003 units (adjustments), with no list
       and under a running list, within a second and across a second boundary, and checks
       ``step_o`` every cycle against its own classification of each change. It passes on
       Verilator, and on a scratch copy without the adjustment it failed on ``step_o``. The probes
       above were not run again. A top-level test must be added.

Review of the area revision
---------------------------

The area revision of the plan (time base, modular reduction, increments, debit, rows in flight and
counters) was given with the requirements to one reviewer who had no part in it. A fifth case, a
change time that falls inside a frame already released, is handled by the change margin of the
lead plus the longest frame at 1 Gb/s, and ``gate_change_on_wire`` covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - A1
     - A step back to (S - 1) + 0.9999999 s starts the seconds multiply on S - 1. The seconds read
       S before it ends, the +10^9 is overwritten by the result, and the count stays 1 s low with
       no step flagged. The partial product is also read while the multiply runs, so a swap can
       fire early.
     - high
     - Fixed. The product carries the seconds it stands for, and each sample is compared with
       those. A second that passes during the 48-cycle multiply is added when it ends. The time is
       invalid while it runs, the gates of an installed list read closed, and the swap compare,
       the change-time reduction and the CQF phase wait for a valid time.
     - Gate engine unit testbench: steps of -1, -0.25, +1, +2 and +2.75 s landing 1 to 60 cycles
       before a seconds rollover, with a change pending that must not swap during the sweep
       (``make unit UNIT=gate_engine``). Top-level ``gate_step_seconds_rollover``.
   * - A2
     - A forward step of 2 s past a pending change 1 s ahead. The swap loads the new entry 0 at
       the change time and walks about 8,000 past entries, showing past gate states for 80 to
       250 us.
     - medium
     - Fixed. A step that lands at or past the change time, or less than 1,024 ns before it,
       requests the lock one cycle after the step and swaps the cycle after. The new list is then
       resynchronised from the step's time, and the gates stay closed between a late swap and its
       resync. The release cycle keeps R = S + 4 x L + 64 with S the first sample after the step.
     - Gate engine unit testbench, seven cases of steps across a pending change with the exact
       release cycle. Top-level ``gate_step_past_change`` and ``gate_random_steps``.
   * - A3
     - With two rows a read channel, a reserved express frame waits behind a speculative prefetch
       of the preemptable channel (10 Gb/s, 68-byte preemptable frames, fabric at line rate), and
       its first row is granted 4 cycles before its first word against a lead that counts 2.
     - medium
     - Fixed with the smaller row buffers. The data RAM grants in order of need (enqueue write,
       refill of a frame on the wire, first row of a reserved frame, speculative prefetch, express
       first on a tie). The recounted worst first-row wait is 4 cycles, so the first word reaches
       the channel output one cycle before it is popped. The bound is argued and asserted
       (``FirstWait``), not proved.
     - 10 Gb/s lead case of ``make unit UNIT=buffer_mgr``, top-level ``preempt_express_prefetch``
       (express frames behind 68-byte preemptable frames with the fabric at line rate, and a gate
       opening behind a hold), and the arbiter assertions ``FirstWait`` and ``WriteTaken``.
   * - A4
     - A negative time to the entry's end, narrowed without a clamp, reads as the maximum in the
       first cycle past the end, so a waiting frame starts as the gate closes.
     - medium
     - Fixed. The time to the entry's end is saturated once at both ends (0 to ``TimeLeftMax``),
       and each class's close is an 18-bit sum from it. The rest of the narrow shared datapath of
       the revision (one wide calculation per entry for all classes) is not built.
     - ``open_has_time`` assertion in the time-left stage and the gate exclusion proofs. The
       assertion that an open gate never reports more than the true close is not written.

Faults found in simulation
--------------------------

These cases came from the random gate tests, the new top-level tests and reasoning about the
extended cycle. Each row names the run that showed it.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 27 27

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - F1
     - ``gate_random_steps`` seed 11: a forward step of 16,544 ns lands 3.8 us past a change whose
       swap had begun. The executor resynchronised the old list at the new time, found the change
       past, swapped late and started a second resync. In the cycle between them the gates were
       not held closed, so entry 0 of the new list was reported open with a time left and then
       closed (GateExclusion).
     - high
     - Fixed by the swap-first rule of A2 and the closure between a late swap and its resync.
     - ``gate_random_steps`` seed 11 on Icarus (two phases). On Verilator the seed now stops on
       preemption drain timeouts (known issues), with no gate report.
   * - F2
     - ``gate_random_steps`` seed 3: a step with no list installed yet and a change pending
       reported a time left without the pending change (TimeLeftSteady).
     - medium
     - Fixed. The admin gates are held closed after a step until the change is armed again.
     - ``gate_random_steps`` seed 3 (run by hand, not in the regression).
   * - F3
     - A preemptable head frame that fits only windows under Set-And-Hold-MAC is never sent while
       preemption is active and blocks its class. This was the cause of every drain timeout that
       could be classified at seeds 2, 3, 4 and 11 of ``gate_random_steps`` with the former
       ``+no_crossing`` option.
     - high
     - Fixed. The compiler records a released window per class (the longest time from the start
       of an open entry with no hold in force to the class's next close), and selection and the
       remainder discard use it for a preemptable class while preemption is active.
     - ``gate_hold_only_window``, ``unit:tx_select``, ``unit:gate_engine``, ``unit:preempt``.
   * - F4
     - An express frame after the cut of a resumed fragment starts one cycle after the wire is
       free (reported at 2.5 Gb/s, in fact at 10 Gb/s).
     - low
     - No block fault. The express frame may leave at the first cycle at or after its release
       instant with the wire free, and at 10 Gb/s the release instant can fall a cycle after the
       wire frees. The preemption monitor now accepts that instant.
     - ``gate_random_steps`` seed 1, ``unit:preempt``.
   * - F5
     - ``gate_random`` seed 35: class 7 in gated with CBS mode under the 1,024-entry list reaches
       7,741 bits against a hiCredit of 7,295. Its head waited through a run of windows too short
       for it, while the bound allowed one frame time of waiting for a fit.
     - medium
     - The block is right and the bound was wrong. The specification's hiCredit of gated with CBS
       now counts the longest run of windows of the class too short for a waiting head, and the
       credit monitor checks exactly that bound.
     - ``gate_random`` seeds 1 to 40.
   * - F6
     - In a cycle that a pending change extends, the lock at the last entry rises one cycle after
       the executor enters it, and a cancel in that cycle or the one before is still taken. The
       first samples of the entry already counted on the extension, so a frame selected on them
       ran into the gate that the old list closes at the nominal end.
     - high
     - Fixed. The executor reports the last entry of a stretched cycle up to its nominal end until
       the change is in the swap state.
     - ``unit:gate_engine/lock_edge_last_entry``, ``gate_lock_last_entry``,
       ``gate_cancel_lock_edge``.
   * - F7
     - A change armed within about two cycles of the nominal end of the cycle it extends can leave
       a gate of the last entry shown open with a time left of 0 past that end until the change is
       final. Found by reasoning.
     - low
     - Fixed. The first rule made every gate of the last entry read closed past the nominal end
       until the change was final, which broke gate exclusion for a gate open in the last entry and
       in entry 0. That gate had been reported open with its close in entry 0, and it is open up to
       that close whether the change is cancelled or not. The first time-left stage now adds the
       close to the time to the end as a signed value, so past the nominal end such a gate stays
       open with its time left under the old list, and a gate whose close has passed reads closed
       unless its close is moved to the change. An open gate therefore never reports a time left
       of 0. List change now states the rule.
     - ``unit:gate_engine/arm_near_end``, which checks classes 0 and 1 open at the executor outputs
       for 2 us after the nominal end in all five cases.
   * - F8
     - ``gate_time_adjust`` seed 103: after the largest time adjustment the remainder of a cut
       preemptable frame starts 29 cycles after the adjustment, where the specification gives 30.
     - low
     - No block fault. The test read the offset between the encoder log and the monitor's cycle
       count at the clock edge, where Verilator resumes the test before the monitor has counted
       that edge, so the remainder read one cycle early. The test now reads it 1 ps after the
       edge. The preemption unit testbench holds the step input for 16 cycles, as the gate engine
       drives it, and Yield and Resume now names the cycle a step arrives in.
     - ``gate_time_adjust``, ``unit:preempt``.
   * - F9
     - ``gate_random`` seeds 4, 21, 31 and 40: a lower class is sent ahead of a higher head that
       the reference model holds eligible. These appeared when the generator was changed to make
       every required event at every seed.
     - low
     - No block fault. A step had cancelled a planned start that still held its class (seeds 4
       and 21), or the model judged the fit at the link rate of a later cycle (31, 40). The model
       leaves such samples unjudged.
     - ``gate_random`` at those seeds.
   * - F10
     - ``gate_random`` seeds 12 and 21: the drain times out with 2 and 9 frames left, both at
       1 Gb/s.
     - low
     - No block fault. The frames left are of a class in gated with CBS mode at a low idle slope
       at 1 Gb/s, which left at the shaper's pace with no monitor report. The drain now fails only
       after 400,000 cycles in which no frame leaves.
     - ``gate_random`` at those seeds, still listed as known failing until they are run again
       with the new drain.
   * - F11
     - ``gate_random_steps`` seed 11: for two cycles after a swap made by a step, the released
       window of a class exceeded its longest window (``released_within_longest``), because the
       executor loads the longest window without its delay on such a swap and the output stage
       still delayed the released window.
     - medium
     - Fixed. The output stage takes the released window and the hold-free bit of the new bank
       directly for the two cycles after such a swap.
     - ``gate_step_past_change``, ``gate_random_steps`` seed 11 (runs past the point).
   * - F12
     - ``gate_random_steps`` seed 11: preemption is turned on while a list whose every entry holds
       is in force. The released window of a preemptable class that is not gated is then 0, and
       the block drops its heads, while the Eligibility rule says a class that is not gated is
       never dropped.
     - medium
     - Settled. While preemption is active, a preemptable class is judged on its released window
       whether it is gated or not, so its head is dropped and counted when longer than that
       window, and no head waits forever. The reference model computes the released window of a
       class that is not gated, and the test compares ``DROP_NOWINDOW`` with the model's count.
     - ``gate_random_steps`` seed 11.
   * - F13
     - The gate model and the preemption monitor carried the hold from list entries past the cut
       at the cycle time, which never run, and the model's released window stopped at the first
       held entry.
     - low
     - Testbench fixed. The specification now says that only entries that run carry the hold.
     - ``gate_random_steps`` seed 11, phases 0 to 5.
   * - F14
     - A change armed 3 cycles or less before the nominal end of the cycle it extends does not
       extend it. The planner applies the extended length four cycles after arming, so the
       executor has already started a new cycle of the old list at the nominal end, and classes
       open in entry 0 read open where the specification keeps the last entry.
     - medium
     - Fixed. One cycle after publication the executor compares the change time with the running
       cycle in absolute time, and while the change would stretch that cycle it holds the
       crossing of the nominal end until the plan has stretched it. A change published in the
       cycle in which the executor reaches the nominal end, or later, is seen too late. List change
       now states that a cycle is extended only when the change is published at least three cycles
       before the first cycle whose sample instant is at or past its nominal end.
     - ``unit:gate_engine/arm_near_end`` (the cycle is extended in every case) and
       ``gate_late_arm`` (changes published on both sides of the limit). The
       calibration of ``gate_late_arm`` had aimed both of its changes at the same change time, so
       the second never showed in ``CHANGE_TIME``. They are now one cycle apart.
   * - F15
     - After a step, the hold state during the resync was not specified, and the preemption
       monitor judged the hold of the new time while the block kept the old one.
     - low
     - The specification now keeps the hold of the last sample before the step until the
       gated classes follow the list again, and the monitor judges the hold only where both
       readings agree for 480 cycles after a step.
     - ``gate_random_steps`` seed 4, which still fails on other reports (known issues).
   * - F16
     - Mutant m026 (the change flow leaves its wait state on a valid time or a ready base time
       instead of both) survived its equivalence run. The change flow can reach the earliest
       change time while the time base is invalid after a seconds multiply, and the harness of
       m025 and m026 also left ``exec_leap_i`` unconnected.
     - medium
     - The harness input is connected and m025 proves. m026 is killed by a gate engine unit case
       whose compile ends while the time base multiplies after a forward step of 2 s.
     - ``make unit UNIT=gate_engine`` (``test_change_during_multiply``), ``make mutants``.
   * - F17
     - A k-induction attempt on cell conservation gave a counterexample in which the return queue
       of the free list holds 7 chains, two channel returns and an abort arrive in back-to-back
       cycles while chain writes block appends, and the queue passes 8 entries. The state was not
       shown reachable from reset.
     - high if reachable
     - Fixed by the change in F29. One-cell aborts no longer enter the queue, appends wait only
       for a chain write, and the queue depth of 9 is argued from the arrival rates with paced
       drops and asserted (``ReturnNoOverflow``), not proved.
     - ``unit:buffer_mgr/drop_storm_mixed`` at seeds 1 to 10. ``cell_conservation_bmc`` (depth 14)
       does not reach an overflow.
   * - F18
     - Two classes drop heads in turn while a higher class sends: every refill of the frame after a
       head goes to the lowest class, the sending class is popped with that frame unknown, and a
       1,510-byte frame is sent twice. A higher class that drops holds its cells for over 100
       cycles.
     - high
     - The refill can start in any cycle without a descriptor write, the classes take turns from
       the one after the last read, and a class after a start or with a head drop waiting goes
       first. Pending head drops can leave in consecutive cycles. The frame after a head popped by
       a start is known within 11 cycles.
     - ``drop_refill_sender_above``, ``drop_refill_sender_below``, ``drop_refill_timing`` and
       ``unit:buffer_mgr/drop_storm``.
   * - F19
     - A head drop of a CBS class with a frame queued behind it zeroed its positive credit, because
       the shaper saw no head while the drop was pending.
     - medium
     - The shaper takes a head signal of its own that stays set while a frame is queued behind a
       dropped head.
     - ``cbs_head_drop_credit`` and the buffer manager unit testbench.
   * - F20
     - A head frame whose wire time equals its window is never dropped and never sent when no
       sample instant falls on the opening, and blocks its class. With the time running fast the
       same holds up to 3.2039 ns below the window.
     - high
     - A head frame or a waiting remainder is kept only when it fits its longest window less
       3.3 ns, one time advance, so it fits at a sample of every opening.
     - ``gate_fit_window_edge``, ``gate_fit_fraction``, ``config_drop_nowindow``, the selection and
       preemption unit testbenches.
   * - F21
     - A second step during the resync of a first, the second across a second boundary: the stale
       result of the first resync was loaded over the restarted one and the gated classes stayed
       closed for good. Two executor assertions fired on legal steps.
     - high
     - A resync result is taken only on a plain advance and loaded only when no restart meets it.
       The assertion on the resync target is limited to plain advances.
     - ``gate_double_step``, ``gate_step_resync_end``, ``gate_two_forward_steps`` and the gate
       engine unit cases for steps in a resync.
   * - F22
     - A step during the change-time calculation left the change time on the time before the step,
       up to 37 us short of the margin.
     - high
     - A step or an invalid time during the calculation sends the change flow back to sample the
       time again, and ``CHANGE_TIME`` shows the result only once it is final. The flow learns of a
       step from the early step flag, so a step that arrives two or more cycles before
       ``CHANGE_TIME`` first reads the new value is always counted.
     - ``gate_step_during_change_calc`` and the gate engine unit cases of steps in the calculation
       and ``unit:gate_engine/step_after_publish``, which sweeps the steps around the publication
       one cycle at a time.
   * - F23
     - After a step near a hold boundary the hold of the entry found came into force up to 1 us
       before the gated classes followed the list again, so a remainder started under a hold.
     - medium
     - The hold from before the step stays in force while the gates are held closed for any reason.
     - ``gate_step_hold_boundary`` and the gate engine unit case of steps around a hold.
   * - F24
     - Enabling the list again with no list installed while the first change was locked reported
       the admin gates open with a saturated time left for a few cycles.
     - medium
     - Enabling with a change pending holds the gated classes closed until the change is armed.
     - ``gate_reenable_locked`` and the gate engine unit case of enabling while locked.
   * - F25
     - An ``IDLE_SLOPE`` write shortly before a change to 1 Gb/s left the old slope's 1 Gb/s
       increment in force until the class's next frame boundary.
     - low
     - For eight cycles after a change to 1 Gb/s the credit machines follow the register file's
       1 Gb/s increment.
     - ``cbs_slope_rate_change`` and the shaper unit testbench.
   * - F26
     - The credit of a preemptable CBS class was zeroed in the cycle its remainder resumed, and
       every continuation fragment was charged its 24 bytes of overhead, against IEEE 802.1Q,
       clause 8.6.8.2.
     - medium
     - A waiting remainder counts as a queued frame, and a continuation fragment is charged for
       its data only.
     - ``cbs_remainder_zeroing``, ``cbs_preempt_overhead``, ``cbs_bandwidth_preempt``, the shaper
       unit testbench and the credit-bounds proofs.
   * - F27
     - ``gate_random_steps`` seeds 9 and 13: a forward step lands in the extension of the last
       cycle of the old list before a pending change (2.7 us, 2,035 ns and 3,488 ns before it),
       more than 1,024 ns before the change. The resync placed the target on the nominal cycle and
       the executor ran entries of a new nominal cycle up to the change, where the extended last
       entry keeps running. At seed 9 class 4 read closed for about 812 cycles. At seed 13 entries
       11 and 571 opened classes 4 and 2 where the last entry closes them, so a class 4 frame
       started in cycle 468,988 and a class 2 frame in cycle 742,219 under closed gates.
     - high
     - A target in the extension is placed in the extended cycle, and the executor loads the last
       entry with a cycle that ends at the change time. The plan of the unarmed change is not
       applied to it, and a cancel before the swap begins places the old list again.
     - ``gate_step_into_extension``, ``gate_random_steps`` seeds 9 and 13 on Verilator, and the
       gate engine unit case of steps into an extension (``+test=step_into_extension``).
   * - F28
     - While heads were dropped in every cycle, a commit or a start in the same cycles delayed a
       drop past its refill read, and the drop could then wait for up to seven others at the single
       drop return, about 17 cycles from the pulse. The frame behind it was judged up to 9 cycles
       after the pulse in a test, against 3 in the specification.
     - high
     - Every drop needs a descriptor read and the RAM gives one access per cycle, so the
       specification gives t + 12 for the frame behind a drop. A drop's chain goes back once
       its descriptor has been read, on a port of its own when the read was in the last cycle, and
       the frame leaves its queue apart from the return. Both waits are asserted.
     - ``unit:buffer_mgr/drop_storm`` (eight-class storm with starts and commits, both bounds
       checked at the ports for every drop).
   * - F29
     - While heads were dropped in every cycle, two-word runts were aborted every second cycle and
       both read channels returned chains, the return queue of the free list stayed above 3 chains,
       the drops were held back and a drop stayed pending past its bound of 9 cycles, so the frame
       behind showed 11 cycles after the pulse. Counting link memory accesses showed that no queue
       depth is bounded while drops come every cycle, because every appended chain needs a write
       and every cell popped from the list a read on the single port.
     - high
     - The free list keeps two spare cells for the chains of one-cell aborts, and a take uses them
       first. The link memory has one read and one write port (``tul_ram_2p``), so only a chain
       write keeps a queued chain back. Selection makes no head drop at the sample after one, and
       the free list takes every return in the cycle it is offered. The return queue holds 9
       chains, the smallest depth its arrival argument supports (design notes, Buffer manager). A
       review of the change before it was built found that the PDK's behavioural model of
       ``fakeregfile_128x64`` has other pins than its Liberty view, so the project's model follows
       the Liberty pins, and that the argument must count chain writes by their 32-word spacing and
       drop returns from the pulses of W + 9 cycles.
     - ``unit:buffer_mgr/drop_storm_mixed`` (one-word frames cut before their end and two-word
       runts beside drops in every class and both channels returning, the drop bounds checked for
       every drop), ``unit:buffer_mgr`` and ``unit:buffer_mgr/drop_storm``.
