Tullow-TSN test plan
====================

The scheduler is verified at its top-level ports in the testbench ``tul_tb``. Port models drive the
fabric stream, the APB bus, the time of day and the MAC merge encoder, a reference model predicts
every admission decision, counter and register value, and a scoreboard matches every frame at the
transmit port. The monitors in ``tul_tb_monitors`` run in every test. They see only the ports, keep
their own port-level model of the block and report each violation as an ``ERROR`` line. Rules are
cited from the Tullow-TSN interface specification by section.

Every test runs on Verilator and Icarus Verilog from a fixed seed, and a test passes only when it
ends with no error from the test, the scoreboard, the reference model or the monitors. The test
list with its seeds is ``dv/tests/regress.list``. Tests that fail now stay in the list and are
named with the reason in ``dv/tests/known_failing.list``.

A single test is run from the repository root as follows (Verilator starts from a random initial
state):

.. code-block:: text

   verilator --binary --timing --assert -DTUL_SVA -Wno-fatal --top-module tul_tb \
       -f rtl/tul_sched.f -f dv/tb/tul_tb.f -Mdir <build>/obj
   <build>/obj/Vtul_tb +test=line_rate_64 +seed=2 +verilator+rand+reset+2

   iverilog -g2012 -s tul_tb -o <build>/tb.vvp -f rtl/tul_sched.f -f dv/tb/tul_tb.f
   vvp -n <build>/tb.vvp +test=line_rate_64 +seed=2

Monitors
--------

The monitors keep a second model of the block built from the specification alone: the frame
checks and the admission rule at the fabric port, a ring of stored frames per class, the register
map with its field rules, and the gate list. Frames are recognised at the transmit port by the tag
id in their first word, which the fabric model makes unique in a run.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - monitor
     - check
     - rule
   * - class order
     - Every frame that leaves is the oldest stored frame of its class. A frame that was dropped,
       never stored or already sent is an error, as is a frame that overtakes an older one of its
       class. Length, data and the class and length fields of the tag are compared.
     - Store and forward
   * - gate
     - Every fragment of a class that follows the list has all its bytes, the FCS included, on the
       wire while its gate is open, counted from its port time. A whole express frame is open at
       the instant the selection used (the time of day 12 cycles before the port time plus
       12 x 3.2 ns) and (8 + D + 4) byte times fit before its gate closes. The gate list model
       ``tul_tb_gate_model`` holds the admin, operational and pending lists, the change time read
       back from CHANGE_TIME, the extension or cut of the last old cycle, cancels and time steps.
       Fragments that may fall after a change time not yet read back are checked once it is read
       or the change is cancelled, and any left unchecked at the end are an error. No fragment
       starts 1 to 26 cycles after a step that arrives while the list is enabled.
     - Gate control list, Time of day
   * - gate timing
     - A head frame whose gate has been open for 3 cycles before its sample instant and which fits
       with a cycle to spare is certainly eligible, so the port may not stay idle and no lower
       class may go first. This applies the gate accuracy target in every test. A head frame
       longer than the longest window of its class is dropped from the model queue. CHANGE_TIME
       must be the base time plus whole cycles, no earlier than 18,592 ns after CONFIG_CHANGE and
       not a whole cycle later than needed. STATUS shows the pending change and no lock while no
       swap can be under way.
     - Eligibility, List change
   * - cells
     - The admission model predicts FREE_CELLS and every CELLS_HELD. A read of either after 32
       cycles without a transfer must match it exactly. FREE_CELLS plus the eight CELLS_HELD read
       in one idle stretch must be 512.
     - Admission
   * - counters
     - TX_FRAMES, the five drop counters and ORPHAN_WORDS read after 32 idle cycles match the
       model.
     - Frame checks, Registers
   * - slots
     - ``tx_valid_o`` is high at S + i x P and in no other cycle of a fragment, P being the slot
       period of a rate in force between the selection sample and S. After a refused first word
       it is low in the next cycle. ``tx_ready_i`` low inside a fragment is reported as a
       testbench error.
     - Transmit output
   * - spacing
     - A fragment starts no earlier than its predecessor's port time plus the wire time
       (24 + D) x 10 units at that fragment's rate, rounded up to whole cycles.
     - Wire time
   * - release
     - With strict classes, no list, ``tx_ready_i`` high for 24 cycles and the link rate steady for
       40 cycles, the port is never idle in a cycle where the wire is free and a stored frame had
       its ``tlast`` accepted 28 or more cycles earlier. A frame never leaves within 12 cycles of
       its ``tlast``.
     - Release instant and selection lead
   * - words
     - ``tx_keep_o`` is 4'b1111 except on the last word, which has one of the four legal values.
       The sideband other than ``tx_final_o`` is held through a fragment and, while preemption is
       inactive, every fragment
       is express, starting, final and has both counts 0.
     - Transmit output, Sideband
   * - registers
     - Every APB access is decoded against the register map. PSLVERR must match the prediction
       (unmapped address, read-only register, partial strobes, invalid field, list lock), a refused
       access sets CONFIG_ERROR and ERROR_ADDR, and a read of a register whose value is known
       must return it. ``irq_o`` must equal IRQ_STATUS and IRQ_ENABLE once they have been
       stable for four cycles. Plain registers never take wait states.
     - Registers
   * - reset
     - ``s_axis_tready_o``, ``pready_o``, ``tx_valid_o`` and ``irq_o`` are low in reset (from the
       second clock edge of the power-up reset), and ``s_axis_tready_o`` is high from the fourth
       clock edge after ``rst_ni`` rises. An APB access whose setup phase fell in reset may wait
       one cycle more.
     - Reset, Fabric input
   * - credit
     - A credit machine per class follows the shaper rules from the port events: the rise while
       the gate is open and the class has a stored frame or a waiting remainder, is owed charge or
       is in debt, the charge of 8 bits per data byte from two cycles after each first word, with
       24 bytes more for the first fragment of a frame only, the zeroing on an empty queue and on
       entering or leaving a CBS mode, the boundary at which a mode or slope write applies, and
       the new slope's increment after a rate change before that boundary. Every cycle the credit of each CBS class must lie within loCredit and
       hiCredit, every frame of a CBS class must start with credit of at least 0, and every read
       of CREDIT_HI, CREDIT_LO and CREDIT_HI with equal high halves must match the machine. The
       allowance is 256 bits plus 20 cycles of the 10 Gb/s increment, because the block sees a
       stored frame up to 16 cycles after its ``tlast``.
     - Credit-based shaper and CQF
   * - CQF
     - Cycle k of the pair counts the changes between "odd open, even closed" and "even open, odd
       closed" at the time of day of each cycle. A frame of either pair class goes to the member
       closed at its start word, or to the one chosen in the last cycle with exactly one closed.
       It must start in the next cycle in which its member is open, which is k + 1. A gate that
       closes on a member with a stored frame predicts one CQF_OVERRUN.
     - CQF

Preemption checks
~~~~~~~~~~~~~~~~~

The MAC merge encoder model reassembles every preemptable frame from its fragments and hands the
whole frame to the scoreboard, so a preempted frame is matched and ordered like any other. The
preemption monitor ``tul_tb_preempt_mon`` follows the same port and keeps its own copy of the hold
state of the gate list. Both run in every test and only see traffic once preemption is active.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - check
     - rule checked
     - rule
   * - sideband
     - Express fragments are start, final and have both counts 0. A preemptable start fragment has
       fragment count 0 and a frame count one above the previous preemptable frame, or 0 after
       reset. A continuation keeps the frame count, and its fragment count is 0 for the first
       continuation and then increments modulo 4.
     - Preemption, Sideband
   * - fragment sizes
     - A non-final fragment carries at least 60 + 64 x ``ADD_FRAG_SIZE`` bytes and ends on a word,
       the final fragment of a cut frame carries at least 60 bytes, and a frame shorter than
       120 + 64 x ``ADD_FRAG_SIZE`` bytes is never cut.
     - Preemption
   * - activity
     - A preemptable start fragment or a cut needs preemption active within the lead before it.
       A remainder that is pending when preemption ends is finished with no further cut.
     - Preemption
   * - resume and order
     - A continuation needs a pending frame, no other preemptable frame starts before the
       remainder, and no express frame of the remainder's class overtakes it. A new start fragment
       abandons the pending frame only while the gate list is enabled or after a rate change. The
       encoder model then drops the frame and the model returns its cells.
     - Preemption
   * - first legal boundary
     - A preemptable fragment does not pass a legal boundary while an express frame is waiting or a
       hold is in force, or two cycles after a time step seen during the fragment (see the
       readings below for the instants). No hold is judged in the extension of a cycle that a
       change stretches, because the monitor does not follow its last entry there.
     - Preemption, Yield
   * - reason for a cut
     - After a cut the next fragment is the express frame, starting exactly when the wire is free
       unless its first word is refused, or else a hold is in force or a step was seen during the
       cut fragment. The express frame may also start at its release instant, 8 cycles after the
       last word of the cut fragment, which only at 10 Gb/s lies after the free wire, because the
       monitor cannot tell the sample in which a CBS or gated express class became eligible.
       A hold also accounts for the cut when it was in force at a transmit instant of the
       fragment at least two cycles before the cut word and after the legal word before it, even
       if it has ended by then. So does a stored express head of a class that follows the list,
       with its gate open at the release instant of a sample in that span, when it no longer fits
       before its close from the instant the wire is free.
     - Preemption, Yield
   * - hold and precedence
     - No preemptable fragment starts while a hold is in force at its selection instant, or while
       an express frame was certainly eligible at its selection sample.
     - Eligibility

Tests
-----

All tests below run on the main path: gate list disabled, every class strict and preemption
inactive. Each ends by draining the block and reading FREE_CELLS = 512 and every CELLS_HELD = 0.

