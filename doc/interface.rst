Tullow-TSN interface specification
==================================

Tullow-TSN is the egress scheduler of one Ethernet port. Frames arrive from the switch fabric on a
32-bit AXI4-Stream, are stored whole in a 64 KiB cell buffer, and leave on a 32-bit stream toward the
MAC merge encoder. Eight traffic classes compete for the port under strict priority, a time-aware
gate list, a credit-based shaper per class, a CQF queue pair and the frame preemption rules. This
note gives what is seen at the ports and registers, and every rule that a testbench needs to predict
the block. The internal units are described in the design notes.

We count frame sizes the way Ethernet does, with the FCS. Fabric frames carry no FCS, so a fabric
frame of 60 bytes becomes a 64-byte frame on the wire. "Length" below always means fabric bytes
(data bytes without the FCS), and ``MaxFrame`` is in frame bytes.

One clock, ``clk_i``, runs at 312.5 MHz (3.2 ns). At 10 Gb/s the port moves exactly one 32-bit word
per cycle. All ports are synchronous to ``clk_i``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock, 312.5 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - fabric word valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - fabric ready, low only in reset
   * - ``s_axis_tdata_i``
     - in
     - 32
     - fabric data, byte 0 of the word in bits 7:0
   * - ``s_axis_tkeep_i``
     - in
     - 4
     - byte enables
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last word of a frame
   * - ``s_axis_tuser_i``
     - in
     - 4
     - bit 3 start of frame, bits 2:0 traffic class
   * - ``ptp_sec_i``
     - in
     - 48
     - IEEE 1588 seconds
   * - ``ptp_nsec_i``
     - in
     - 30
     - IEEE 1588 nanoseconds, below 10^9
   * - ``ptp_frac_i``
     - in
     - 16
     - fraction of a nanosecond, 2^-16 ns
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``
     - out
     - 1
     - APB4 ready, low in reset and during list window wait states
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``mac_link_rate_i``
     - in
     - 2
     - link rate: 0 is 1 Gb/s, 1 is 2.5 Gb/s, 2 is 5 Gb/s, 3 is 10 Gb/s
   * - ``mac_verified_i``
     - in
     - 1
     - preemption verified by the MAC merge sublayer
   * - ``tx_valid_o``
     - out
     - 1
     - transmit word valid, high only in slot cycles
   * - ``tx_ready_i``
     - in
     - 1
     - encoder ready
   * - ``tx_data_o``
     - out
     - 32
     - transmit data, byte 0 in bits 7:0
   * - ``tx_keep_o``
     - out
     - 4
     - byte enables
   * - ``tx_last_o``
     - out
     - 1
     - last word of a fragment
   * - ``tx_express_o``
     - out
     - 1
     - fragment belongs to an express frame
   * - ``tx_start_o``
     - out
     - 1
     - first fragment of a frame (start SMD)
   * - ``tx_frame_cnt_o``
     - out
     - 2
     - frame count modulo 4 of a preemptable frame
   * - ``tx_frag_cnt_o``
     - out
     - 2
     - fragment count modulo 4 of a continuation fragment
   * - ``tx_final_o``
     - out
     - 1
     - last fragment of a frame (FCS rather than mCRC)
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set

Reset
-----

The block has one clock domain and one reset. ``rst_ni`` is asserted asynchronously and released
through a two-stage synchronizer. Reset empties every queue, returns every cell to the free pool,
clears every counter, disables the gate list (every gate open), restores the register defaults and
drops any frame in reception or transmission. While the block is in reset:

- ``s_axis_tready_o``, ``pready_o``, ``tx_valid_o`` and ``irq_o`` are low.
- No transfer is accepted on any port.

``s_axis_tready_o`` and ``pready_o`` rise within 3 cycles after ``rst_ni`` rises. A fabric word or
an APB access in the first cycle in which they are high is handled like any other. An APB access
that is in progress when the reset ends (its setup phase fell in reset) completes as a normal access
after reset, with ``pready_o`` low for one extra cycle while it is decoded. Words of a frame
that was cut by the reset arrive without the start bit and are discarded (see below).

Fabric input
------------

A transfer happens in a cycle where ``s_axis_tvalid_i`` and ``s_axis_tready_o`` are both high.
``s_axis_tready_o`` is high in every cycle outside reset. The block never stalls the fabric, also
not when the buffer is full.

Bit 3 of ``s_axis_tuser_i`` marks the first word of a frame, and bits 2:0 give its traffic class,
which is sampled on that word only. The start bit makes the stream self-synchronizing:

- A word with the start bit always begins a new frame. If the previous frame had not ended with
  ``tlast``, that frame is dropped with reason ``aborted``, unless it was already dropped for another
  reason.
- A word without the start bit while no frame is in progress is discarded and counted in
  ``ORPHAN_WORDS``. This happens after a reset that cut a frame.

Frame checks
~~~~~~~~~~~~

Every word but the last must have ``tkeep`` 4'b1111. The last word must have 4'b0001, 4'b0011,
4'b0111 or 4'b1111. The length of a frame is 4 x (words - 1) plus the number of ones in the last
``tkeep``. A frame is dropped and counted against its class when:

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - reason
     - condition
     - detected at
   * - ``keep``
     - a ``tkeep`` value not allowed above
     - the word that carries it
   * - ``long``
     - length + 4 > ``MaxFrame`` (the value in force at the start word)
     - the first word past the limit
   * - ``nocell``
     - a cell is refused (see admission)
     - the word that needed the cell
   * - ``short``
     - length < 60
     - the ``tlast`` word
   * - ``aborted``
     - a start word arrives before ``tlast``
     - the new start word

A frame has one reason, the first one detected. Where two are detected at the same word the order
is ``keep``, ``long``, ``nocell``, ``short``. The rest of a dropped frame is consumed and discarded,
and its cells return to the free pool.

Admission
~~~~~~~~~

The buffer has 512 cells of 128 bytes. A frame takes one cell for each started 128 bytes, so the
words with index 0, 32, 64 and so on within the frame each need a cell. Per class c, software sets a
reservation R[c] and a maximum M[c], and the block keeps H[c], the cells held by frames of class c
that are being received, queued or transmitted, and F, the free cells. A cell for class c is granted
when

- F >= 1, and
- H[c] < R[c], or H[c] < M[c] and F > U, where U is the sum over every other class d of
  max(0, R[d] - H[d]).

The decision for a word accepted in cycle a uses the counts that include every transfer at both
ports in the cycles before a, and the limits written by APB accesses that completed in cycle a or
earlier. A cell granted for a word counts from the next word on. The cells of a frame are returned
when its final word is transferred at the transmit port, or when it is dropped at the fabric port.
These rules make every admission decision exact, so a testbench can predict every drop.

The class of a frame is its queue. For classes of the CQF pair the queue is chosen at the start
word (see CQF below).

Store and forward
~~~~~~~~~~~~~~~~~

A frame becomes eligible for transmission no later than 16 cycles after its ``tlast`` word is
accepted (``StoreLatencyMax``). Frames of one class leave in the order their ``tlast`` words were
accepted. A dropped frame never leaves. When a frame starts, the frame behind it in its class is
ready to start no more than 11 cycles later, whatever the other classes send or drop, so the frames
of one class can leave back to back at every link rate.

