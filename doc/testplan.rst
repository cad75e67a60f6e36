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
     - At the instant the selection used (the time of day 12 cycles before the port time plus
       12 x 3.2 ns), the gate of the class is open and (8 + D + 4) byte times fit before it
       closes. With the list disabled every gate is open. The check follows the operational
       list once a list change has been written and its change time read back.
     - Gate control list, Eligibility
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
       The sideband is held through a fragment and, while preemption is inactive, every fragment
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

Cover points
~~~~~~~~~~~~

We count a feature as covered when a test reaches it and checks the result:

- every class at every link rate, and frames of 60, 61, 1518 and 2044 bytes
- the longest legal frame and one byte over at three MAX_FRAME values
- each drop reason, keep on the start, middle and last word, and the reason order at one word
- a frame already dropped and then cut by a start word (counted once)
- the pool full, a class at its MAX, a class at its RESERVED, and a reservation raised while full
- a start word and an APB access in the first ready cycle after reset, and an orphan tail
- a refused first word (``random_traffic``, ``buffer_full``)
- nocell drops under random traffic
- back-to-back 64-byte frames at full line rate
- a rate change while frames wait (with a cancelled start) and while the port is idle

Not yet written
---------------

These tests wait for their features and are kept out of the regression until then:

- gate list: list change with a base time in the past and in the future, a change written while one
  is pending, a frame that does not fit before its gate closes, cycle time extension, time steps,
  and hold and release entries
- CBS bandwidth: long-run rate of each CBS class against its idle slope, credit limits and credit
  reads
- CQF: alternation of the pair with the gate list and CQF_OVERRUN
- CBS credit bounds as a monitor on CREDIT_LO and CREDIT_HI reads
- preemption: fragment sizes with every ADD_FRAG_SIZE, yield at the first legal boundary, frame and
  fragment counts, resumption before any other preemptable frame, and express frames blocking
  preemptable ones under hold
- time steps inside the lead, which cancel a planned start
- a preemptable frame of class 1 sampled one or two cycles before class 2's frame is cut for an
  express frame: class 2's remainder leaves before any class 1 frame
- a frame of one class starting or cancelled (``tx_ready_i`` low) while the next frame of that class
  waits: each reservation takes the frame then at the head, and no frame leaves twice
- head drop: a frame longer than every window of its class at the current rate is counted as
  ``DropNoWindow`` and never leaves, and the frames behind it leave; the same after a rate drop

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
  transfer at either port, because the latency from a port event to the register is not given.
- The link rate of a fragment is taken from the slot period seen on its second word, which must be
  the period of a rate in force between the selection sample and the port time.
- A fragment keeps the wire time of the rate it started with, also when the rate changes while it
  is on the wire.
- A rate change one cycle either side of a selection sample or a planned start is not judged, so
  ``rate_change`` skips the gap check for those frames.
- A refused first word occupies no wire time.
- A frame becomes eligible no earlier than the cycle after its ``tlast`` word, so it never leaves
  within 12 cycles of that word.
- Unaligned APB addresses are not checked.