.. list-table::
   :header-rows: 1
   :widths: 18 32 32 18

   * - test
     - stimulus
     - checks
     - rule
   * - ``smoke_all_classes``
     - At each of the four link rates, one frame of every class to an idle port. Then a 1518-byte
       class 0 frame holds the wire while one 60-byte frame of every class is stored.
     - Every frame leaves once. The eight waiting frames leave from class 7 down to class 0.
     - Transmit output, Eligibility
   * - ``random_traffic``
     - 1500 frames of 60 to 1518 bytes at MAX_FRAME 1522, then 1500 frames of 60 to 2044 bytes at
       MAX_FRAME 2048. Random classes and a random tvalid gap rate for each batch of 100 frames.
       ``tx_ready_i`` is dropped between fragments in 10 and then 30 percent of cycles, and every
       third batch of the second phase meets a stalled output, which fills the buffer.
     - Every frame leaves or was refused a cell as predicted. Every class sends, frames over 1518
       bytes leave and some frames are refused a cell in the second phase. Counters match the
       model.
     - Store and forward, Admission
   * - ``bad_frames``
     - Short frames (59, 56, 9 and 1 byte), long frames at MAX_FRAME 1522, 2048 and 64 (the largest
       legal length and one byte over), MAX_FRAME written during a frame in both directions, bad
       ``tkeep`` on a middle word, on the last word and on the start word, two reasons at one
       word, frames cut by a start word, orphan words, class bits on later words.
     - The fate of every frame, and every drop counter, TX_FRAMES and ORPHAN_WORDS against
       counts worked out in the test. A good frame of every class follows and leaves.
     - Frame checks, Requests that meet
   * - ``buffer_full``
     - Output stalled. 1518-byte class 0 frames until the pool is full, then short frames of
       class 6. Second part: class 1 with RESERVED = MAX = 24, class 3 with MAX = 12, class 0
       filling the rest, then a class 2 reservation of 8 written while the pool is full.
     - Each admitted frame and each nocell drop as computed by hand, FREE_CELLS and every
       CELLS_HELD at each stage, DROP_NOCELL per class, and every admitted frame leaving after
       the release.
     - Admission
   * - ``reset_mid_traffic``
     - Reset while the last of twelve 1200-byte frames is in reception and an earlier one is on
       the transmit port. A MAX_FRAME write of 1600 and a 1580-byte frame are queued in reset.
       Then a reset while idle with a start word and an ID read queued.
     - The first APB access and fabric word complete in the first cycle the port is ready, the
       tail of the cut frame counts as orphan words, the frame after it leaves, and every
       counter restarts from zero.
     - Reset, Fabric input
   * - ``line_rate_64``
     - 1200 frames of 60 bytes of one class, back to back at 10 Gb/s.
     - Every gap between consecutive port times is 21 cycles. Prints ``MEASURED line_rate_64``.
     - Wire time, Release instant
   * - ``rate_change``
     - 40 frames of 100 and 61 bytes with the rate changed to 1, 5, 2.5 and 10 Gb/s at the end of
       a frame while others wait, then bursts of four frames after the rate is changed on an idle
       port.
     - The slot period matches the rate at the port time, and no frame starts within the lead
       after a change. A waiting frame starts exactly when the wire of the previous frame is
       free, or 16 cycles later when a change inside the lead cancelled that start. At least one
       start is cancelled and at least three frames are checked at every rate.
     - Transmit output, Wire time
   * - ``apb_errors``
     - Unmapped reads and writes, writes to read-only registers and the operational list window,
       partial strobes, MAX_FRAME out of range, CQF_PAIR with one class twice, CELL_LIMITS over
       512, reserved over max and reservations summing over 512, CLASS_MODE 5 to 7, and the legal
       values next to each.
     - PSLVERR, no change, CONFIG_ERROR, ERROR_ADDR, ``irq_o`` with and without IRQ_ENABLE, and
       write-1-to-clear.
     - Registers
   * - ``apb_list_errors``
     - Invalid ADMIN_LIST_LEN, ADMIN_CYCLE_TIME and ADMIN_BASE_NSEC values, and entries 0 and
       1023 of the admin window with operation 3, intervals below 32 ns and partial strobes.
     - As ``apb_errors``.
     - Gate list registers, Gate list windows
   * - ``reg_reset_values``
     - Every register read after the first reset. Then traffic, a refused access and a new value
       in every writable register, followed by a second reset.
     - Each register equals its reset value after both resets.
     - Registers, Reset
   * - ``release_timing``
     - At each rate, one frame of 60, 61 and 1518 bytes to an idle port.
     - The first word leaves more than 12 and at most 28 cycles after the ``tlast`` word was
       accepted. Prints ``MEASURED release_timing`` for each case.
     - Store and forward, Release instant
   * - ``release_cell_edge``
     - At each rate, one frame of 129, 132, 257 and 260 bytes to an idle port, so the ``tlast``
       word needs a new cell.
     - The first word leaves at most 28 cycles after the ``tlast`` word was accepted. Prints
       ``MEASURED release_cell_edge`` for each case.
     - Store and forward, Admission

Shaper, CQF, modes and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests set classes into CBS, CQF member and gated modes, and the credit and CQF monitors
check them throughout. A window measures a class from its first to its last frame start while
the class stays backlogged, and counts (D + 24) x 8 bits for every frame, however it is cut. Its share of the
port rate is compared with the idle slope, and the test prints ``MEASURED`` with the error and
fails above 0.1%. With the class alone on the port every start follows its credit back to zero,
so 40 frames are enough. With competing classes the error is bounded by hiCredit over the window,
so the bandwidth test runs 10,000 frames.

.. list-table::
   :header-rows: 1
   :widths: 18 32 32 18

   * - test
     - stimulus
     - checks
     - rule
   * - ``cbs_bandwidth``
     - Classes 6, 5 and 4 in CBS at 0.25, 0.15 and 0.10, strict classes 1 and 0 below them, all
       backlogged with frames of 60 to 1518 bytes, for 10,000 CBS frames (1,000 on Icarus).
     - The share of each CBS class within 0.1% of its idle slope, no class starved in the window,
       the credit monitor active throughout.
     - Credit-based shaper and CQF
   * - ``cbs_bandwidth_preempt``
     - As ``cbs_bandwidth`` with preemption active, the CBS and strict classes preemptable and a
       124-byte express frame of class 7 every 2,500 cycles.
     - As ``cbs_bandwidth``, with more fragments than frames.
     - Credit-based shaper and CQF, Preemption
   * - ``cbs_rate_negative_credit``
     - Class 5 at 0.3, backlogged alone. The rate goes 10, 1, 2.5, 5 and 10 Gb/s, each change made
       while the class is in debt, followed by a credit read.
     - 40 frames after each change (10 on Icarus) within 0.1% of 0.3 of the new rate.
     - Credit-based shaper and CQF
   * - ``cbs_rate_large_slope``
     - Class 6 at 0.95, backlogged alone, 10 to 1 to 10 Gb/s in debt, then credit reads at every
       rate.
     - The share within 0.1% of 0.95 of each rate, every credit read matching the machine.
     - Credit-based shaper and CQF
   * - ``cqf_boundary_arrival``
     - Pair 3 (odd) and 2 (even) with 20 us cycles. Around six boundaries, a 1500-byte frame that
       starts 600 ns before the boundary, a 1000-byte frame before it and two short frames after.
     - Every frame leaves in the cycle after the one of its start word, TX_FRAMES per member,
       CQF_OVERRUN 0.
     - CQF
   * - ``cqf_overrun``
     - 2 us cycles, thirty 60-byte frames of the even class in one cycle, where 29 fit the next.
     - CQF_OVERRUN of the even member is 1, 29 frames on time and one a cycle late, and the next
       frame on time again.
     - CQF
   * - ``mode_change_queued``
     - Class 4 strict and backlogged, switched to CBS at 0.25 with frames queued, then back to
       strict.
     - The first frame after the change is charged under CBS, so the credit reads below 0 16
       cycles into it. The share is 0.25 after the change. Before the change and after the return
       to strict the starts are back to back wherever the next frame was stored a selection lead
       before the wire came free.
     - Mode changes
   * - ``mode_change_negative_credit``
     - Class 4 in CBS at 0.25, changed in debt to a slope of 0.4, to gated with CBS with the list
       disabled, and to strict.
     - The new share after each change, the debt kept into gated with CBS, the credit 0 and the
       starts back to back after strict.
     - Mode changes
   * - ``cbs_head_drop_credit``
     - 5 Gb/s, class 5 gated with CBS at 0.2 and class 7 strict and backlogged. A 1,500-byte and a
       100-byte frame of class 5 wait under a list with every gate open, then a list opens class 5
       for 1,000 ns in 10,000 ns and the 1,500-byte frame is dropped at the head.
     - The credit across the drop rises by exactly the increment per cycle while the gate is
       open, and is kept (within one increment) once the gate closes. DROP_NOWINDOW and the fates.
     - Credit-based shaper and CQF, Eligibility
   * - ``cbs_slope_rate_change``
     - Class 5 in CBS at 0.45 sends a 1,500-byte frame at 2.5 Gb/s. During the charge IDLE_SLOPE
       is written to 0.1 in cycle a and the rate falls to 1 Gb/s in a + 2. The credit is read
       every 6 cycles.
     - Between reads, exactly the per-cycle change of the rule in force: 3.6 - 8 bits before the
       change, 0.32 - 8 bits from a + 9 to the end of the charge, 0.32 bits after it. Reads
       within 2 cycles of a change of rule are not paired.
     - Mode changes
   * - ``rate_leave_1g``
     - CBS classes 6 and 5 at 0.3 and 0.2 over strict class 0, all backlogged. The rate goes from
       10 Gb/s to 1 Gb/s and on to 2.5, 5 or 10 Gb/s 1 to 8 cycles later, in all 24 pairs, then
       again with class 0 preemptable. The credit of classes 6 and 5 is read just after each
       change. Then eight resets at 1 Gb/s, each followed by a change to another rate 1 to 8
       cycles after the first clock edge out of reset, and three frames.
     - No assertion of the block fires. The monitor sees 1 Gb/s for exactly the cycles driven.
       The scoreboard, the credit, gate and preemption monitors pass, the credit monitor checks
       bounds, starts and reads, and every frame after a reset leaves. Class 6 keeps 0.3 of the final
       rate (2.5 Gb/s) within 0.1% over 10 frames.
     - Transmit output, Credit rules
   * - ``cbs_remainder_zeroing``
     - Class 1 CBS and preemptable at 0.25 earns credit behind a 1,500-byte express frame sent
       at 2.5 Gb/s, and its only frame (1,500 bytes) is cut once by a 60-byte express frame, at
       10 Gb/s (the rate raised while the express frame is on the wire) and at 2.5 Gb/s.
     - Positive credit while the remainder waits, and the credit after the frame exactly equal to
       the read before it plus the increments less 8 x 1,524 bits.
     - Credit-based shaper and CQF, Resume
   * - ``cbs_preempt_overhead``
     - Class 1 CBS and preemptable at 0.25, three frames queued, the second (1,500 bytes) cut
       once and twice by 60-byte express frames, at 10 and 2.5 Gb/s.
     - The charge of the cut frame, from credit reads in debt before and after it, is exactly
       8 x 1,524 bits.
     - Credit-based shaper and CQF, Preemption
   * - ``config_errors``
     - Refused writes to a running CBS class, to every read-only class register, of CELL_LIMITS,
       MAX_FRAME, CQF_PAIR and the gate list registers and entries, and unmapped accesses.
     - PSLVERR, CONFIG_ERROR, ERROR_ADDR and an unchanged read-back for each, and unchanged
       behaviour: the CBS share, admission under the old reservations, frame checks under the old
       MAX_FRAME and the pair classes still separate.
     - Registers
   * - ``config_reservation_full``
     - Output stalled, the pool filled to 4 free cells, then a reservation of 8 for class 3. Frames
       of classes 0, 3 and 6 follow, and after the release a class 0 burst against the
       reservation.
     - The fate of every frame and every count as worked out by hand from the admission rule.
     - Admission
   * - ``config_drop_nowindow``
     - Class 3 gated with a 1 us window every 10 us. Frames that fit and frames that cannot fit
       the window at 10 and at 1 Gb/s.
     - DROP_NOWINDOW counts each frame that cannot fit, the frames behind it leave, and
       DROP_REMAINDER stays 0.
     - Gate control list, Registers
   * - ``config_list_locked``
     - A 1,024-entry list is installed. While LIST_LOCKED is set during its copy-back, writes of
       ADMIN_GATE_STATES, ADMIN_CYCLE_TIME, admin entry 5 and CONFIG_CHANGE.
     - Each write refused with CONFIG_ERROR and ERROR_ADDR and no change, LIST_DONE after the
       lock, and the same kind of write taken afterwards.
     - Gate list registers
   * - ``reset_cbs_traffic``
     - Reset while a class 6 CBS frame is on the wire and class 5 is in debt, with an IDLE_SLOPE
       write and a start word waiting through the reset.
     - Both complete in the first ready cycle, every CLASS_MODE, IDLE_SLOPE and credit reads its
       reset value, and the slope written in that cycle paces class 6 within 0.1%.
     - Reset, Credit-based shaper and CQF