A queued frame can also be removed without being sent, by a head drop (see Eligibility) or by the
transmit path discarding a preempted remainder. Its cells return to the free pool in one step and
its data is not read again. A frame dropped at the head of its class is hidden from selection from
the second cycle after the sample that dropped it, and its cells are free no more than 12 cycles
after that sample. The cells of a discarded remainder are free in the cycle after the transmit path
ends it.

Transmit output
---------------

The block sends fragments. An express frame, or any frame while preemption is not active, is one
fragment. The words of a fragment are transferred in slot cycles. The first word's cycle S is the
fragment's port time, and word i of the fragment is presented in cycle S + i x P, where P is the
slot period of the link rate in force for the fragment.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - ``mac_link_rate_i``
     - rate
     - slot period P (cycles)
     - wire units per cycle
   * - 3
     - 10 Gb/s
     - 1
     - 40
   * - 2
     - 5 Gb/s
     - 2
     - 20
   * - 1
     - 2.5 Gb/s
     - 4
     - 10
   * - 0
     - 1 Gb/s
     - 10
     - 4

``tx_valid_o`` is high exactly in the slot cycles of a fragment and low in every other cycle.
``tx_data_o``, ``tx_keep_o`` and ``tx_last_o`` are meaningful when ``tx_valid_o`` is high.
``tx_keep_o`` is 4'b1111 except on the last word of a frame, and ``tx_last_o`` marks the last word
of a fragment. ``tx_express_o``, ``tx_start_o``, ``tx_frame_cnt_o`` and ``tx_frag_cnt_o`` are held
from the first to the last word of the fragment. ``tx_final_o`` is read with ``tx_last_o``, because
a preemptable fragment can still be cut after its first word has left. It is 1 on every word of an
express fragment, and on a preemptable fragment it is 0 on every word but the last word of its
frame.

The encoder must hold ``tx_ready_i`` high in every slot of a fragment after its first word. The block
asserts this rule and its behaviour is undefined otherwise. If ``tx_ready_i`` is low in the cycle of
a fragment's first word, that word is not transferred, ``tx_valid_o`` falls in the next cycle, and
the frame is not started. It stays at the head of its queue and is selected again, and the block
may choose a different frame. The link rate is sampled when a fragment starts and held for it.

A planned start is also cancelled when ``mac_link_rate_i`` changes between the selection sample and
the planned start. After a cancellation the frame is selected again, and when it is still the
chosen frame and the wire is free its first word leaves exactly 16 cycles after the cancelled
planned start. A cancelled remainder of a preempted frame is sampled again in the next cycle, so it
leaves exactly 13 cycles after the cancelled start when its gate, the hold and the fit still allow
it and the wire is free.

Wire time
~~~~~~~~~

We count wire time in units of a tenth of a byte time. A fragment of D data bytes occupies the wire
for (8 + D + 4 + 12) x 10 units from its port time: preamble and SMD, data, FCS or mCRC, and the
interframe gap. The encoder adds the preamble, SMD, FCS or mCRC and gap, and none of them appear at
this port. The wire drains the per-cycle units of the table above. The next fragment may start in
the first cycle at or after the instant the wire becomes free, and a fraction of a cycle is not
carried over. At 10 Gb/s a 64-byte frame (60 fabric bytes) therefore occupies exactly 21 cycles,
and a 61-byte fabric frame 22. Every fragment of a preempted frame pays the 24 bytes of overhead
again, and a fragment cut short occupies the wire only for the bytes it carried.

Release instant and selection lead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Selection samples the queues, the gates and the shapers every cycle and looks ahead by the
selection lead of ``TxLeadCycles`` = 12 cycles. A frame chosen from the sample of cycle t is
released with its first word at exactly cycle t + 12. The gate state and time left that the sample
uses are those of the instant t + 12 x 3.2 ns. The block releases a frame in the first cycle at which
the wire is free and a frame was eligible 12 cycles earlier. When frames are waiting and the link is
idle, the first word therefore leaves 12 cycles after the frame became eligible.

Eligibility
~~~~~~~~~~~

A class's head frame is eligible when, at the transmit instant:

- its gate is open,
- its shaper allows it (classes in a CBS mode only),
- for a preemptable class while preemption is active, no hold is in force,
- it fits: (8 + D + 4) byte times from its port time end no later than the instant its gate closes.
  With the exact time left T (see Gate state and time left) and q tenths of a ns per byte at the
  link rate (8, 16, 32 and 80 at 10, 5, 2.5 and 1 Gb/s), the frame fits when (D + 12) x q <= T.

Among eligible classes the highest class number wins (class 7 has the highest priority). Express
and preemptable classes are chosen separately when preemption is active.

A head frame that no window of its class can hold is dropped, so that it does not block the frames
behind it. At the selection sample of cycle t, the head frame of class c with D fabric bytes is
dropped when all of these hold:

- (D + 12) x q > 10 x W - 33, where W is the window of class c in ns as the gate engine reports
  it for that sample (saturated at 2^18 - 1) and q is taken at the link rate of cycle t,
- the frame is not eligible at t, was not eligible at the sample of cycle t - 1, and was not the
  candidate chosen from the sample of cycle t - 2,
- its class has no reserved frame and had no start or cancelled start in the three cycles before t.

The window is the longest window of the class (see Gate state and time left), which is saturated
for a class that is not gated. While preemption is active a preemptable class is judged on its
released window (preemptable as ``CLASS_MODE.PREEMPTABLE`` reads, also before the transmit path
takes a write of it) instead, whether it is gated or not, because such a frame can only start where no
hold is in force. A preemptable head frame that is longer than its released window is dropped and
counted like any frame that fits no window, so no head frame waits forever. This includes a class
that is not gated under a list whose every entry is under a hold. While the gate list is disabled
every window is saturated and nothing is dropped.

The 3.3 ns taken off the window is one time advance of up to 3.2039 ns (see Time of day), rounded
up to a tenth of a ns. The first sample instant of an opening can fall that far after it, so a frame
that is kept fits at a sample of every opening of its window, whatever the phase of the time of
day. A frame that ends within 3.3 ns of its window is dropped, also where the phase would let it
fit.

At most one frame is dropped at a sample, the highest class first. A drop at the sample of cycle t
blocks every class at the sample of cycle t + 1, and at t + 2 the highest class that still meets
the conditions above is dropped. The drop is reported in cycle t + 1 with reason
``DropNoWindow`` and counted against class c. The frame behind it is judged from a sample between
t + 2 and t + 12. The requests that can meet a head drop are settled as follows:

- A reservation never takes a frame that is being dropped. A frame in the two selection stages or
  reserved is not dropped, and a class is not eligible in the cycle after its drop.
- A commit of the class's next frame in the same cycle queues behind the dropped frame. It becomes
  the head once the drop has removed it and is judged on its own length from then on.
- An abort or a fabric drop only returns cells of a frame in reception. The free pool takes an
  abort, a return from each read channel and a head drop in the same cycle.
- A rate change counts from the sample in which the new rate is seen. A frame dropped at a low rate
  stays dropped if the rate rises again.