Preemption tests
~~~~~~~~~~~~~~~~

These tests run with ``PREEMPT_EN`` set and ``mac_verified_i`` high unless a row says otherwise.
Class 1 is the preemptable class and class 6 the express class. A test that uses the gate list
installs it with a base time of 0 and reads the change time back, once to plan its traffic and
once more after 66 us, because the gate model only takes a change time read after the longest
compilation.

.. list-table::
   :header-rows: 1
   :widths: 18 32 32 18

   * - test
     - stimulus
     - checks
     - rule
   * - ``preempt_cut_sizes``
     - At every rate and ``ADD_FRAG_SIZE`` 0 to 3, frames of 119, 120, 123 and 124 bytes plus
       64 x ``ADD_FRAG_SIZE``, each followed by a 60-byte express frame. 10 Gb/s with
       ``ADD_FRAG_SIZE`` 0 is left out because the express frame is stored too late there.
     - The exact fragment sizes. The shortest frame goes out whole, the others are cut at the first
       legal boundary, and one of them leaves a remainder of exactly 60 bytes. The express frame
       starts at the wire-free cycle of the first fragment.
     - Preemption
   * - ``preempt_verified_drop``
     - At 1 Gb/s, ``mac_verified_i`` falls 50 cycles into a 1500-byte preemptable frame, and in a
       second part while its remainder waits behind a 1500-byte express frame.
     - The first frame leaves whole. The remainder goes out as one continuation, and a later frame
       of its class follows it as an express frame.
     - Preemption
   * - ``preempt_status_change``
     - Class 1 turns express while its remainder waits, and class 3 turns preemptable while one of
       its express frames is on the wire.
     - The remainder stays preemptable and the next class 1 frame is express and follows it. The
       class 3 frame on the wire stays express and whole, and the next one is cut.
     - Preemption, Requests that meet
   * - ``preempt_ready_low``
     - At every rate, the express frame's first attempt after a cut and the remainder's first
       attempt are refused. Then 200 mixed frames with ``tx_ready_i`` low in 30 percent of the
       cycles outside fragments.
     - First fragment, express frame and remainder in that order, two refused starts, every frame
       whole. Cuts and refusals both happen in the random part.
     - Transmit output, Preemption
   * - ``preempt_reset``
     - Reset while a frame is preempted and a 1500-byte express frame is on the wire, with a CTRL
       write and a start word queued in reset.
     - Both complete in the first ready cycle, both frames on the port are flushed, the new frame
       leaves express, no continuation follows the reset, and a frame is cut again afterwards.
     - Reset, Preemption
   * - ``preempt_hold_window``
     - At 10 and 1 Gb/s a list of a hold entry of ``HOLD_ADVANCE``, a 3 us window for gated
       class 6 and a release entry, with class 1 kept backlogged with 1500-byte frames.
     - ``HOLD_ADVANCE`` is the blocking bound in ns rounded up and ``RELEASE_ADVANCE`` is 0,
       no preemptable fragment starts in the hold
       or is on the wire when the window opens, and the express frame starts 0 to 2 cycles after
       the window opens. Prints ``MEASURED preempt_hold_window``.
     - Gate control list, Preemption
   * - ``preempt_hold_left``
     - A list with a 40 us hold entry and a 10 us release entry is replaced, 1 us into the hold,
       by a list of plain entries, with four class 1 frames waiting.
     - The frames wait for the change time and the first one starts 0 to 2 cycles after it.
       Prints ``MEASURED preempt_hold_left``.
     - Gate control list
   * - ``preempt_gate_never_reopens``
     - At 1 Gb/s, gated class 1 is preempted just before a list change that closes it in every
       entry, while express frames hold the wire across the change. Gated classes 0 and 2 then
       send six frames.
     - The remainder is abandoned once, its frame is discarded, its cells return and
       ``DROP_REMAINDER`` of class 1 reads 1, and every class 0 and 2 frame leaves.
     - Preemption
   * - ``preempt_express_blocking``
     - At every rate and ``ADD_FRAG_SIZE``, a backlog of uncuttable frames of 119 + 64 x
       ``ADD_FRAG_SIZE`` bytes and then of 1000-byte frames, with 60-byte express frames placed at
       chosen phases of a preemptable start. Icarus runs 10 and 5 Gb/s only.
     - The worst wait behind uncuttable frames equals the bound and the worst wait behind
       cuttable frames does not exceed it. Prints ``MEASURED express_blocking`` per rate and
       ``ADD_FRAG_SIZE``.
     - Preemption
   * - ``preempt_express_prefetch``
     - At 10 Gb/s with ``ADD_FRAG_SIZE`` 0, preemptable class 1 is kept backlogged with 64-byte
       frames while the fabric writes a word every cycle, the rest going to preemptable class 0.
       Forty 60-byte express frames of class 6 arrive at random. Then class 6 is gated to a 2 us
       window in a 20 us cycle, with a hold from ``HOLD_ADVANCE`` before it, and two express
       frames wait for each of eight openings (two on Icarus) with the same load from 3 us before.
     - Every express frame waits at most the wire time of one 68-byte frame less a cycle
       (21 cycles), within the bound, and every opening is met. Prints
       ``MEASURED express_prefetch``.
     - Express blocking bound, Gate control list
   * - ``preempt_random``
     - At every rate, a random ``ADD_FRAG_SIZE``, four preemptable and four express classes, 300
       frames (60 on Icarus), random fabric gaps and ``tx_ready_i`` low in 10 percent of the cycles
       outside fragments.
     - Every frame leaves whole and in order, counters match, and frames are cut at every rate.
     - Preemption, Store and forward

The express blocking wait of a frame is its port time less the port time it gets on an idle port,
both counted from its ``tlast`` word. The idle figure is measured twice at the start of each case
and must not change.

Gate list tests
~~~~~~~~~~~~~~~

These tests put classes into gated mode, set the time of day to 1,000 s and read CHANGE_TIME back
66 us after each CONFIG_CHANGE. An opening is met when a frame that waited on it sends its first
word 0 to 2 cycles after the first cycle whose time of day reaches the opening. Every gated class is
set back to strict before the final drain.