Sideband
~~~~~~~~

An express frame is sent with ``tx_express_o`` = 1, ``tx_start_o`` = 1, ``tx_final_o`` = 1 and
both counts 0. A preemptable frame is sent with ``tx_express_o`` = 0 and the counts below, also
when it is not cut.

.. list-table::
   :header-rows: 1
   :widths: 28 14 30 28

   * - fragment
     - ``tx_start_o``
     - ``tx_frame_cnt_o``
     - ``tx_frag_cnt_o``
   * - first fragment of a frame
     - 1
     - frame count
     - 0
   * - first continuation
     - 0
     - frame count
     - 0
   * - each later continuation
     - 0
     - frame count
     - previous + 1, modulo 4

The frame count is 0 after reset and advances by one, modulo 4, after the last word of every
preemptable frame and after every discarded remainder. ``tx_final_o`` is 1 on the last word of the
fragment that ends the frame.

Time of day
-----------

``ptp_sec_i``, ``ptp_nsec_i`` and ``ptp_frac_i`` carry the time of the port's time-sync unit. The
block converts them to a 64-bit nanosecond count. The time advances every cycle by about 3.2 ns.
The change d from the inputs of one cycle to those of the next is counted in units of 2^-16 ns,
where 3.2 ns is 209,715.2 units and a seconds field that advances by one adds 10^9 ns. Every change
falls in one of three classes:

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - change d, in 2^-16 ns
     - class
     - rule
   * - 209,460 to 209,971
     - advance
     - within ``AdjustToleranceFrac`` = 256 units (1/256 ns) of 3.2 ns
   * - 0 to 209,459, or 209,972 to 734,003
     - adjustment
     - not an advance, and at most 3.2 ns plus ``StepThresholdNs`` = 8 ns
   * - below 0, or above 734,003
     - step
     - negative, or larger than 3.2 ns plus 8 ns

The gate state of the sample of cycle t is computed from the inputs of cycle t - 15 plus
27 x 3.2 ns. While the time only advances, this is the time that the inputs will carry in cycle
t + 12, the release instant of the sample, to within 27/256 ns (105 ps). A time-sync unit that
corrects its rate by up to 1,200 ppm stays within the advance class, and a rate offset r leaves an
error of 86.4 ns x r at the release instant (8.6 ps at 100 ppm). While the gate list is disabled,
neither an adjustment nor a step has any effect on transmission.

A change arrives in cycle s when cycle s is the first cycle in which the 1588 inputs carry it.
While the list is enabled, an adjustment or a step that arrives in cycle s cancels every planned
start in cycles s + 1 to s + 26, whatever the class, and makes a preemptable fragment on the wire
yield (see Yield), because those frames were selected on the time before the change. A write that
clears ``GATE_ENABLED`` and completes in cycle a ends this cancellation for the frames chosen from
the sample of cycle a on. A planned start in cycle s itself is not cancelled, and that frame starts. The change is registered at the
end of cycle s, while the first word of a start in cycle s is presented in that same cycle, so this
one cycle cannot be closed.

An adjustment causes no resync. The gates keep following the list, and the samples of cycles s to
s + 14 still show the state of the time before the adjustment, while those from cycle s + 15 on
follow the adjusted time. The hold state follows in the same way.

A step makes the block find the entry in force at the new time (the cycle start follows from the
base time by whole cycle times, in both directions, so the list in force also runs before its own
change time). Gated classes read closed from the first sample instant after the step until at most
1.5 us after it, and then follow the list from the new time. The time left of every sample in which
they are open again counts on a pending change. Before the first list is installed a step leaves
the gates on ``ADMIN_GATE_STATES``, except that with a change pending they may read closed for up to
1.5 us.

The hold state does not follow the new time during this resync. From the first sample instant
after the step it stays as it was in the last sample before the step, for every class, gated or
not. The hold of the entry found comes into force in the first sample in which the gated classes
follow the list again. A step that arrives during the resync of an earlier step starts the resync
again. The gated classes then read closed until at most 1.5 us after the later step, and the hold
state stays as it was before the earlier step.

A step voids two things that were decided on the time before it, and nothing else:

- The time left of every sample before the first sample instant after the step. A gate that such
  a sample reported open can close at that instant, whatever time left it reported.
- The frames released on that time. Planned starts in cycles s + 1 to s + 26 are cancelled as
  above, a frame already on the wire finishes if it is express, and a preemptable fragment on the
  wire yields.

The frame started in cycle s and an express frame on the wire are the only cases in which a byte
can leave while its gate is closed. Each adjustment that arrives from cycle s to the end of such a
frame can move its bytes by up to |d - 3.2 ns| past the close or ahead of the opening, which is at
most 8 ns.

Gate control list
-----------------

The list, its change flow and its timing follow IEEE 802.1Q, clause 8.6.9. While ``GATE_ENABLED``
is 0 (the reset state) every gate is open and a gate never closes. Classes in strict or CBS mode
see their gate open at all times. Classes in CQF, gated, and gated with CBS mode follow the
operational list when it is enabled. When the list is enabled before any list has been installed,
those classes keep the ``ADMIN_GATE_STATES`` value of that moment until the first change. When it
is enabled while a change is pending, they read closed until their time left counts on that
change, which takes at most 1.5 us.

A ``GATE_ENABLED`` write that completes in cycle a acts on the samples from cycle a + 2 at the
latest when it disables the list. After an enabling write the samples up to that of cycle a + 7
may show the earlier state, and the gated classes may then read closed for up to 1.5 us while the
entry in force is found. A time change that arrives within three cycles of the write may act as
with the list enabled or disabled.

An admin entry holds the gate states of the eight classes, an operation and an interval in
nanoseconds. The operations are SetGateStates (0), Set-And-Hold-MAC (1) and Set-And-Release-MAC
(2). An interval below ``MinIntervalNs`` = 32 ns and operation 3 are refused when written. Entry i
starts at the sum of the intervals before it, counted from the cycle start. The entry that reaches
the cycle time is cut there and is the last entry of the cycle, and the last entry of the list is
stretched to the cycle time.

Gate state and time left
~~~~~~~~~~~~~~~~~~~~~~~~

Selection sees, for every class and the instant of its sample, the gate state, the time left and the
longest window:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - value
     - definition
   * - open
     - the gate state of the class in the entry in force at the instant
   * - time left
     - ns from the instant until the gate of an open class next closes under the operational list,
       taking a pending change into account (see below), saturated at ``TimeLeftMax`` = 262,143
       ns. It is 0 for a closed gate and ``TimeLeftMax`` for a class that is not gated or while
       the list is disabled.
   * - fraction
     - ceil(10 x f), where f is the part of the instant below its whole ns, in ns, so 0 to 10. It
       is 0 for a closed gate and for a class that is not gated.
   * - exact time left
     - T = 10 x time left - fraction, in tenths of a ns. Every close falls on a whole ns, so T is
       the time from the instant to the close rounded down to a tenth of a ns.
   * - longest window
     - the longest time the class is open without a break in one cycle of the operational list,
       where a window that is open across the end of the cycle counts together with its
       continuation at the start of the next. It is saturated at ``TimeLeftMax`` and is
       ``TimeLeftMax`` for a class that is never closed, for a class that is not gated, while the
       list is disabled and before the first list is installed. It changes with the list at the
       change time.
   * - released window
     - the longest time from the start of an entry in which the class is open and no hold is in
       force to the next close of its gate, joined across the end of the cycle like the longest
       window. The close may fall in a held entry. It is 0 when the class is open only in held
       entries, ``TimeLeftMax`` for a class that is never closed and open in some entry without
       a hold, and otherwise saturated and switched like the longest window. A class that is not
       gated counts as open in every entry and still sees the hold, so while the list is enabled
       its released window is 0 when every entry of the operational list is under a hold, and
       ``TimeLeftMax`` otherwise. It is ``TimeLeftMax`` while the list is disabled and before the
       first list is installed.