.. list-table::
   :header-rows: 1
   :widths: 18 32 32 18

   * - test
     - stimulus
     - checks
     - rule
   * - ``gate_accuracy``
     - Classes 1 and 5 take turns in a 40 us cycle at each of the four rates. Class 1 frames are
       written into the buffer in the 40 to 80 cycles before class 5 opens. Five openings per
       class and rate (two on Icarus).
     - Every opening is met. Prints ``MEASURED gate_accuracy`` per rate and overall against the
       2-cycle target.
     - Gate accuracy target
   * - ``gate_fit_64``
     - At each rate, class 3 opens for exactly the time a 64-byte frame needs from the first
       selection instant in the window, and later in the cycle for 5 us.
     - A 60-byte fabric frame leaves in the first cycle of the exact window, a 61-byte one waits
       for the wide window.
     - Eligibility
   * - ``gate_long_entries``
     - Class 4 backlogged through windows of 100 us, 1 ms and 250 us, at 10 and then 1 Gb/s
       (a tenth of that on Icarus, with frames of at most 1,237 bytes so that every frame fits the
       10 us window at 1 Gb/s).
     - No byte past a close, and the frame after the last one in each window did not fit. Prints
       the unused tail of each window.
     - Eligibility
   * - ``gate_ext_change``
     - A change time 3 us after a nominal cycle start of a list with a 5 us extension, then a change
       time 4 us into a cycle of a list with a 1 us extension.
     - The stretched cycle keeps class 2 closed until the change time and lets a class 6 frame use
       the extension. A class 2 frame that only fits the uncut cycle waits for the new list.
     - List change
   * - ``gate_step_into_extension``
     - The stretched cycle of ``gate_ext_change`` with a 300-byte class 2 frame waiting in its last
       entry, and a forward step of 3 us that lands 1 us past the nominal end, 2 us before the
       change time, after the swap has begun.
     - The old list keeps its last entry up to the change time, so the class 2 frame leaves within
       the accuracy target of the change time.
     - List change, Time of day
   * - ``gate_time_step``
     - A backward step of 3 us in mid-cycle, a forward step of 6 us with class 2 backlogged, and
       steps of 4.5 us in both directions 10 cycles before a planned start.
     - The reopened window is used no later than 1.5 us and 2 cycles after the step, nothing
       starts in the skipped closed time, the next opening is met, and the planned starts are
       cancelled.
     - Time of day
   * - ``gate_step_lead``
     - Steps of exactly one cycle time, forward and backward, 0 to 6 cycles before the planned
       start of a class 2 frame, so that the gate state at the stepped time is unchanged.
     - The start in the step's own cycle goes ahead, and every start 1 to 6 cycles after a step is
       cancelled and the frame leaves in the same window.
     - Time of day
   * - ``gate_step_range``
     - Steps of 2 us, alternately forward and backward, 0, 1, 2, 12, 25, 26, 27 and 40 cycles
       before the planned start of a strict class 0 frame that waits behind a 1,500-byte frame,
       with the list enabled.
     - The frame starts at its planned cycle for distances 0, 27 and 40. Otherwise it starts at
       the first retry, 16 cycles apart, that lies more than 26 cycles after the step.
     - Time of day, Transmit output
   * - ``gate_time_adjust``
     - Class 3 has a 64 ns and a 640 ns window in a 20 us cycle (256 ns and 2,560 ns at
       2.5 Gb/s), and a 60-byte frame waits for one of them. The time changes by exactly d in one
       cycle, 3 or 5 cycles before the first sample that sees the window open: 3.2 + 7 ns and 1 ns
       before both windows, the four edges of the advance class (209,459 to 209,460 and 209,971 to
       209,972 in 2^-16 ns), the largest adjustment (734,003) and no change. Then class 3 is
       backlogged with 200-byte frames for six cycles at each rate offset of 0, +100 and
       -100 ppm. A 1,500-byte frame of preemptable class 1 meets the largest adjustment 100 cycles
       after its first word. The first two windows are repeated at 2.5 Gb/s. Icarus runs the
       10 Gb/s window cases only (``+quick``).
     - An adjustment cancels the planned start and no frame of any class starts 1 to 26 cycles
       after it. The frame leaves at the first retry, 16 cycles apart, after that, or at the
       opening of the long window when the short one can no longer hold it. An advance leaves the
       planned start alone. Under a rate offset every window starts within the accuracy target and
       its three frames leave back to back. The preemptable frame is cut with its last word three
       cycles after the change, and its remainder leaves 13 cycles after its cancelled planned
       start. The gate model checks every byte against the changed time.
     - Time of day, Yield
   * - ``gate_base_past``
     - A base time 10 s in the past with a 12,345 ns cycle, then a list of 1,024 entries with base
       times 1 us outside and 6 us inside the compile bound plus the change margin, and 1 us
       inside the change margin alone.
     - CHANGE_TIME against the base time, an opening three cycles after the change, and frames
       in 100 ns windows of the long list. The base time inside the margin moves by whole
       cycles.
     - List change
   * - ``gate_copyback``
     - A 1,024-entry list whose entry 0 lasts 32 ns. Admin, window and CONFIG_CHANGE writes 1 us
       after the change time, then the list twice more with an admin write in cycle R - 1 and R.
     - The writes are refused, the list and the operational registers read back, irq_o rises in
       R or R + 1, the write in R - 1 is refused and the one in R accepted.
     - List change
   * - ``gate_copyback_short_early``
     - Two changes to the 1,024-entry list of ``gate_copyback`` (200 us cycle), then two changes
       to a list of its first four entries, with the change time inside a cycle. Verilator only.
     - The short list is installed, an admin entry write whose access phase begins in R - 1 is
       refused and one in R = S + 4 x 4 + 64 is accepted.
     - List change
   * - ``gate_copyback_short_late``
     - As ``gate_copyback_short_early``, after four changes to the 1,024-entry list.
     - The same checks on the four-entry change.
     - List change
   * - ``gate_copyback_short_alone``
     - Four changes to the list of four entries with no long list before them. Two change times
       lie half a clock period off the 3.2 ns grid of the time of day and two lie on it.
     - An admin entry write whose access phase begins in R - 1 is refused and one in R is
       accepted, STATUS shows the lock in R - 2, and irq_o rises in R + 1 or one cycle later.
     - List change
   * - ``gate_last_entry_cut``
     - The last entry cut by the cycle time to 3, 6 and 10 ns, then a list of one 1 us entry
       that closes class 3.
     - Class 2 opening in the cut entry and class 3 opening at the next cycle start are met, a
       1,500-byte class 2 frame leaves under the single entry, and a class 3 frame is dropped and
       counted in DROP_NOWINDOW.
     - Gate control list
   * - ``gate_reset_mid``
     - Reset while class 2 frames wait on a running list, with two reads and a start word in the
       first cycle after it, then a new list.
     - The first accesses complete at once, the list is disabled and its registers are reset, and
       the new list's opening is met.
     - Reset
   * - ``gate_cancel_boundary``
     - A pending change that would cut the next 20 us cycle 17,008 ns in is cancelled 1 to 8 cycles
       before its start (1 and 8 on Icarus), while a frame waits that fits the 62 ns window of
       class 2 exactly from the first instant. A second window of 200 ns keeps it from the head
       drop. A last change is left to run.
     - The cancel is accepted and the frame leaves in exactly that cycle. STATUS shows the last
       change pending and unlocked 200 ns before the swap begins (16,800 ns before the change
       time), locked 200 ns after it, and an admin write then is refused.
     - List change
   * - ``gate_lock_edge_write``
     - A change to the same 20 us list 17,008 ns into a running cycle, once for every write. Writes
       of 0x0044 to 0x005C with the value they hold, and then CONFIG_CHANGE, with the access phase
       in W - 8 to W + 4 (W - 4 to W + 1 on Icarus), W being the first cycle whose sample instant
       lies 16,800 ns or less before the change time. A class 2 frame waits for the next opening.
     - A write before W - 2 is accepted and cancels the change, or for CONFIG_CHANGE replaces it
       with a change time whole cycles later. A write from W - 2 on, where the swap begins, is
       refused and the change goes ahead.
       STATUS, OPER_BASE_NSEC and the frame's opening show which list runs. Prints the first
       refused cycle of each kind.
     - List change
   * - ``gate_lock_last_entry``
     - A change 18 us after the end of a 20 us cycle stretches it, and only class 2 has gates,
       open for 10 us in entry 1 and for 400 ns in the last entry. A 1,000-byte class 2 frame waits
       for the last entry. An admin register write, and then CONFIG_CHANGE, has its access phase in
       L - 4, L - 3 or L - 2, L being the first cycle whose sample instant lies in the last entry
       (admin writes only on Icarus).
     - A write in L - 4 or L - 3 is accepted and drops the extension, and the frame leaves at the
       opening of entry 1 of the next cycle. A write in L - 2 is refused, and the frame leaves
       exactly in L + 13. The gate model finds no byte on the wire while the gate is closed.
     - List change
   * - ``gate_change_on_wire``
     - At 1 Gb/s a 1,500-byte class 0 frame starts, and a change to a list that closes class 0 is
       written right after, with its base time in the past.
     - The change time falls after the frame's wire time. Prints the margin.
     - List change
   * - ``gate_head_drop``
     - Class 5 opens for 1 us per 10 us. A 1,500-byte frame with short frames behind it, then a
       1,000-byte frame that stops fitting when the rate drops to 1 Gb/s.
     - Both long frames are dropped and counted in DROP_NOWINDOW, and the short frames meet their
       openings.
     - Eligibility
   * - ``gate_fit_fraction``
     - A 60 ns window whose first selection instant lies 0.6 ns after the opening, and a 63-byte
       fabric frame that needs 60.0 ns at 10 Gb/s.
     - The frame does not leave in the window. It ends within 3.3 ns of the window, so it is
       dropped and counted in DROP_NOWINDOW.
     - Eligibility
   * - ``gate_fit_window_edge``
     - Sample instants 0.05 ns off the 0.2 ns grid. Class 3 opens for 1,040 ns and class 2 for
       1,042 ns in a 20 us cycle. At each rate a frame that needs exactly 1,040 ns to its FCS in
       each class (1,288, 638, 313 and 118 bytes), each followed by a 60-byte frame.
     - Both long frames are dropped and counted in DROP_NOWINDOW, and each short frame leaves
       within the accuracy target of the opening of its class.
     - Eligibility
   * - ``drop_refill_sender_above``
     - 10 Gb/s. Thirty frames of 60 to 600 bytes each in classes 3 and 4 and a 61, a 1,510 and a
       124-byte frame in class 7 wait under a closed gate. A change to a list that never opens
       classes 3 and 4 and keeps class 7 open, so two classes drop in turn while class 7 sends.
     - Every class 7 frame leaves exactly once and in order, no frame of classes 3 and 4 leaves,
       and DROP_NOWINDOW is 30 in both.
     - Store and forward, Eligibility
   * - ``drop_refill_sender_below``
     - As ``drop_refill_sender_above``, with class 1 sending.
     - As ``drop_refill_sender_above``.
     - Store and forward, Eligibility
   * - ``drop_refill_timing``
     - 2.5 Gb/s. Classes 4 and 3 hold four 700-byte frames and a 100-byte frame each, classes 2
       and 1 twenty 700-byte frames each. A change opens all four for 2,000 ns, too short for
       700 bytes. CELLS_HELD of class 4 is read every other cycle from 24 cycles before the first
       sample t0 of the change.
     - With each class 4 drop sampled 2 to 13 cycles after the one before, starting at t0, every
       drop returns its 6 cells within 12 cycles of its sample and never before it (a read counts
       returns before its access cycle less 3), and the class 4 short frame leaves in t0 + 20 to
       t0 + 64, or later only while the class 3 short frame is on the wire. DROP_NOWINDOW is 4, 4,
       20 and 20. Prints the cycles at which CELLS_HELD fell and both short frames left.
     - Store and forward, Eligibility
   * - ``drop_storm_ports``
     - 10 Gb/s. Four rounds in which six or seven gated classes hold 50 to 56 one-cell frames of
       110 to 128 bytes each, and a change gives them an 80 ns window, so every head is dropped.
       Another class, strict, sends 60-byte frames back to back (a start every 21 cycles, a commit
       every 15) from a phase that moves 0, 7, 13 and 18 cycles between rounds. A fifth round drops
       56 heads in each of the eight classes, with orphan words on the fabric. FREE_CELLS and
       CELLS_HELD of the highest dropping class are read alternately, back to back.
       ``+rounds=N`` runs the first N rounds (Icarus runs one).
     - Drop n of all classes is sampled no earlier than t0 + 2n. The highest dropping class has its
       k-th drop sampled by t0 + 13k. Drop n of all classes is sampled by the smaller of two
       bounds. While j classes hold frames, a drop follows the one before by at most
       max(2, 14 - 2j) samples. Before drop n, at most ten unblocked samples without a drop follow
       each earlier drop of the holding class with the fewest drops. Each read in access cycle a
       shows every cell of those drops whose latest sample is at most a - 16 back in the pool and
       none of a drop whose earliest sample is a or later, with
       the sender's own cells taken from the monitor over a - 4 to a - 1. The sender starts every
       21 cycles wherever its next frame was stored in time. Every dropped frame has fate ``DropUnfit`` and
       DROP_NOWINDOW matches per class. Prints when both reads cleared, when the first cells of the
       highest dropping class came free and the widest gap between falls of its CELLS_HELD.
     - Store and forward, Eligibility, Registers
   * - ``drop_storm_runts``
     - 10 Gb/s, preemption active with ``ADD_FRAG_SIZE`` 3, class 6 preemptable and class 5 express.
       Four rounds. List A opens classes 5 and 6 for 120 us and then holds class 6 alone, which cuts
       a 1,500-byte class 6 frame, so its remainder waits. Classes 0 to 4 and 7 store 40 to 58
       frames of 110 to 128 bytes each, class 5 three of 760 to 1,000 bytes and class 6 three of 240
       to 300 bytes. List C then takes over in the held entry with a 500 ns cycle that opens every
       class for 80 ns, classes 5 and 6 for 120 ns more and class 5 for 150 ns more, so the heads of
       all eight classes are dropped and no legal fragment of the remainder fits. From 150 to 330
       cycles before t0 the fabric sends three preemptable and three express frames in turn, then 9
       express and 21 preemptable frames in random order among 8 bursts of 8 to 16 back-to-back
       runts (two-word frames of 5 to 8 bytes and start words without ``tlast``), and a last burst,
       with up to 2 idle cycles between items. All these frames fit their windows. FREE_CELLS,
       CELLS_HELD of class 7 and the eight DROP_NOWINDOW counters are read in turn, back to back.
       ``+rounds=N`` runs the first N rounds (Icarus runs one).
     - Drop n of all classes is sampled by the bound of ``drop_storm_ports``, taken over classes
       holding 3 to 58 such frames. Each FREE_CELLS read in access cycle a shows every cell of the
       drops whose latest sample is at most a - 16 back in the pool, and the remainder's cells from
       t0 + 7, with the cells of all other frames taken from the monitor over a - 4 to a - 1. It
       also shows no more free cells than if the smallest of those frames had been dropped two
       samples apart from t0 and the remainder's cells had stayed held up to t0 + 3. Class
       7 has drop k sampled from t0 + 2k to t0 + 13k, so its DROP_NOWINDOW shows it from
       t0 + 13k + 5 and not up to t0 + 2k, and its CELLS_HELD shows the return from t0 + 13k + 16
       and not up to t0 + 2k. No counter moves up to t0.
       Between any two complete counter snapshots the added drops fit in the samples from 4 cycles
       before the first read to the last read with no drops in adjacent samples. An express and a
       preemptable fragment end while drops are still pending. Fates are ``DropUnfit``,
       ``Discarded``, ``Left``, ``DropShort`` and ``DropAborted``, DROP_NOWINDOW matches per class
       and DROP_REMAINDER of class 6 counts one per round. Prints when class 7 emptied, the latest
       read that missed a class 7 drop, the tightest FREE_CELLS margin and the densest run of drops.
     - Store and forward, Eligibility, Discard of a remainder, Registers
   * - ``gate_random``
     - Twelve phases (two short ones on Icarus), each with a random link rate, random modes (strict, CBS,
       gated, gated with CBS) and a random list: 1 to 32 entries, one phase with 1,024, intervals
       from 32 ns to 15 us, random gates with hold and release entries, and a cycle time that cuts
       the last entry, stretches it or truncates the list. Base times ahead, some aimed into the
       extension of the running list, and many cycles or 10 s in the past. Cancels by an admin
       write, replacements by a second CONFIG_CHANGE, forward and backward steps of 9 ns to 30 us,
       and rate changes under random traffic on all eight classes with runts among the frames.
       The last three phases make up a cancel, a replacement, a past base time and a step in each
       direction that the seed has not produced by then. CHANGE_TIME is polled from each
       CONFIG_CHANGE until it changes, and read again after the compile bound.
     - Change times, the operational registers and one operational entry after each change,
       STATUS after a cancel, CHANGE_ERRORS, DROP_NOWINDOW equal to the heads the reference
       model dropped, and the monitors on every frame. The drain after each phase fails once no
       frame has left for 400,000 cycles, because a gated class with CBS at a low idle slope and
       1 Gb/s can take longer than that to empty.
       Prints ``MEASURED gate_random`` with the entries run, changes, cancels, steps and frames.
     - Gate control list, List change, Time of day
   * - ``gate_random_steps``
     - The phases of ``gate_random`` with steps in every phase. Once CHANGE_TIME is read back, one
       step while the change is pending, before or after its swap begins, forward to before, at or
       past the change time or backward by up to 30 us. Some backward steps of the steady run land
       up to two cycles (40 us at most) before the change time of the running list. Half the
       phases run with preemption active, random preemptable classes and a random
       ``ADD_FRAG_SIZE``, and the classes take every mode. Preemption is turned on under the list
       of the phase before, which may hold in every entry or leave a short released window, so
       preemptable heads, gated or not, are dropped until the change. When the seed has made no
       pending step after the swap began, or none before it, the third and second last phases
       take a base time ahead and make that kind. They do the same for a pending step past the
       change time.
     - The checks of ``gate_random``, and the preemption monitor on every fragment. Prints
       ``MEASURED gate_random_steps`` with the count of each kind of step.
     - Time of day, List change, Yield
   * - ``gate_pending_replace``
     - A change one second ahead, then the time set back a day. A new CONFIG_CHANGE, then two
       pending changes cancelled by an admin write of a new value and of the same value.
     - The replacing list takes over, and after each cancel STATUS shows nothing pending and the
       running list keeps its openings.
     - List change
   * - ``gate_step_past_change``
     - A change 1 ms ahead to a four-entry 8 us list, then a forward step of about 0.9 ms that lands
       12 new cycles and 500 ns past the change time, with three class 2 frames waiting. Then a
       change to a four-entry 9 us list and a step from 5 cycles before its swap begins to 300 ns
       past its change time. Icarus runs the second step only (``+quick``).
     - STATUS 36 cycles after the step shows the lock and nothing pending, ``irq_o`` rises 0 to 1
       cycles after R = S + 4 x 4 + 64 with S the step cycle, plus at most the 1.5 us resync, and
       STATUS and IRQ_STATUS read back after it. No class 2 frame starts between the step and the
       first opening of the new list, which is met, the third frame meets the second opening,
       and the operational registers show the new list.
     - List change, Time of day
   * - ``gate_step_seconds_rollover``
     - Class 2 open for 3 us in a 12,345 ns or 12,000 ns cycle. Steps of -1, +1, -0.5, +0.75, -2, +1,
       -1.25 and +2.5 s arriving 1, 2, 7, 15, 26, 27, 40 and 60 cycles before a seconds rollover,
       the time set 30 us or 100 us before it. The +1, +0.75 and +2.5 s steps have a change to
       the other cycle pending, 40 us after the landing. Icarus runs the -1, -2 and +2.5 s steps
       (``+quick``).
     - After the resync a class 2 frame stored in a closed stretch meets the next opening of the
       stepped time, twice per step. A pending change still shows in STATUS after the resync and
       has taken over 1 us after its change time. Neither cycle divides a second, so a time one
       second off would miss every opening.
     - Time of day, List change
   * - ``gate_hold_only_window``
     - Preemption active and class 1 preemptable and gated in a 20 us cycle with a 10 us window under
       Set-And-Hold-MAC and a released window of 1 us. A 1,500-byte frame and a 100-byte frame are
       stored while class 1 is closed. Then preemption is made inactive and a second 1,500-byte
       frame is stored.
     - The first long frame never leaves and DROP_NOWINDOW of class 1 reads 1, the short frame meets
       the opening of the released window, and with preemption inactive the second long frame
       meets the opening of the held window. The drop follows the longest released window of a
       preemptable class while preemption is active, which is not yet stated in the interface
       specification.
     - Eligibility, Preemption
   * - ``gate_cancel_lock_edge``
     - A 20 us list with a 20 us extension whose last entry opens class 2 for 1 us after an entry
       that closes every gate, changed to the same list with a change time 17 us past a nominal
       cycle end. ADMIN_GATE_STATES is written
       with its own value with the access phase in E - 4 to E + 2 (E - 4 to E - 1 on Icarus), E
       being the first cycle whose sample instant lies in the last entry. A 1,500-byte class 2
       frame waits for that entry.
     - A write in E - 3 or earlier is accepted and one after E refused. An accepted write cancels the change,
       so the frame waits for the next opening of the old list and the old base stays. A refused
       one leaves the change pending and locked, the frame starts in the extended last entry and
       the new base is taken. The gate model checks that no byte of an accepted case runs past the
       nominal end.
     - List change
   * - ``gate_late_arm``
     - A 20 us list with a 60 us extension opens class 2 for 8 us in entry 1 and for the last
       400 ns, and class 4 in entry 0 only. It is changed to the same list with a change time 50 us
       past a nominal cycle end. CONFIG_CHANGE is placed so that CHANGE_TIME is published from 5
       cycles before to 2 cycles after the cycle in which the executor's instant, two cycles ahead
       of the sample instant, reaches that end (3 to 0 cycles before it on Icarus). Two cancelled
       changes aimed one cycle apart first measure the publication latency. A 1,000-byte class 2
       frame waits for the last entry and a class 4 frame for the change time.
     - A change published at least one cycle before the executor reaches the end extends the
       cycle. The class 2 frame then starts in the extended last entry, after the change was
       published and no later than 30 cycles after CHANGE_TIME reads the new value, plus the
       selection lead, and the class 4 frame meets the opening at the change time. A change
       published later leaves the cycle at its nominal end, where the class 4 frame meets the
       opening of entry 0, and the class 2 frame meets the opening of entry 1 after it.
       OPER_BASE_NSEC follows every change. Some change must be published 3, 2, 1 and 0 cycles
       before the end, and a change whose publication cycle the polls and the latency do not place
       on one side of the limit is not judged. Prints the publication offset of each change.
     - List change
   * - ``gate_double_step``
     - Classes 2 and 5 gated in a 23 us cycle that closes them for the last 3 us, a 194-byte
       class 5 frame waiting there. A step of -4,666 ns in the closed entry, then one of
       -42,952 ns 30 to 60 cycles later that takes the time below a whole second.
     - The class 5 frame leaves no later than the first instant from 1.5 us after the second step
       at which its window holds it, plus 2 cycles, and a frame stored in the next closed entry
       meets the opening.
     - Time of day
   * - ``gate_step_resync_end``
     - The list of ``gate_time_step`` with three 200-byte class 2 frames waiting. A step from 7 us
       into the cycle back to 3 us, measured alone first, then again with a second step of -2 us
       swept from 36 cycles before to 4 cycles after the first release of the lone step, less the
       selection lead (every sixth cycle on Icarus, ``+quick``).
     - The first frame still waiting at the last step leaves within 1.5 us and 2 cycles of it,
       and a frame stored in the next closed stretch meets the opening.
     - Time of day
   * - ``gate_two_forward_steps``
     - Class 2 open from 1 us to 8 us of a 10 us cycle and backlogged with 1,000-byte frames.
       Steps of +3,212 ns and then +12,539, +5,000, +21,000 or +29,800 ns 80, 75, 86 or 90
       cycles later, the second landing 2.6 to 4.8 us before an instant 6 us into a cycle. Each
       pair runs once with a change to the same list pending there, which closes class 2 for
       1 us, and once with none.
     - The first waiting frame leaves no later than the first window from 1.5 us after the second
       step that holds it, plus 2 cycles. The gate model judges every frame against the change,
       the operational registers show the new base, and the next opening is met.
     - Time of day, List change
   * - ``gate_step_during_change_calc``
     - Classes 0 to 3 gated. Changes alternate between a 10 us list that closes them for 9 us and
       a one-entry 3,472 ns list, each with a base time 10 to 60 cycles in the past. The
       publication latency is measured without a step, then a step of +38,414 ns or -38,414 ns
       is swept over 24 points from the cycle after CONFIG_CHANGE to 8 cycles past the
       publication (3 points on Icarus, ``+quick``). CHANGE_TIME is read every other cycle for
       1,500 cycles.
     - CHANGE_TIME takes exactly one new value. It lies at least 18,592 ns after the sample
       instant 64 cycles before the last read of the old value, or 11 cycles after the step if
       the step came before that read and that is later, and less than a cycle time beyond the
       margin after its own read. A step between the two reads is not judged. CONFIG_PENDING
       reads 1 500 ns before the change time and 0 500 ns after it (0 2 us after a step that
       lands past it), and a class 3 frame held by the old list meets the change time.
     - List change, Time of day
   * - ``gate_step_hold_boundary``
     - Preemption active with ``ADD_FRAG_SIZE`` 0, class 0 strict, preemptable and backlogged
       with 1,500-byte frames, class 5 express and gated. A 15,707 ns cycle holds from 1,681 ns
       to 12,270 ns through two Set-And-Hold-MAC entries and a third that carries the hold, and
       opens class 5 only there. Steps forward and back land 100, 300, 449, 600, 747, 900 and
       1,100 ns before the end of the hold with a remainder waiting, and before its start with a
       fragment on the wire and a class 5 frame waiting (449 and 747 ns on Icarus, ``+quick``).
     - The remainder starts no earlier than 12 cycles after the first sample whose instant is
       past the end of the hold, and no later than that or 1.5 us after the step, plus 2 cycles.
       A preemptable fragment that starts after the step ends no earlier than 2 cycles after the
       first sample whose instant reaches the hold start. The hold and the class 5 gate come in
       at the same sample, so the class 5 frame leaves at most 10 cycles after the last word of
       the cut fragment it follows, or 2 cycles after that fragment frees the wire.
     - Time of day, Yield, Resume
   * - ``gate_reenable_locked``
     - 5 Gb/s, classes 1, 3 and 4 gated. The list is enabled with no list installed, and the
       first list (0xFF for 2,170 ns, 0x3D for 1,881 ns, 0xFF for 15,207 ns) is installed 100 us
       ahead with class 1 backlogged with 1,500-byte frames. GATE_CTRL is written 0 from 900 to
       3,500 cycles after LIST_LOCKED rises and 1 from 10 to 300 cycles later, each case from
       reset (two cases on Icarus, ``+quick``).
     - STATUS shows the change pending and locked after enabling again, the gate model judges
       every frame against the list, and the class 1 frame waiting at the first close meets the
       opening 4,051 ns into the first cycle.
     - Gate control list, List change

Cover points
~~~~~~~~~~~~

The cover module ``tul_tb_cover`` counts the points below in every Verilator run. It reads the
ports and the state of the testbench models (reference model, gate list model, credit machines and
encoder model), never a signal inside the design. The monitors run in every test, so a point that
is reached is also checked there. ``make coverage`` prints each point with its hits and fails on a
point or bin with no hit, unless ``dv/coverage/cover_exclusions.tsv`` gives the reason. It also
fails when this table and the cover module do not name the same points. Icarus has no covergroups,
so the points are not counted there.

A point with bins is met when every bin is hit. Frame length is the fabric length, without the FCS.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - point
     - counted when
   * - ``class_at_rate``
     - A frame of each class starts at each of the four link rates (32 bins).
   * - ``frame_length``
     - Frames of 60, 61, 1518 and 2044 bytes start.
   * - ``longest_frame``
     - A frame of MAX_FRAME - 4 bytes is stored, at MAX_FRAME 64, 1522 and 2048.
   * - ``one_byte_over``
     - A frame one byte longer is dropped as too long, at the same three values.
   * - ``drop_reason``
     - A frame is dropped as short, long, bad keep, no cell and aborted (five bins).
   * - ``keep_position``
     - A bad ``s_axis_tkeep_i`` drops its frame on the start, a middle and the last word.
   * - ``reason_order``
     - One word has two or more drop reasons and the frame takes the first in the specification's
       order.
   * - ``dropped_then_cut``
     - A start word cuts a frame that was already dropped, and DROP_ABORTED does not count it again.
   * - ``pool_full``
     - FREE_CELLS reaches 0.
   * - ``class_at_max``
     - A class holds exactly its maximum cells, below 512.
   * - ``class_at_reserved``
     - A class holds exactly its reserved cells, above 0.
   * - ``reservation_while_full``
     - A CELL_LIMITS write is accepted that raises a reservation until it claims every free cell.
   * - ``start_in_first_ready``
     - A start word is taken in the first cycle ``s_axis_tready_o`` is high after a reset.
   * - ``apb_in_first_ready``
     - An APB access completes in the first cycle ``pready_o`` is high after a reset.
   * - ``orphan_after_reset``
     - A word without a start bit arrives after a reset and before any start word.
   * - ``refused_first_word``
     - ``tx_ready_i`` is low on the first word of a fragment.
   * - ``nocell_mixed``
     - A frame is dropped for lack of a cell while at least three classes hold cells.
   * - ``line_rate_run``
     - 100 frames of 60 bytes start in a row, each 21 cycles after the one before, at 10 Gb/s.
   * - ``rate_change_waiting``
     - The link rate changes while frames are stored.
   * - ``rate_change_cancelled_start``
     - A start follows the wire-free cycle by exactly 16 cycles after a rate change in the lead
       before that cycle.
   * - ``rate_change_idle``
     - The link rate changes with no frame stored and the port idle.
   * - ``rate_change_negative_credit``
     - The link rate changes while a class in a CBS mode has negative credit.
   * - ``cqf_boundary_in_frame``
     - The CQF cycle of the pair changes between the start word and the ``tlast`` word of a frame
       of a pair class.
   * - ``gate_opening_met``
     - A frame of a class that follows the list starts within 3 cycles of its gate opening, at each
       link rate (four bins).
   * - ``change_in_extension``
     - A new list takes over at a change time that lies within the cycle-time extension of the old
       list.
   * - ``close_at_64_bytes``
     - A 60-byte frame of a class that follows the list starts with its gate closing within one
       cycle after the time the 64 bytes and preamble need from the selection instant.
   * - ``backward_step_mid_cycle``
     - The time of day steps back within one cycle of the running list.
   * - ``forward_step_backlog``
     - The time of day steps forward while a class that follows the list has frames stored.
   * - ``nowindow_counted``
     - A read of DROP_NOWINDOW returns a count above 0.
   * - ``base_time_past``
     - A list takes over whose base time lies a second or more before its change time.
   * - ``last_entry_cut``
     - A list takes over whose last entry the cycle time cuts short.
   * - ``list_1024``
     - A list of 1,024 entries takes over.
   * - ``pending_cancelled``
     - A pending list change is cancelled.
   * - ``locked_write_refused``
     - A write of ADMIN_GATE_STATES or of CONFIG_CHANGE is refused with PSLVERR.
   * - ``config_change_on_wire``
     - CONFIG_CHANGE is accepted while a fragment is on the wire.
   * - ``cut_size_rate``
     - A preemptable frame is cut at every ``ADD_FRAG_SIZE`` at every link rate (16 bins).
   * - ``remainder_60``
     - The final fragment of a cut frame carries exactly 60 bytes.
   * - ``uncut_longest``
     - An express frame starts at the wire-free cycle of a whole preemptable frame of
       119 + 64 x ``ADD_FRAG_SIZE`` bytes, the longest that may not be cut.
   * - ``fragment_count_wrap``
     - A frame is cut five times, so the fragment count wraps to 0.
   * - ``frame_count_wrap``
     - The preemptable frame count wraps from 3 to 0.
   * - ``verified_drop_mid_fragment``
     - ``mac_verified_i`` falls while a preemptable fragment is on the wire.
   * - ``verified_drop_remainder``
     - ``mac_verified_i`` falls while a remainder waits, with no fragment of it on the wire.
   * - ``status_change_remainder``
     - A CLASS_MODE write changes the preemptable bit of a class while a remainder waits.
   * - ``refused_express_after_cut``
     - The first word of the express frame after a cut is refused.
   * - ``refused_resume``
     - The first word of a continuation is refused.
   * - ``reset_remainder``
     - ``rst_ni`` falls while a remainder waits.
   * - ``cut_for_hold``
     - A cut is followed by the continuation of the same frame, so it was made for a hold.
   * - ``resume_after_express``
     - A continuation follows an express frame.
   * - ``remainder_discarded``
     - The encoder model drops a preempted frame whose remainder never came.
   * - ``remainder_counted``
     - A read of DROP_REMAINDER returns a count above 0.