The fit rule of selection and the cut before a close use the exact time left. A head frame that
cannot fit the longest or the released window of its class at the current link rate, as given
under Eligibility, is dropped from the head of its queue and counted, so that one frame never
blocks its class.

The hold state is a property of each entry, carried cyclically from the last hold or release entry
that runs in a cycle (released if there is none). Entries after the one that reaches the cycle time
never run, so their operations have no effect on the hold. The hold state is loaded at every entry
start, at a list change and in the first sample that follows the list again after a time step
(see Time of day), and cleared when the list is disabled.

List change
~~~~~~~~~~~

Software writes the admin list and ``ADMIN_GATE_STATES``, ``ADMIN_LIST_LEN``,
``ADMIN_CYCLE_TIME``, ``ADMIN_CYCLE_EXT`` and the base time, then writes ``CONFIG_CHANGE``. The
block then compiles the admin list and computes the change time:

- For a list of 1,024 entries the compile and the change time take at most 66 us (about 20,600
  cycles) while the executor and the list windows compete for the list RAM.
- The change time is the base time if that is no earlier than 18,592 ns after the sample instant
  at the end of this calculation. The margin is the wire time of a frame of 2,048 bytes at 1 Gb/s
  (16,544 ns) plus 2,048 ns to load the new list. An earlier base time moves forward by whole cycle
  times to the first instant that is not earlier. ``CHANGE_ERRORS`` counts the change when the base
  time was in the past while a list was running, when the change time is published, so a change
  cancelled before then is not counted. A frame admitted under the old list can therefore
  never run through a gate that the new list closes.
- Let p be the first cycle in which ``CHANGE_TIME`` reads the new change time. A step that arrives
  (see Time of day) in cycle s <= p - 2 makes the block take its sample of the time again, in cycle
  s + 11 or later, and after a seconds step only once the time is valid again. The change time is
  therefore computed on the time after the step, and it is published at most 136 cycles after that
  sample. A step that arrives in cycle p - 1 or later leaves the published change time as it is,
  and is handled as a step while a change is pending (see below). ``CHANGE_TIME`` keeps its
  previous value until the change time is published.
- ``CONFIG_PENDING`` is set from ``CONFIG_CHANGE`` until the change time.

The old list runs its cycles as usual until the first cycle, starting at s, for which the change
time c satisfies c - s <= ``OPER_CYCLE_TIME`` + ``OPER_CYCLE_EXT``. That cycle ends at c, so the
cycle that contains c is truncated there, or the cycle before it is extended to c when c falls
within ``OPER_CYCLE_EXT`` of that cycle's end. A cycle is extended only when ``CHANGE_TIME`` is
published at least three cycles before the first cycle whose sample instant is at or past the
nominal end of that cycle, because the executor ends a cycle on its own instant, which runs two
cycles ahead of the sample, and needs one cycle to compare the change time with the cycle. A change
published later leaves that cycle at its nominal end, and the next cycle ends at c. The new list
starts its first cycle at c. From 30
cycles after ``CHANGE_TIME`` is published, the time left of a class whose close falls at or after c
is the time to c plus the time the class stays open without a break from the start of the new
list. In a cycle that is
extended to c the last entry runs until c, so a class that is open without a break to the nominal
end of that cycle closes at or after c. This includes a class that opens only in the last entry.
Its time left counts on this from the third cycle after ``LIST_LOCKED`` is set. Before that it is
the time left under the old list with the cycle ending at its nominal end, because the change can
still be cancelled. A sample instant at or past the nominal end can come before that third cycle
only when the change time is published shortly before the nominal end. In such a sample a gate of
the last entry reads open with that time left while its close under the old list lies ahead,
because the gate is open up to that close whether the change is cancelled or not. The other gates
of the last entry read closed in that sample, except those whose close falls at or after c.

The swap begins, and ``LIST_LOCKED`` reads 1, two cycles before the first cycle whose sample instant
lies 16,800 ns or less before the change time (the wire time of a 2,048-byte frame at 1 Gb/s plus
256 ns), because the executor decides it on its own instant, which runs two cycles ahead of the
sample. In a
cycle that the change extends it begins earlier, one cycle after the first sample instant in an
entry with a gate that stays open to the nominal end of the cycle, and at the latest two cycles
before the first cycle whose sample instant lies in the last entry, or 14 cycles after
``CHANGE_TIME`` is published when that is later. From then on the change can no
longer be cancelled, because a frame that was found to fit on the strength of the change could
still be on the wire.
``LIST_LOCKED`` stays set until the release cycle, and in that
time the new operational list is copied back into the admin bank, so that the admin list reads back
what software wrote. Let S be the first cycle whose sample instant is at or after the change time,
and L the ``ADMIN_LIST_LEN`` of the change. The release cycle is exactly R = S + 4 x L + 64:

- ``LIST_LOCKED`` reads 0 from cycle R. ``IRQ_STATUS.LIST_DONE`` reads 1 from cycle R + 1, so
  ``irq_o`` rises in cycle R + 2 when the interrupt is enabled.
- Writes to 0x0044 to 0x005C, to the admin list window and of ``CONFIG_CHANGE`` are refused
  (``PSLVERR``) while ``LIST_LOCKED`` is set. The lock is checked in the access phase, so a
  register write whose access phase is in cycle R - 1 is refused, and one in cycle R is accepted.
- A time step during the copy-back can delay the copy-back, because the list is then read to find
  the entry in force, and R then follows the end of the copy-back.

A step while a change is pending keeps the change time, and the change takes effect at the first
sample instant at or after it. No entry of either list is run after the fact:

- A step that lands at or past the change time, or less than 1,024 ns before it, makes the swap at
  once. The entry of the new list in force at the new time is found as after any step. S is then
  the cycle of the first sample instant after the step, and R follows from it as above. The swap
  begins by cycle S if it had not begun, so until then ``CONFIG_PENDING`` and ``LIST_LOCKED`` can
  read as before the step, and a write that is taken before the swap begins cancels the change as
  usual.
- A step that lands earlier places the old list at the new time, and the old list runs up to the
  change time with its last cycle cut or extended as usual. A swap that has begun is not undone by
  such a step, so ``LIST_LOCKED`` stays set and the change can no longer be cancelled. When the
  step lands in the extension of that last cycle, a cancel places the old list again as a step
  does, so its gates can read closed for up to 1.5 us after the cancel. After a
  step the lock follows the rule above from the end of the resync, so it can rise up to 1.5 us after
  a step that lands inside the margin, and a write before then cancels the change as usual.