Preemption unit testbench
-------------------------

Until preemption is tested at the top level, ``make unit UNIT=preempt`` runs the real selection and
preemption controller against stand-ins for the read channels, with the gate state, hold and
``mac_verified_i`` driven directly. Its monitor reassembles every fragment and checks the word
order, ``tx_keep_o``, the sideband rules, the minimum fragment and remainder sizes and the shaper
charge of each fragment. The expected cycles come from the rules of the specification, coded again
in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - case
     - checks
   * - cut sizes
     - Frames of 119, 120, 123, 124 and 600 bytes at four rates with an express frame arriving
       early, mid-frame and too late to cut, a remainder of exactly 60 bytes, and
       ``ADD_FRAG_SIZE`` 1 to 3. Cut point, express start and resume cycle.
   * - express blocking
     - The largest uncut frame started one cycle before the express release instant, at four
       rates and ``ADD_FRAG_SIZE`` 0 to 3. The wait equals the bound and ``HOLD_ADVANCE`` its value
       in ns. Prints ``express wait``.
   * - many cuts
     - A 1500-byte frame cut six times, so the fragment count wraps.
   * - hold
     - Hold ahead of an express window at four rates, hold yield and resume one lead after the
       release.
   * - refused resume
     - ``tx_ready_i`` low at a remainder's planned start. Resume 13 cycles later with every word.
   * - preemption ending
     - ``mac_verified_i`` falling mid-fragment and with a remainder pending, and a status change
       with a remainder pending.
   * - discard, cut before the close, reset
     - Longest window exactly enough and 1 ns short, the same for the released window with the
       longest window left open, a remainder cut at the last boundary before its close, and a reset
       with a remainder pending.
   * - time change on the wire
     - A 1,500-byte frame at 10 Gb/s with the step input held for 14 cycles from its 101st word.
       The remainder leaves 27 cycles after the last word of the cut fragment, because its first
       planned start falls in the cancelled starts.