While a change is pending and its swap has not begun, every accepted write to 0x0044 to 0x005C or
to the admin list window cancels the change (``CONFIG_PENDING`` clears), also when it writes the
value the register already holds. A new ``CONFIG_CHANGE`` in that time replaces the pending change
with the admin values then in force. A cancel restores the old list's own cycle boundaries at once.
The lock is checked, and the cancel or replacement is taken, in the access phase of the write (for
the admin list window, in its first access cycle). A write in the last cycle in which
``LIST_LOCKED`` reads 0 therefore cancels or replaces the change, and a write in the first cycle in
which it reads 1 is refused.

While ``GATE_ENABLED`` is 0 the change is made at the change time, ``LIST_LOCKED`` rises only then,
and a write before it cancels the change.

The gate list engine is described with its own tests in the design notes, and the known-issues
list in the README says which of its features are built.

Preemption
----------

Preemption is active in a cycle when ``CTRL.PREEMPT_EN`` was 1 and ``mac_verified_i`` was high in
the cycle before (``STATUS.PREEMPT_ACTIVE``). While it is active, classes with ``PREEMPTABLE`` set
are chosen by a selector of their own and their frames may be cut into fragments. While it is not
active every class goes through the express selector and nothing new is cut. A new frame whose
first word leaves in cycle S is sent express if preemption was not active in cycle S - 1, whichever
selector chose it. The fragment rules follow IEEE 802.3br.

Fragment sizes
~~~~~~~~~~~~~~

A cut falls on a 4-byte word boundary of the frame. A non-final fragment carries at least
60 + 64 x ``ADD_FRAG_SIZE`` data bytes (64 + 64 x ``ADD_FRAG_SIZE`` with its mCRC), and a cut is
legal only where the rest of the frame keeps at least 60 data bytes. A frame of fewer than
120 + 64 x ``ADD_FRAG_SIZE`` fabric bytes is therefore never cut. With ``ADD_FRAG_SIZE`` = 0 a
120-byte frame is cut only into 60 + 60, and 119 bytes is the largest frame that is never cut.

A fragment takes ``ADD_FRAG_SIZE`` as it was in the cycle before its first word. Software should
change it only while ``CTRL.PREEMPT_EN`` is 0, because a remainder whose cut before the close was
planned under the old value keeps its planned size. The plan of a cut before the close in the
sample of the cycle in which an ``ADD_FRAG_SIZE`` write completes may use either value.

Yield
~~~~~

A preemptable fragment on the wire yields when, in a cycle c after its first word, one of these
holds while preemption is active:

- an express frame was eligible in the selection sample of cycle c - 2,
- a hold is in force at the transmit instant of cycle c (the hold input is seen 12 cycles ahead of
  its instant, like the gates),
- a time step or adjustment arrived (see Time of day) in cycle c - 1 or earlier during the
  fragment (the cycle of its first word included).

The fragment then ends with the first word presented in cycle c + 2 or later at which a cut is
legal, counted from the first cycle c in which the condition held. If there is no such word the
fragment runs to the end it was planned with. A fragment is cut by a yield at most once. A cut
never moves a word that has already been taken from the read channel, which is why the earliest
last word is the one presented two cycles after the decision.

An express frame that was eligible in the sample of cycle t leaves, if it is still eligible then,
in the first cycle at or after t + 12 in which the wire is free, counting the cut fragment only up to its new end. The reserved
express frame always goes ahead of a remainder and of a new preemptable frame.

Resume
~~~~~~

The frame's class is masked from both selectors in every sample from the cycle after the yield
decision to the
cycle of the frame's last word (X), and no other preemptable frame is reserved from those samples.
A new preemptable frame therefore comes from the sample of cycle X + 1 or later and leaves no
earlier than X + 13, so it never passes the next frame of the remainder's class. The rest of the frame
(the remainder, R bytes) waits off the wire from the second cycle after the last word of the cut
fragment. In every sample t while it waits it is a candidate when, at the instant t + 12:

- the gate of its class is open,
- no hold is in force, if preemption is active,
- it fits whole, 8 + R + 4 byte times from the port time ending no later than the gate closes, or,
  if preemption is active, a cut before the close is legal.

A cut before the close sends F = min(4 x floor((B - 12) / 4), 4 x floor((R - 60) / 4)) bytes, where
B = floor(T / q) is the number of whole byte times in the exact time left, and is legal when F is at least the minimum non-final fragment. The candidate leaves
at exactly t + 12 when the wire is free by then and no express frame takes that slot. A remainder
therefore leaves no earlier than 14 cycles after the last word of the fragment before it. Each
resumed fragment can itself be cut again by a yield.

Remainders need no credit, because credit only decides when a frame starts.

Preemption ending and status changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

If preemption stops being active while a frame is preempted, its remainder is still sent as
continuation fragments (``tx_express_o`` = 0), with no yield and no cut before the close, so it
waits until it fits whole. The hold does not apply to it then. It goes before any other frame of its
class, because the class stays masked until the remainder's last word.

A write of ``CLASS_MODE.PREEMPTABLE`` takes effect in the transmit path only when the class has no
frame reserved, on the wire or preempted. Until then a frame of that class offered by the other
selector is refused each cycle, and while it is refused that selector offers no other class. In
the sample of the cycle after the class's last word either status may apply.

A sample taken while preemption is inactive offers a preemptable class as express. When that class
has a frame reserved on the preemptable channel, on the wire as a preemptable fragment or
preempted, the express candidate is refused so that it cannot pass that frame, and while it is
refused that selector offers no other class. It does not leave at the instant given under Yield. It still counts as an eligible express frame for the
yield, so a preemptable fragment on the wire can be cut for it. The frame is offered again from a
later sample, and after a cut only once the remainder has ended.

Discard of a remainder
~~~~~~~~~~~~~~~~~~~~~~

A waiting remainder is discarded when, in a sample t, the window that the head drop uses for its
class (see Eligibility, 0 when the gate never opens) cannot hold the shortest legal next fragment
at the link rate of that sample. The shortest fragment is
60 + 64 x ``ADD_FRAG_SIZE`` bytes when preemption is active and R >= 120 + 64 x ``ADD_FRAG_SIZE``,
and R bytes otherwise. It fits when (8 + bytes + 4) x q <= 10 x W - 33, with W the window in ns.

The discard takes effect in cycle t + 2. The read channel drops the rest of the frame and its cells
return to the free pool, the class's ``DROP_REMAINDER`` counter counts it, the frame count advances,
and the class is unmasked one cycle later. No continuation of the frame follows, and the encoder
must treat the next start fragment as abandoning the incomplete frame.

Express blocking bound
~~~~~~~~~~~~~~~~~~~~~~

The longest wait of an express frame behind preemptable traffic comes from the largest frame that
cannot be cut, 119 + 64 x ``ADD_FRAG_SIZE`` fabric bytes, which holds the wire for
(143 + 64 x ``ADD_FRAG_SIZE``) x 10 units with its overhead and one interframe gap. Rounded up to
whole cycles as the output rounds, this is W = ceil((143 + 64 x ``ADD_FRAG_SIZE``) x 10 / u) for u
wire units per cycle.

The block's fixed decision latency is -1 cycle. A preemptable frame reserved in the same cycle as an
express candidate loses to it, so the blocking frame starts no later than one cycle before the
express frame's release instant (sample + 12). The wait, from the release instant to the express
frame's first word, is therefore at most B = W - 1 cycles, and this worst case is reached when the
largest uncut frame starts exactly one cycle before the release instant.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - ``ADD_FRAG_SIZE``
     - 1 Gb/s
     - 2.5 Gb/s
     - 5 Gb/s
     - 10 Gb/s
   * - 0
     - 357
     - 142
     - 71
     - 35
   * - 1
     - 517
     - 206
     - 103
     - 51
   * - 2
     - 677
     - 270
     - 135
     - 67
   * - 3
     - 837
     - 334
     - 167
     - 83

``HOLD_ADVANCE`` reads ceil(B x 3.2) ns for the link rate and ``ADD_FRAG_SIZE`` of the cycle before.
A hold that takes effect that long before an express window lets the last preemptable fragment
clear the wire, gap included, by the window's start. ``RELEASE_ADVANCE`` reads 0, because the hold
is evaluated at the transmit instant and a preemptable frame can start at the instant its release
takes effect.

Credit-based shaper and CQF
---------------------------

Every class has a credit machine after IEEE 802.1Q, clause 8.6.8.2. It is active in CBS and in
gated with CBS mode. Credit is kept in bits as a 40-bit two's complement number with 20 fraction
bits, and it reads 0 in every other mode. ``IDLE_SLOPE`` holds the idle slope f as a fraction of
the port rate, so the slopes rescale with the link rate and f can never exceed the port rate.

Credit rules
~~~~~~~~~~~~

The increment is 32f, 16f and 8f bits per cycle at 10, 5 and 2.5 Gb/s, and 3.2f bits at 1 Gb/s,
rounded to the nearest 2^-20 bit. In every cycle, for a class in a CBS mode:

- While its gate is open at the current time, the credit rises by the increment of the current
  rate if the class has a frame queued, is being charged for a fragment, or has negative credit.
  A preempted remainder counts as a queued frame from the cycle after the cut up to the cycle in
  which the last word of its frame is sent.
- Every fragment is charged 8 bits per data byte. The first fragment of a frame, which is the
  whole frame when it is not cut, is also charged the frame's 24 bytes of overhead (preamble and
  SMD, FCS or mCRC, and the gap). The 24 bytes that every continuation fragment adds are a
  consequence of preemption and are not charged (IEEE 802.1Q, clause 8.6.8.2 e). A frame of
  1,500 data bytes cut once is therefore charged 8 x 1,524 = 12,192 bits.
- A fragment whose first word is transferred in cycle S is charged from cycle S + 2, at 32, 16, 8
  or 3.2 bits per cycle for the rate it was sent at, until its charge is complete. The charge of
  a first fragment ends with its wire time, and that of a continuation fragment 24 byte times
  earlier. Together with the rise this gives sendSlope = idleSlope - portTransmitRate.
- A fragment that is cut while it is sent keeps its pace and is charged as if it had started with
  its length after the cut.
- While the gate is closed the credit does not rise. The charge of a fragment on the wire goes on,
  which happens only after a time step or adjustment.
- When the gate is open, the class has no frame queued, is not being charged and started no
  fragment, new or remainder, in this cycle or the cycle before, positive credit is set to 0. Negative credit keeps
  rising.
- The credit saturates at -2^19 and 2^19 - 2^-20 bits and never wraps.

A class whose head frame is being dropped still has a head frame in these rules while another frame
is queued behind it, so a head drop alone never zeroes its credit.

A class in a CBS mode is shaper-eligible in the sample of cycle t when C + 13 x g - R >= 0, where C
is its credit in cycle t - 1, g the increment of the rate in force in cycle t - 2 (0 if the gate
was closed in cycle t - 1), and R the charge still owed for its own fragment on the wire. This is
the credit at the release instant t + 12 when the gate stays open. A class in any other mode is
always shaper-eligible, and a preempted remainder needs no credit.

Credit bounds
~~~~~~~~~~~~~

With D = ``MAX_FRAME`` - 4, the largest fabric frame, the credit of a class never falls below

  loCredit = -(8 x (D + 24) + 13 x 32 x f) bits.

The first term is the charge of the largest frame. It is the same whether or not the frame is cut,
because only the first fragment is charged for overhead. A remainder needs no credit, but no new
frame of the class can start before it ends, so one frame is charged at a time. The second term is
the lead: a frame can start with credit down to -13 x 32 x f when its gate closes inside the lead
and reopens by the release instant. The IEEE 802.1Q value maxFrameSize x sendSlope /
portTransmitRate would also count the credit earned while the frame is sent. We leave it out,
because a frame that runs under a closed gate after a time step or adjustment earns none.

Credit rises above 0 only while the class has a head frame or a preempted remainder that waits with
its gate open. The upper bound therefore depends on the interference that the class sees. The
classes ahead of a class are those with a higher number and, while preemption is active, every
express class ahead of every preemptable one, whatever their numbers. We assume:

- no class in strict, CQF member or gated mode ahead of it, because such a class can hold it off
  without limit and the credit then saturates,
- for a preemptable class while preemption is active, no hold in force while it waits, for the
  same reason,
- at most one frame of a class behind it already on the wire when it becomes eligible or its gate
  opens,
- no rise of the link rate while it waits behind a frame on the wire, because that frame keeps the
  wire time of its own rate and so holds the wire for more than its bits at the new rate,
- the classes in CBS modes ahead of it, which are limited by their own credit.

A frame of D fabric bytes holds the wire for W = 32 x ceil((D + 24) / 4) bit times, because its
last fragment occupies the wire up to the end of the slot of its last word. The interference of
class c is, as in IEEE 802.1Q Annex L,

  I = W + 13 x 32 + the sum over the CBS classes d ahead of c of (W + hiCredit[d] / (1 - f[d])) bits,

and in CBS mode hiCredit = f x I bits.

In gated with CBS mode the head frame can also wait for a fit, and it can do so in more than one
window. A window is an open stretch of the class's gate in the operational list, joined across
the end of the cycle, and its length is counted in bits at the port rate. A window of at least
I + F bits, with F = 8 x (D + 12), always lets a waiting head frame start, because the frame is held
off for at most I and then fits. A shorter window can pass without a start. The head frame
therefore waits at most through the rest of one window (less than I + F), then through a run of
short windows, and then for I in the window in which it starts:

  hiCredit = f x (2 x I + F + S) bits,

where S is the largest total length of consecutive short windows of the class. Around a list
change or a time step the run of the old list or time can join that of the new one with a cut
window between them, so S is then the sum of both runs plus I + F. A class whose windows are all
short has no upper bound. One frame time of waiting for a fit is not a bound, because a head frame
held off by a lower frame at the opening of a window too short for the rest waits through that
whole window and then through the interference of the next one.