Register file unit testbench
----------------------------

``make unit UNIT=regfile`` drives the APB port of ``tul_regfile`` and checks every read, refusal and
configuration output against a register model of its own, with a stand-in for the gate list window.
The counter events come from random sources, and the model counts them at the clock edge, so a read
is expected to return the events before its access cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - case
     - checks
   * - counters under random events
     - 2,000 reads of the class counters and ``ORPHAN_WORDS`` while events arrive on every source,
       exact against the model.
   * - every source in every cycle
     - ``TX_FRAMES``, ``DROP_NOWINDOW`` and ``DROP_REMAINDER`` of random classes, one drop counter,
       ``ORPHAN_WORDS`` and all eight ``CQF_OVERRUN`` counters count in every cycle while 1,500
       counter reads run back to back, then 200 more after 600 cycles. Every read is exact, and the
       accumulator assertions hold (Verilator).
   * - reset
     - Counters read 0 right after reset and while the RAM is being cleared, and accesses whose
       setup phase falls in reset complete afterwards.

Not yet written
---------------

These tests wait for their features and are kept out of the regression until then:

- gate list: hold and release entries at the top level
- a preempted remainder discarded for lack of a window, counted in DROP_REMAINDER
- preemption: fragment sizes with every ADD_FRAG_SIZE, yield at the first legal boundary, frame and
  fragment counts, resumption before any other preemptable frame, and express frames blocking
  preemptable ones under hold
- a preemptable frame of class 1 sampled one or two cycles before class 2's frame is cut for an
  express frame: class 2's remainder leaves before any class 1 frame
- a frame of one class starting or cancelled (``tx_ready_i`` low) while the next frame of that class
  waits: each reservation takes the frame then at the head, and no frame leaves twice

Readings of the specification
-----------------------------

Where the specification leaves a detail open, the monitors and tests take this reading:

- ``s_axis_tready_o`` and ``pready_o`` may be low up to and including the third clock edge after
  ``rst_ni`` rises and must be high from the fourth.
- The outputs are first checked low at the second clock edge of the power-up reset. A flop that
  starts from a random value with its reset input already low keeps that value in simulation until
  the next clock edge, although the reset is level-sensitive in silicon. With Verilator's random initial
  state the design shows ``s_axis_tready_o``, ``pready_o`` and ``irq_o`` high at the first edge.
- A MAX_FRAME write that completes in the cycle of a start word applies to that frame, as for the
  cell limits. The tests never place them in one cycle.
- A read of FREE_CELLS, CELLS_HELD or a counter is only compared after 32 cycles without a
  transfer at either port, because the model does not follow the cycles before the access in
  which Registers lets a read count an event either way.
- The link rate of a fragment is taken from the slot period seen on its second word, which must be
  the period of a rate in force between the selection sample and the port time.
- A fragment keeps the wire time of the rate it started with, also when the rate changes while it
  is on the wire.
- A rate change one cycle either side of a selection sample or a planned start is not judged, so
  ``rate_change`` skips the gap check for those frames.