Neither upper bound covers a preemptable class while preemption is active. Its preempted remainder
counts as queued, so its credit also rises while express frames hold the remainder off, after its
head frame has already waited up to I, and I does not count that wait.

The lower bound is the subject of a proof for four classes by k-induction at depth 1
(``formal/credit_bounds``), for every rate, mode, gate, head and remainder sequence and any mix of
fragments that follows the selection contract: a new frame starts 12 or 13 cycles after a sample in
which its class was eligible, and every fragment but the last carries at least 60 data bytes. The
README gives the outcome of the last run. The proof treats a cut fragment as one started with its
cut length, which the shaper unit testbench checks. The upper bound is not proved. The shaper unit
testbench checks it for the highest CBS class with no strict class above it, and the top-level
credit monitor for every CBS class wherever the assumptions above hold.

CQF
~~~

``CQF_PAIR`` names the odd and the even class of the pair. Both must be in CQF member mode, so that
their gates follow the operational list. A write with ``ENABLE`` set and ``ODD`` equal to ``EVEN``
is refused. While ``ENABLE`` is set, a frame whose start word carries the odd or the even class is
queued as follows:

- It goes to the member whose gate is closed at the current time in the cycle its start word is
  transferred (the CQF receive phase).
- If both gates are open or both closed in that cycle, it goes to the member chosen in the last
  cycle in which exactly one gate was closed. This choice is kept in every cycle while ``ENABLE``
  is set, with or without frames.
- If no such cycle has occurred since reset, the frame stays in its own class.

A member's frames leave while its gate is open. If a member class still has a head frame in the
cycle its gate closes at the current time, ``CQF_OVERRUN`` of that class counts 1. A frame that
started before the close has left the head by then, so every count is a frame that misses its CQF
cycle. The closed reading after a time step is such a close.

Mode changes
~~~~~~~~~~~~

A write of ``CLASS_MODE`` or ``IDLE_SLOPE`` whose access phase completes in cycle a is applied by
each unit at its own frame boundary:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - takes the new value
   * - shaper
     - at the end of the first cycle b >= a + 1 (a + 9 for ``IDLE_SLOPE`` at 1 Gb/s) in which no
       fragment of the class is being charged, or in which the shaper sees a fragment of the
       class start. A class that sends back to back therefore changes at its next fragment start,
       and that fragment is charged under the new mode. The start of a remainder is such a cycle
       too, because a remainder needs no credit. When the class enters or leaves a CBS mode
       the credit reads 0 in cycle b + 1 or in cycle b + 2 (which one is free) and follows the
       rules from then on. The shaper holds the increment of one rate only, so a
       change of the link rate before b already takes the new ``IDLE_SLOPE``, with the same
       delays. A change to 1 Gb/s in cycles a + 1 to a + 8 takes the old slope's 1 Gb/s
       increment, and the credit rises by the new slope's from cycle a + 9.
   * - gate control engine
     - ``MODE`` from cycle a + 1 for the gate at the current time and from the selection sample of
       cycle a + 2, with no boundary. A class that leaves a gated mode sees its gate
       open at once.
   * - enqueue
     - does not read the mode. A ``CQF_PAIR`` write applies to start words from cycle a + 1.

Because the gate control engine takes the mode at once, a change into a gated mode while a frame of
the class is reserved or on the wire can close its gate under that frame. Software should make
that change while the class has no frames queued or while ``GATE_ENABLED`` is 0.

Registers
---------

The register file is an APB4 slave. Plain registers answer without wait states, and accesses to the
gate list windows take wait states. A read or write of an unmapped address, a write to a read-only
register, a write with ``pstrb_i`` other than 4'b1111, and every invalid write named below return
``PSLVERR``. They change nothing, set ``IRQ_STATUS.CONFIG_ERROR`` and record the address in
``ERROR_ADDR``. Unused bits read 0 and are ignored on writes. Counters are 32 bits wide, read only,
wrap modulo 2^32 and are cleared by reset. A counter counts its event up to three cycles after the
word or cycle that causes it. A counter read returns every event counted before its access cycle,
and an event counted in the access cycle is counted after the read. Events of several
counters in one cycle are all counted, also when one of the counters is being read. A read does
not clear a counter, and a write to a counter is refused like any write to a read-only register.
A read of ``FREE_CELLS`` or ``CELLS_HELD`` counts every cell granted or returned before cycle
a - 3, where a is its access cycle, none from cycle a on, and each one in between either way.
``pprot_i`` is ignored.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 50 12

   * - offset
     - name
     - access
     - fields
     - reset
   * - 0x0000
     - ``ID``
     - RO
     - 0x54534E31
     - 0x54534E31
   * - 0x0004
     - ``CTRL``
     - RW
     - [0] ``PREEMPT_EN``
     - 0
   * - 0x0008
     - ``STATUS``
     - RO
     - [0] ``CONFIG_PENDING``, [1] ``LIST_LOCKED``, [2] ``MAC_VERIFIED``, [5:4] ``LINK_RATE``,
       [6] ``PREEMPT_ACTIVE``, [7] ``GATE_ENABLED``
     - 0
   * - 0x000C
     - ``IRQ_STATUS``
     - RW1C
     - [0] ``LIST_DONE``, [1] ``CONFIG_ERROR``
     - 0
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - [0] ``LIST_DONE``, [1] ``CONFIG_ERROR``
     - 0
   * - 0x0014
     - ``ERROR_ADDR``
     - RO
     - [15:0] address of the last refused access
     - 0
   * - 0x0018
     - ``MAX_FRAME``
     - RW
     - [11:0] frame bytes with FCS, valid from 64 to 2048
     - 1522
   * - 0x001C
     - ``ADD_FRAG_SIZE``
     - RW
     - [1:0]
     - 0
   * - 0x0020
     - ``CQF_PAIR``
     - RW
     - [0] ``ENABLE``, [6:4] ``ODD``, [10:8] ``EVEN``, invalid if ``ENABLE`` is set and
       ``ODD`` equals ``EVEN``
     - 0
   * - 0x0024
     - ``FREE_CELLS``
     - RO
     - [9:0]
     - 512
   * - 0x0028
     - ``HOLD_ADVANCE``
     - RO
     - [15:0] ns
     - 
   * - 0x002C
     - ``RELEASE_ADVANCE``
     - RO
     - [15:0] ns
     - 
   * - 0x0030
     - ``ORPHAN_WORDS``
     - RO
     - counter
     - 0

``irq_o`` is registered, and it is high in the cycle after one in which ``IRQ_STATUS &
IRQ_ENABLE`` is not zero. ``STATUS.LINK_RATE`` and
``STATUS.MAC_VERIFIED`` show the inputs.

Gate list registers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 26 8 44 12

   * - offset
     - name
     - access
     - fields
     - reset
   * - 0x0040
     - ``GATE_CTRL``
     - RW
     - [0] ``GATE_ENABLED``, [1] ``CONFIG_CHANGE`` (write 1 to request, reads 0)
     - 0
   * - 0x0044
     - ``ADMIN_GATE_STATES``
     - RW
     - [7:0]
     - 0xFF
   * - 0x0048
     - ``ADMIN_LIST_LEN``
     - RW
     - [10:0], valid from 1 to 1024
     - 1
   * - 0x004C
     - ``ADMIN_CYCLE_TIME``
     - RW
     - ns, valid when not 0
     - 1000000
   * - 0x0050
     - ``ADMIN_CYCLE_EXT``
     - RW
     - ns
     - 0
   * - 0x0054
     - ``ADMIN_BASE_NSEC``
     - RW
     - [29:0], valid below 10^9
     - 0
   * - 0x0058
     - ``ADMIN_BASE_SEC_LO``
     - RW
     - seconds [31:0]
     - 0
   * - 0x005C
     - ``ADMIN_BASE_SEC_HI``
     - RW
     - [15:0] seconds [47:32]
     - 0
   * - 0x0060
     - ``OPER_GATE_STATES``
     - RO
     - [7:0] the gate of each class at the current time, 1 for a class that is not gated
     - 0xFF
   * - 0x0064
     - ``OPER_LIST_LEN``
     - RO
     - [10:0]
     - 0
   * - 0x0068
     - ``OPER_CYCLE_TIME``
     - RO
     - ns
     - 0
   * - 0x006C
     - ``OPER_CYCLE_EXT``
     - RO
     - ns
     - 0
   * - 0x0070
     - ``OPER_BASE_NSEC``
     - RO
     - [29:0]
     - 0
   * - 0x0074
     - ``OPER_BASE_SEC_LO``
     - RO
     - seconds [31:0]
     - 0
   * - 0x0078
     - ``OPER_BASE_SEC_HI``
     - RO
     - [15:0] seconds [47:32]
     - 0
   * - 0x007C
     - ``CHANGE_TIME_LO``
     - RO
     - ``ConfigChangeTime`` in ns, [31:0], the last change time computed, kept after a cancel
     - 0
   * - 0x0080
     - ``CHANGE_TIME_HI``
     - RO
     - [63:32]
     - 0
   * - 0x0084
     - ``CHANGE_ERRORS``
     - RO
     - [15:0] ``ConfigChangeError`` counter
     - 0

The lock, the release cycle and the cancel rules are given under List change.

Per-class registers
~~~~~~~~~~~~~~~~~~~

Class c has a block of registers at 0x0100 + 0x40 x c.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 52 12

   * - offset
     - name
     - access
     - fields
     - reset
   * - +0x00
     - ``CLASS_MODE``
     - RW
     - [2:0] ``MODE``: 0 strict, 1 CBS, 2 CQF member, 3 gated, 4 gated with CBS (5 to 7 invalid),
       [4] ``PREEMPTABLE``
     - 0
   * - +0x04
     - ``IDLE_SLOPE``
     - RW
     - [19:0] fraction of the port rate, unsigned Q0.20
     - 0
   * - +0x08
     - ``CELL_LIMITS``
     - RW
     - [9:0] ``RESERVED``, [25:16] ``MAX``, invalid if ``RESERVED`` > ``MAX``, ``MAX`` > 512, or
       the sum of ``RESERVED`` over all classes > 512
     - ``MAX`` 512
   * - +0x0C
     - ``CELLS_HELD``
     - RO
     - [9:0] H[c]
     - 0
   * - +0x10
     - ``CREDIT_LO``
     - RO
     - credit [31:0], bits with 20 fraction bits, two's complement
     - 0
   * - +0x14
     - ``CREDIT_HI``
     - RO
     - credit [39:32], sign-extended
     - 0
   * - +0x18
     - ``TX_FRAMES``
     - RO
     - frames whose final word was transferred
     - 0
   * - +0x1C
     - ``DROP_SHORT``
     - RO
     - counter
     - 0
   * - +0x20
     - ``DROP_LONG``
     - RO
     - counter
     - 0
   * - +0x24
     - ``DROP_KEEP``
     - RO
     - counter
     - 0
   * - +0x28
     - ``DROP_NOCELL``
     - RO
     - counter
     - 0
   * - +0x2C
     - ``DROP_ABORTED``
     - RO
     - counter
     - 0
   * - +0x30
     - ``CQF_OVERRUN``
     - RO
     - counter
     - 0
   * - +0x34
     - ``DROP_NOWINDOW``
     - RO
     - counter
     - 0
   * - +0x38
     - ``DROP_REMAINDER``
     - RO
     - counter
     - 0

``TX_FRAMES`` counts frames whose final word was transferred, and the five ``DROP_`` counters
before ``CQF_OVERRUN`` count the reasons of the frame checks. ``DROP_NOWINDOW`` counts head frames
dropped because they cannot fit the longest window of their class (see Gate control list), and
``DROP_REMAINDER`` counts preempted remainders discarded for lack of a usable window (see
Preemption). ``CQF_OVERRUN`` is described under CQF.

Gate list windows
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 26 8 48

   * - offset
     - name
     - access
     - fields
   * - 0x4000 + 8 x i
     - ``ADMIN_ENTRY_CTRL``
     - RW
     - [7:0] gate states, [9:8] operation, 3 invalid
   * - 0x4004 + 8 x i
     - ``ADMIN_ENTRY_INTERVAL``
     - RW
     - ns, valid from 32
   * - 0x6000 + 8 x i
     - ``OPER_ENTRY_CTRL``
     - RO
     - as the admin entry
   * - 0x6004 + 8 x i
     - ``OPER_ENTRY_INTERVAL``
     - RO
     - as the admin entry

The index i runs from 0 to 1023.

An admin entry write is refused while ``LIST_LOCKED`` is set (see List change). The lock is
checked in the first cycle of the access phase, so a write whose access phase begins in cycle R - 1
is refused, and one whose access phase begins in the release cycle R is accepted.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - a cell decision and a return in the same cycle
     - the decision does not see the return (see Admission)
   * - a frame's ``tlast`` and the transmission of the class's head
     - both proceed; the new frame joins the tail of its class
   * - a write of ``CELL_LIMITS`` and a cell decision in the same cycle
     - the decision uses the new limits
   * - a write of ``MAX_FRAME`` during a frame
     - the frame keeps the value in force at its start word
   * - a write of ``CLASS_MODE`` or ``IDLE_SLOPE`` while the class transmits
     - each unit takes the new value at its own frame boundary (see Mode changes)
   * - a counter read and its increment in the same cycle
     - the read returns the value before the increment, and the increment is kept (see Registers)
   * - ``tx_ready_i`` low at a planned start and a frame of higher priority becoming eligible
     - the order is free: either frame may be the next one sent
   * - two frames of different classes eligible in the same sample
     - the higher class number is sent first
   * - an express candidate, a waiting remainder and a preemptable candidate in one cycle with the
       wire free
     - the express frame is reserved, then the remainder, then the new preemptable frame
   * - a hold and a remainder's sample in the same cycle
     - the remainder waits, the hold being in force at its instant
   * - a time step or adjustment and a planned start
     - the start is cancelled when the change arrives 1 to 26 cycles before it (see Time of day)
   * - an admin entry write and the release of the list lock
     - the lock in the first access cycle decides (see Gate list windows)
   * - the data RAM, the list RAM and the link memories
     - internal, with a fixed priority. No access at any port ever waits for them except the
       gate list windows, which take wait states.