- A refused first word occupies no wire time.
- A frame becomes eligible no earlier than the cycle after its ``tlast`` word, so it never leaves
  within 12 cycles of that word.
- The credit monitor checks hiCredit only where the interference that the specification assumes
  holds. A class in strict, gated or CQF mode ahead of a CBS class that has sent a frame since the
  last reset leaves hiCredit of that class unchecked. So do refused first words at the transmit
  port, a rate change while a fragment of the class is still charged at the old rate, a rise in
  rate while a fragment of any class is on the wire, and a hold that may be in force while a
  preemptable class waits with preemption active, until the credit of the class falls back to 0. Where the order of selection, the lists or a step change the
  bound, the largest bound since the credit was last at most 0 applies.
- The credit monitor keeps the credit as a range where the gate state at the current time is not
  known: from a step to 517 cycles after it (the lead on the time before the step, then the
  closure of up to 1.5 us), and while a change whose CHANGE_TIME has not been read back may be in
  force, from the earliest change time the rules allow less the extension of the running list.
  The range closes when the class is idle with its gate open. hiCredit is checked on its lower
  end, loCredit and the start of a frame on its upper end, and a credit read must fall within it.
- The shaper sees a fragment start in the cycle of ``tx_start_o``. When a backlogged class takes a
  new mode there, the charge that the fragment before it still owes is taken under the new mode
  too. A frame that starts within 64 cycles of the change is not judged by the start check, and the
  credit bounds are not judged in that time.
- A frame of a CBS class is taken to have a head frame from the cycle after its ``tlast`` word.
- CQF_OVERRUN counts once per closing gate, however many frames the member still holds. The tests
  leave one frame behind, where both readings agree.
- CQF cycles are counted at the time of day of each clock cycle, without the selection lead.
- Test frames that must fit a window keep a few cycles of margin, because the window opens between
  two clock edges and the first word may follow it by up to 2 cycles.
- Unaligned APB addresses are not checked.
- An express frame is taken as certainly eligible in the sample of its ``tlast`` cycle plus
  ``StoreLatencyMax``, so the yield check allows the block the rest of that window.
- A cut is made only for an express frame, a hold, or a time step or adjustment seen during the
  fragment. After a refused first word the order of the
  next fragments is free.
- The idle-port check of the reference model is suspended while a remainder is pending. A preempted
  class is masked until the last word of its frame, so a waiting preemptable frame starts 13 cycles
  after that word at the latest when the wire is free by then.
- The operational list is kept while ``GATE_ENABLED`` is 0 and its hold applies again when the list
  is enabled, until a new list takes over.
- An instant within 4 ns of an entry edge is not judged for the hold. A hold release lets a waiting
  preemptable frame start 0 to 2 cycles after the instant, as a gate opening does.
- A preemptable start fragment or a cut is accepted if preemption was active in any cycle from 14
  cycles before it, because the encoder model sees ``PREEMPT_EN`` only when its APB write completes.
- The gate checks compare instants in picoseconds with no tolerance, because the fit rule with the
  fraction of the instant is exact. A fragment whose FCS ends after the close is an error, and the
  idle-port check expects a frame that ends exactly on the close to be sent.
- A ``GATE_CTRL`` write whose access phase completes in cycle a applies to the selection samples
  from cycle a + 1 on, as a ``CLASS_MODE`` write does for the gate control engine. A frame that the
  write makes eligible therefore leaves no earlier than cycle a + 13. The idle-port check does not
  judge a class in the samples up to cycle a of a write that changes ``GATE_ENABLED`` or its mode.
- The sample instant is the 1588 time at the ports, whose fraction is truncated to 2^-16 ns, plus
  exactly 12 x 3.2 ns. Where a change time lies on the 3.2 ns grid of the time of day, the
  instant that reaches it in ps falls a few fs short of it, so S and the cycle in which the swap
  begins are one cycle later than a count in ps gives.
- A change of the time of day that arrives in cycle s is seen for the yield in cycle s + 1, after
  it is registered, so a preemptable fragment on the wire ends with the word presented in
  s + 3 when a cut is legal there.
- A change is classed by the difference of the 1588 inputs of two cycles in 2^-16 ns, with the
  fraction as the ports carry it. The gate model lets a byte stray by the excess over 3.2 ns (plus
  1 ps of rounding) for a fragment that starts in the cycle of an adjustment or is on the wire at
  it, and judges no such fragment at a step.
- The retry after a cancelled start counts 16 cycles from the planned start, also when the
  cancel comes from an adjustment.
- The response to an admin write from 16,800 ns before the change time until the copy-back ends
  is not predicted unless a test sets it. The gate model does not predict the earlier lock from
  the start of the last entry of a cycle that the change extends, so a test that writes in such a
  cycle must set the response itself. It gives the monitors the instant from which the lock may
  be set (``set_early_lock``), and the monitors then take the response as it comes.
- In a cycle that a change extends, the lock begins one cycle after the first sample instant in
  the last entry, at the latest. Let E be the first cycle whose sample instant lies in that entry.
  Read with the executor's instant, two cycles ahead of the sample as for the lock 16,800 ns
  before the change time, LIST_LOCKED reads 1 from E - 1, and read with the sample instant from
  E + 1. The first instant in the entry can also be one cycle off our count at a grid edge. A
  write whose access phase is in E - 2 to E may therefore be accepted or refused, one in E - 3 or
  earlier must be accepted and one in E + 1 or later refused.
- A forward step past the change time is taken to start the copy-back in the step cycle, which is
  then S. The step meets the start of the copy-back, so R may move out by up to the 1.5 us resync.
- CHANGE_TIME is compared from 66 us after CONFIG_CHANGE on. An earlier read is not judged.
  The preemption monitor also takes the pending change time only from such a read, so it leaves
  the hold unjudged from CONFIG_CHANGE until then, also where the test read the new value earlier.
- The copy-back tests accept ``irq_o`` seen high in R or R + 1 of the monitor's cycle count. The
  specification places the rise in R + 2. The offset between the monitor's count and the
  specification's cycle numbering has not been worked out for this check, so it is not an exact
  check of that cycle.
- The reference model drops a head frame that fits no window as soon as it is at the head. The
  exact cycle of the drop is not compared, only the fate, the counter and the cells after a quiet
  time.
- The block judges a head on the window of the list in force at the sample instant, 12 cycles
  ahead of the model's swap, and drops it a few cycles after it is stored. Where the list in force
  and the pending one disagree about a head, the model leaves the verdict open from 100 cycles
  before the change time, from CONFIG_CHANGE until CHANGE_TIME is read back, and for 116 cycles
  after a swap made by a step. An open head is taken as dropped when a later frame of its class
  leaves, or when the new list has run for four of its longest cycles plus 100 us without sending
  it. It is not judged by the idle-port check while it is open. The count of DROP_NOWINDOW still
  has to match.
- During the resync after a step the preemption monitor takes the hold state of the last sample
  before the step, and from the first sample fed by the new time up to 480 cycles later it
  judges the hold only where that state and the hold of the new time agree, because the end of
  the resync is only bounded. The samples still fed by the time before the step are not judged.
- The old list is cut or stretched by the change time alone, whichever cycle the CONFIG_CHANGE fell
  in. The directed tests write the change well before the cycle that ends at the change time.
- The specification does not say what happens when the change time is only published after the
  nominal end of the cycle that it would extend. This happens with a base time in the past, whose
  change time lies about 18.6 us after CONFIG_CHANGE, when ``OPER_CYCLE_EXT`` is longer than that.
  The gate model takes the publication from the first read of CHANGE_TIME that differs from the
  value the register held before, or else from the read after the compile bound (the bound itself
  when no step came in between). When the sample instant of that read is at or past the nominal
  end, the model accepts a fragment that keeps its gate under either reading: the cycle extended
  to the change time, or the cycle ending at its nominal end and the next one cut at the change
  time. A change seen published earlier must extend the cycle. ``gate_random`` and
  ``gate_random_steps`` poll CHANGE_TIME after every CONFIG_CHANGE until it changes, so the
  allowance there is at most one read pair (about five cycles) wider than the rule. Fragments
  from ``OPER_CYCLE_EXT`` before the earliest change time on wait for CHANGE_TIME to be read back.
- A step that arrives in cycle s is seen for the yield in cycle s + 1, when it has been
  registered, so a preemptable fragment on the wire must end at the first legal word presented in
  cycle s + 3 or later.
- A fragment that starts in the cycle a step arrives in, or which is on the wire at a step, is not
  judged by the gate checks, because the specification lets such a frame start or finish under a
  closed gate.
- A fragment selected before the sample of cycle a + 2, where a is the access cycle of the
  CLASS_MODE write that made its class gated, is not judged by the gate checks, because the gate
  control engine takes the mode at once and may close the gate under that frame (Mode changes).
- The specification does not say which list is in force when a backward step lands before the
  change time of the operational list. We take it that the operational list stays in force, with
  its cycles counted from its base time by whole cycle times in both directions, because the list
  before it is gone from the block. Only ``gate_random_steps`` makes such steps.
- A step while a change is pending keeps the change time. The old list runs up to it with its last
  cycle cut or extended by the change time as usual. A forward step past the change time puts the
  new list in force at the stepped time, whether or not the swap had begun, and a backward step
  after the swap has begun does not undo it, so the new list takes over at the change time.
- A change whose CHANGE_TIME is published after the last instant at which the lock may begin in
  a cycle that it extends is taken to lock at once, since the lock is then overdue. The time left
  of a gate open to the nominal end counts on the change from 30 cycles after the publication,
  the later of the two instants the List change section gives.
- The specification leaves the length of the closure after a step open, up to 1.5 us, and the
  credit monitor therefore checks the credit of a gated with CBS class only as a range there (see
  above).
