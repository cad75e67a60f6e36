Tullow-TSN design notes
=======================

The block is built from seven units around a single-ported 64 KiB cell buffer. Enqueue checks and
admits frames and writes them to the buffer a row at a time. The buffer manager keeps the cells as
per-class lists of frames and runs two read channels. Selection picks a frame per cycle from what
the gate engine and the shapers allow, and the preemption controller owns the wire, releases the
chosen frame at a fixed lead and drives the transmit stream. The register file holds the
configuration and the counters.

.. code-block:: text

   fabric --> tul_enqueue --rows--> tul_buffer_mgr --words--> tul_preempt_ctrl --> encoder
                 ^  cells              |  head frames             ^   |
                 |                     v                          |   | fragment starts
                 |               tul_tx_select -----candidates----+   v
                 |                 ^       ^                    tul_shaper_bank
                 |  gate now       |gates  | eligibility              |
                 +------------ tul_gate_engine <-- 1588 time          |
                                   ^                                   |
   APB -------------------------> tul_regfile <------- counters -------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ``tul_enqueue``
     - frame checks, start-of-frame tracking, CQF queue choice, per-cell admission, row gathering,
       commit or abort
   * - ``tul_buffer_mgr``
     - data RAM and its arbiter, link and descriptor memories, free list, per-class frame queues,
       two read channels
   * - ``tul_gate_engine``
     - time base, admin and operational lists, compiler, change time, executor, step resync, gate
       state and time left per class
   * - ``tul_shaper_bank``
     - eight credit machines and their eligibility, one debit sequence for the fragment on the wire
   * - ``tul_tx_select``
     - eligibility and the strict-priority pick, one selector for express and one for preemptable
       classes
   * - ``tul_preempt_ctrl``
     - wire tracking, reservation and release, output stream and sideband, fragmentation
   * - ``tul_regfile``
     - APB4 slave, registers, list windows, counters and the interrupt (see Register file)

The shared definitions live in ``tul_pkg``. RAMs go through ``tul_ram_sp``, which maps a depth and
width onto the ASAP7 ``fakeram7`` macros, and the reset is released through ``tul_reset_sync``.
Every unit has a ``Classes`` parameter so that the formal proofs can run at 4 classes.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - memory
     - size
     - built from
   * - data
     - 2,048 rows x 256 bits
     - eight ``fakeram7_256x256``. A 128-byte cell is four consecutive rows, so a cell lives in
       one macro.
   * - link
     - 512 x next cell
     - one ``fakeregfile_128x64`` through ``tul_ram_2p`` (four links to a row), one read and one write port
   * - descriptor
     - 512 x frame fields
     - ``tul_ram_sp``. Written for the first cell of a frame.
   * - gate list
     - 2,048 entries (two banks)
     - ``fakeram7_2048x39`` macros side by side
   * - counters
     - 73 x 32 bits
     - one ``fakeram7_256x32`` through ``tul_ram_sp``, declared 256 deep (see Register file)

The data RAM is single-ported and one row is accessed per cycle. At 10 Gb/s the load is one row
write and one row read every eight cycles. Each cell belongs to one frame, so a partial last row is
written whole and no write mask is needed.

The arbiter grants in order of need:

1. the enqueue row write,
2. a refill of a started frame,
3. the first row of a reserved frame,
4. a later row of a reserved frame, which is a speculative prefetch because the reservation can
   still be cancelled.

The express channel wins a tie. The data RAM must take a row write in the cycle it is offered,
because the enqueue has only two row buffers and cannot hold a row back (see Enqueue). The write
is therefore never refused outside reset, and both the arbiter (``WriteTaken``) and the enqueue
(``RowWriteTaken``) assert this.

A first row waits for at most 4 cycles. In any four cycles, at most two enqueue writes (a full row
and a one-word last row, or a row that waited for its cell) and two refills (the frame on the wire
and a frame it has just cut) can come ahead of it. The arbiter asserts this bound (``FirstWait``).
The lead count for it is under Selection and the lead.

Enqueue
-------

A fabric word accepted in cycle a is registered, and its checks and its cell decision are made in
cycle a+1. The request and the abort leave the enqueue through a register, so the buffer manager
acts on them in cycle a+2 and its counts show them from cycle a+3. The decision therefore adds back
what is still in that register to the buffer manager's counts: one cell for the class of a request,
and the cells of an aborted frame, which the enqueue counts itself while it receives the frame.
This keeps the exact admission rule of the interface specification for every word, including a
start word right behind a word that took or returned cells. The per-class unused reservations are
computed in the decision cycle (an add and a subtract per class, then a balanced sum over the other
classes and a compare), because registered copies would miss a return made in the cycle before.

The register is there for timing. Without it the decision ran from the held-cell counts through
the compare tree into the buffer manager's counters, class queues, free list and descriptor RAM
address in one cycle. Now the decision stage ends at the enqueue's own registers, and the buffer
manager starts from a registered request. The enqueue unit testbench checks the ports one cycle
after its model's decision and has directed cases for decisions in consecutive cycles, on the
class limits and on the free count.

The row store (``tul_enqueue_rows``) tracks the allocation responses, keeps the cells waiting for
their first row and gathers the rows. Words are gathered into one of two 256-bit row buffers. A row
is written when it is full or the frame ends, and the other buffer gathers the next row meanwhile. A
row that opens a cell waits for that cell's allocation response, which takes at most 4 cycles, while
a row takes 8 cycles to gather, so ``tready`` never drops. The worst case is a full row followed by
a one-word last row that opens a new cell, with the next frame starting right behind it. The full
row must then leave in the cycle it is offered to free its buffer for the next frame, which is why
the data RAM takes every write at once. A frame is committed once its last row is written. A dropped
frame is aborted and the buffer manager returns every cell it was given in one step. Rows of a
dropped frame that were not yet written are discarded.

Buffer manager
--------------

Each class is a list of frames and each frame a chain of cells. The class keeps its head frame and
the frame after it in registers, so selection always knows the head frame's length and frames of
one class leave back to back. The free list is a linked list with a small prefetch and two spare
cells. After reset cells are handed out by a fill counter, so no initialisation sweep is needed and
the fabric can send in the first cycle after reset.

A read channel is reserved for a class's head frame without popping it. It prefetches rows into its
own FIFO of two rows and delivers the first word no later than ``ChanLatencyMax`` = 8 cycles after
the reservation. The frame is popped when its first word is transferred at the port, and its chain
returns to the free list when its final word is transferred. A cancelled reservation leaves the
frame at the head. A channel may hold a started frame and one reserved frame behind it, because at
10 Gb/s the next frame is reserved while the current one is still on the wire.

The queue keeps the first cell, the last cell and the length of every frame (the descriptor of a
frame holds these for the frame behind it), so a whole chain can go back to the free list in one
step without walking its links. Besides the return after the final word, two paths use this:

- Head drop. Selection's drop pulse marks the class, and ``head_o`` shows the class empty from the
  next cycle. The chain goes back to the free list as soon as the descriptor of the dropped head
  has been read, or at once when no read is needed. The frame leaves its queue once its chain is
  back and the frame behind it is known, in any number of classes per cycle.
- Channel discard. The started frame at the front of a read channel is closed. Its rows in the
  FIFO are skipped at the read side, a row or link read still in flight for it is ignored when it
  returns, and a frame reserved behind it becomes the front frame.

A drop has two return ports. One belongs to the drop whose descriptor was read in the last cycle,
and there is at most one such drop because the reads come one per cycle. The other takes the drops
that need no read, in turns from the class after the last one. The chain of a dropped head is
never returned before that read, because a returned cell can be handed out and written as a
descriptor again while the head still waits in its queue (``DropCellKept``).

The free list therefore takes up to five returns in a cycle: an abort, one from each read channel
and two head drops. It takes every return in the cycle it is offered.

- The chain of an aborted frame that holds exactly one cell goes onto a spare stack of two cells,
  never into the return queue. A take uses a spare cell first and the prefetch only when the
  stack is empty. At most two frames are open in reception (``OpenMax``), and a take from the
  prefetch happens only with the stack empty, so the spare cells and the open frames that hold
  exactly one cell never number more than two and the stack cannot overflow (``SpareOverflow``).
- A spare cell can be handed out in the cycle after its abort. No row of the aborted frame is
  written after that, because the enqueue withdraws the rows it has not written at the abort, the
  data RAM takes every row write in the cycle it is offered (``WriteTaken``), and the abort reaches
  the buffer manager one cycle later through the enqueue's output register.
- Every other return enters a return queue of 9 chains. A chain leaves it by a recycle into the
  prefetch (one cell, while the prefetch has room), an adopt into an empty list, or an append to
  the list tail.

The link memory has one read port and one write port, which serve in these orders:

- write: the chain write of a frame in reception, then an append,
- read: the link reads of the read channels, then the read of a popped list head while the
  prefetch has room.

A read and a write never meet at one address (``ReadWriteSame`` in ``tul_ram_2p``). The write goes
to the list tail or to the last cell of a frame in reception, and the read to the head of a list
that holds at least two cells or to a cell of a queued frame. An append can therefore share a cycle
with a list pop. When that pop takes the last cell of the list, the returned chain becomes the list
instead of being appended.

Only an append needs a port, so the queue loses a chain in every cycle except one in which its head
needs the write port and a chain write takes it (``ReturnService``). Chain writes never come in
consecutive cycles, because the enqueue asks for the next cell of a frame only 32 words after the
last one (``ChainWriteTwice``). The depth of 9 comes from the arrivals in a window of W cycles that
starts with the queue empty:

- multi-cell aborts, at most ceil(W / 33), because a frame of two cells has at least 33 words,
- channel returns, at most ceil(W / 15) per channel, one per frame,
- drop returns, at most ceil((W + 9) / 2) and at most 2 per cycle, because drop pulses are at least
  2 cycles apart (interface specification, Eligibility) and each chain returns within 10 cycles of
  its pulse (``DropReturnWait``),
- chain writes, at most ceil(W / 29), one per 32 words less the 3 cycles a request can wait.

The chains queued plus those pushed in the last cycle of the window are at most the arrivals minus
(W - 2) plus the chain writes. This peaks at 9 for W = 3 and W = 4 (one abort, two channel returns,
six or seven drop returns and one chain write) and falls for longer windows, because fewer than one
chain arrives per cycle on average. ``ReturnNoOverflow`` asserts the depth in every run, and
``formal/free_list`` proves it from the gaps above. The units that make the gaps assert them:
the enqueue (``NextCellSpacing``, ``LongAbortSpacing``, with ``AllocLatency`` of the buffer manager
for the chain writes), the preemption controller (``ChanEndSpacing``) and selection
(``DropsAdjacent``).

The frame after the head is refilled from the descriptor RAM whenever the head leaves, by a start
or a drop. A read can start in every cycle without a descriptor write (a commit into a queue that
already holds two frames, at most one in 15 cycles). The reads form two groups, and the classes
take turns from the class after the last read within each group (``tul_rr_arbiter``, which also
orders the drops). The first group holds a class whose last pop was a start, a class with a drop
pulse or a pending drop, and any read that has waited 2 cycles. The bounds follow from this:

- After a start, the frame after the head is known again no more than 11 cycles after the pop,
  because the class waits for at most the seven others and one write. A class starts its next
  frame no earlier than 21 cycles after its last start (a 60-byte frame at 10 Gb/s), so a start
  always finds it. The class queues assert this (``PopSecondKnown``).
- After a drop the bound is 13 cycles. The new head is sampled no earlier than the cycle after the
  pop and starts 12 cycles after its sample, so a start finds this frame known as well.
- A drop pulse puts its class in the first group in the pulse cycle. With no other read waiting,
  the drop leaves its queue no more than 2 cycles after the pulse, and the frame behind it is
  judged from the sample 4 cycles after the dropping sample at the latest.
- Every drop needs one descriptor read, and the RAM gives one access per cycle. Drop pulses come
  at least 2 cycles apart, but a commit or a start can still take the slot that a drop needs, and
  the reads of pending drops take turns with the other reads of the first group. The read of a
  drop is granted no more than 8 cycles after the pulse, after the seven other classes and one
  write at most. Its chain goes back in the next cycle on its own port, and the frame leaves one
  cycle later. The frame behind it is therefore judged from the sample 12 cycles after the
  dropping sample at the latest, and its cells are free 11 cycles after that sample, because the
  free list takes every return in the cycle it is offered. The specification gives 12 cycles for
  both, which is what the assertions below allow.
  The buffer manager asserts both waits from the first pending cycle (``DropReturnWait`` and
  ``DropLeaveWait``, 9 cycles each).

The shaper bank takes ``shaper_head_o`` instead of ``head_o``. It is valid when ``head_o`` is, and
also while a drop of the head is pending and another frame is queued behind it. Selection must not
see the dropped frame, but the shaper must not see the class empty either, because its positive
credit is zeroed only when the queue empties. The length field is that of the frame at the head of
the queue, and the shaper bank ignores it.

Cells are conserved: free cells plus the cells held by frames in reception, in the queues and on the
wire always make 512. The buffer manager asserts this every cycle. It also asserts that the free
pool (the cells the fill counter has not handed out, the spare stack, the prefetch, the linked list
and the return queue) holds exactly the free count plus one cell for each allocation request still waiting.

We prove two properties of the buffer manager at 4 classes with ``make formal``. Both harnesses
use the same bench (``formal/cell_conservation/fv_buf_env.sv``), which holds the reset, the buffer
manager and legal enqueue and transmit traffic from free inputs: one frame in reception at a time
with 1 to 3 cells, and any mix of commits, aborts, reservations, starts, cancels, word reads,
discards and head drops, with drop pulses at least 2 cycles apart. The data macros return free values, because no property depends on the
data. Both proofs are bounded, and a 1-cell frame takes about 12 cycles from its first cell request
to the return of its chain, so each depth covers several overlapping frame lifetimes.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - proof
     - property
     - depth
     - run time
   * - cell conservation
     - the counters sum to 512, the free pool holds the free count plus the waiting requests, and
       each class's held count equals a count kept from the port traffic alone
     - 14 cycles
     - 2 min 19 s
   * - class order
     - of two consecutive frames of one class, picked at their commit, the second never leaves
       its queue (start or head drop) before the first
     - 20 cycles
     - 3 min 38 s

Run times are wall-clock times of the bounded tasks, run two at a time with the two cover tasks
(``make formal FORMAL_JOBS=2`` with ``PROOF`` naming the four tasks) on a shared 8-core machine.
Each proof also has a cover task that reaches an abort, a head drop, a done, a discard and a
cancel within its depth. The same checks run as concurrent assertions in the
unit testbench (``make unit UNIT=buffer_mgr`` on Verilator): ``Conservation`` and ``FreePool`` in
the buffer manager, and the order watch of the proof armed at random commits. The per-class held
count is compared with the testbench model in a procedural check, not in a concurrent assertion.

Neither proof is k-induction. A 2-step induction of the two counter properties alone failed within
seconds, with a counterexample that starts from an arbitrary state of the records, channels and
free list, and we have not written the invariants that would exclude such states. Cutting the state is not possible from the harness either,
because the cell count is a package constant of 512 and not a parameter of the buffer manager.

Selection and the lead
----------------------

Selection is two registered stages. Stage 1 computes per class whether the head frame is present,
its gate is open, its shaper allows it, it is not already reserved, no hold blocks it, and it fits
the time left. The fit compare is ``tenths_left >= (length + 12) x tenths of a ns per byte``,
with constant shifts. At 1 Gb/s it compares ``time_left`` with ``(length + 12) x 8``, strictly
greater when ``frac_tenths`` is not 0, which gives the same result. Stage 2 picks the highest
eligible class.

The gate engine sends ``frac_tenths`` (the fraction of the instant, rounded up to tenths of a ns)
and ``tenths_left`` (``10 x time_left - frac_tenths``) next to the time left. We need both because
the time left counts from the whole ns of the instant. Taking 1 ns off whenever the instant has a
fraction is too coarse, because frame times at 10 Gb/s lie on a 0.8 ns grid and frames that fit
exactly would then wait. The time base hands over the fraction of the instant beside its whole
ns, and the output stage scales it by 10, rounds it up in two registered steps and delays it to
meet the executor output. It forms ``tenths_left`` beside the gate state mux and registers it
with the rest of ``gate_info_o``, so selection keeps two adders per stage and the lead is
unchanged.

The preemption controller sees the candidate two cycles after the sample. It reserves it when the
planned start, the sample cycle plus ``TxLeadCycles`` = 12, is not before the wire is free and the
channel has no other reserved frame. It pops the first word from the channel one cycle before the
planned start and presents it at the port in exactly that cycle. The counted path is:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - cycle
     - step
   * - t
     - gate state for instant t + 12 and head frames sampled, eligibility registered
   * - t+1
     - priority pick registered
   * - t+2
     - reservation decided and registered
   * - t+3
     - reservation at the buffer manager channel
   * - t+4
     - first row read requested
   * - t+8
     - latest grant of the first row, after the worst wait of 4 cycles
   * - t+9
     - first row read from the data RAM into the channel FIFO
   * - t+10
     - latest cycle for the first word at the channel output
   * - t+11
     - first word popped (``ChanLatencyMax`` after the reservation)
   * - t+12
     - first word at the port

The first row is requested in t+4 even when the channel still holds the frame before it. At
10 Gb/s the next planned start is at least 7 cycles after that frame's last word, so its last word
is popped by t+4 and only its last row is left in the FIFO, which leaves room for one more row.
The count therefore keeps one cycle in hand. The buffer manager unit testbench has a lead case at
10 Gb/s (68-byte frames on both channels at line rate, 68-byte fabric frames at line rate, each
frame reserved exactly ``ChanLatencyMax`` cycles before its planned start, and preemptable frames
reserved early so that their rows are prefetched while an express frame takes the slot). Every
first word must be valid at its planned start. Over seeds 1, 2, 3, 7, 11, 19, 23 and 31 on
Verilator it saw a worst data RAM wait of 3 cycles for any read, and in the lead case every first
word was valid 3 cycles before its planned start.

A frame that arrives early waits in the channel FIFO, so arbitration jitter never reaches the port.
The reservation is cancelled, and the frame stays at its head, if ``tx_ready_i`` is low at the
planned start, the link rate changes inside the lead, or a time step is seen inside the lead.

Stage 1 also makes the head drop decision, with a second fit compare against the longest window of
the class, or against its released window for a preemptable class while preemption is active. The
window is chosen by a mux in front of the compare, so the stage keeps its two adders. A frame that may still become a reservation is left alone: a class eligible in the
previous sample, or picked from the sample before that, is not dropped. A dropped class is masked
for one sample, because ``head_o`` still shows the frame until the buffer manager has registered
the drop. One drop is issued at a time, the highest class first. The registered drop pulse blocks
the drop decision of every class in the next sample, so drops come at least 2 cycles apart and the
chains returned to the free pool never arrive faster than it can link them (``DropsAdjacent``).

The cycle model of the controller pipeline settled two rules that the plan left implicit:

- A class stays masked from selection after its start or cancel until its new head is shown at the
  selection input. The controller holds the class busy for 3 cycles against 2 cycles from the start
  to ``head_o``. The model reserves a frame that has already left when the mask is shorter than
  that latency minus one.
- After a cut, only the remainder may be reserved on the preemptable side, and this is checked at
  the reservation as well as at the sample. A candidate of another preemptable class sampled before
  the cut reaches the controller up to two cycles after it and would otherwise start ahead of the
  remainder. The controller refuses a new preemptable frame while a remainder is pending or a cut
  is decided in the same cycle.

Wire tracking
-------------

The controller counts wire time in tenths of a byte time, so every rate drains a whole number of
units per cycle (40, 20, 10 and 4). A fragment of D data bytes costs (D + 24) x 10 units. The output
presents one word per slot, every 1, 2, 4 or 10 cycles. A 64-byte frame at 10 Gb/s costs 840 units,
which is 21 cycles, so back-to-back minimum frames keep the line full when commit, pop and the head
update each repeat within 21 cycles.

One counter in ``tul_pc_wire`` holds the units still owed by the fragment on the wire. It is loaded
when a fragment starts and drains at the rate that fragment started with. A reservation is made only
when the counter, less what a cut decided in the same cycle gives back, is within the lead, so the
planned start is never before the wire is free. A cut gives back 10 units for every byte the
fragment no longer carries.

Preemption controller
---------------------

The controller is split into six files.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ``tul_preempt_ctrl``
     - activity, class status, the choice between express, remainder and new preemptable frame,
       events to the buffer manager, shaper and counters, hold advance table
   * - ``tul_pc_chan``
     - one per read channel: reservation, lead count, start or cancel decision
   * - ``tul_pc_wire``
     - wire counter and the lead check
   * - ``tul_pc_output``
     - slot timing, fragment end, held first word of a cancelled resume, sideband
   * - ``tul_pc_cut``
     - the earliest legal cut of the preemptable fragment on the wire
   * - ``tul_pc_frag``
     - remainder state, its two-stage eligibility pipeline, discard and the sideband counts

We reserve at most one fragment at a time. In each cycle with the wire free within the lead, the
express candidate goes first, then a waiting remainder, then a new preemptable candidate. A
remainder is reserved like a frame but sends no reservation, start or cancel to the buffer manager,
because its frame is already started in the preemptable channel.

Cuts
~~~~

A cut must mark a word as the fragment's last before that word is popped from the channel, one
slot ahead of the port. ``tul_pc_cut`` therefore keeps two cut points in registers, one for a
decision in a cycle without a pop and one for a cycle with a pop. Each point holds the fragment's
word count at the cut, the wire units it gives back and the bytes it leaves in the frame, and each
pop moves them on by one word once the minimum fragment is reached. The decision itself is a mux
and two compares on registered values, so the yield request can come straight from the express
candidate, the hold input or a step. The same cycle's lead check uses the units given back, which
is why an express frame can start in the first free cycle after the cut fragment.

A resumed remainder is checked like a selector candidate, in two registered stages from the sample:
the gate, hold and time left of its class are taken in the first, and the whole fit, the cut before
the close and the discard test in the second. Byte times before the close are ``tenths_left``
shifted right by 3, 4 and 5 at 10, 5 and 2.5 Gb/s. At 1 Gb/s they are ``time_left`` less 1 when
``frac_tenths`` is not 0, shifted right by 3. The longest window is still taken from nanoseconds by
shifts and one add (x 5/4, 5/8, 5/16 and 1/8), so there is no divider.

Resume and cancel
~~~~~~~~~~~~~~~~~

The output pops the second word of a fragment only when the start is certain. A cancelled resume
has already popped its first word, and the channel keeps only what was not popped, so the output
keeps that word in a holding register and uses it for the next attempt. A discard clears it.

Shaper charge
~~~~~~~~~~~~~

``frag_start_o`` reports each fragment's planned wire bytes, overhead included, in the cycle after
its first word. A cut is not known at that time, so ``frag_cut_o`` reports the fragment's final
wire bytes in the cycle after the cut is decided. The shaper must replace the planned size by the
final one. Until the shaper takes ``frag_cut_o`` a cut fragment is charged as if it had run to its
planned end. Both events carry ``first``, which is set for the first fragment of a frame and for
an express frame. The output takes it from the sideband start bit of the fragment, and the cut
takes it from ``tx_start_o``, which is stable while the fragment is on the wire.

Hold advance
~~~~~~~~~~~~

``HOLD_ADVANCE`` comes from a 16-entry constant table built at elaboration from the blocking bound,
indexed by the link rate and ``ADD_FRAG_SIZE`` and registered.

Shaper bank
-----------

The bank has one credit machine per class (``tul_shaper_credit``) and one debit sequence
(``tul_shaper_debit``) that charges whichever class has the fragment on the wire. A credit machine
keeps only what belongs to its class:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - register
     - bits
     - holds
   * - ``credit_q``
     - 40
     - credit
   * - ``mode_q``
     - 3
     - mode taken at the last frame boundary
   * - ``incr_q``
     - 26
     - increment of the current rate
   * - ``lead_gain_q``
     - 30
     - 13 times the increment of the cycle before
   * - ``eligible_q``
     - 1
     - shaper eligibility

Increments
~~~~~~~~~~

The register file keeps ``IDLE_SLOPE`` (f) and, from the write, computes the 1 Gb/s increment
3.2f in the 8-stage pipeline of ``tul_regfile_slope``. The other three increments are 8f, 16f and
32f, which the credit machine shifts from f itself. It holds the increment of one rate only. It
takes it at its frame boundary, like the mode, and again whenever the link rate differs from that
of the cycle before. In the cycle of a rate change the new increment goes straight from the
registers into the credit sum, so the credit rises by the new rate's increment at once. Because
the increment of the other rates is not kept, a rate change while a fragment of the class is on
the wire takes the slope from the registers rather than the one held at the boundary.

We have to take care with a change to 1 Gb/s shortly after an ``IDLE_SLOPE`` write. The slope
itself is in the registers from cycle a + 1, but its 1 Gb/s increment only from cycle a + 9, so
the change would load the old slope's increment and hold it up to the next boundary. The bank
therefore counts ``SlopeStages`` (8) cycles after every change to 1 Gb/s, and in those cycles
every credit machine takes ``incr_1g`` straight into the credit sum and reloads ``incr_q`` from it,
as in the cycle of the change. A write completed at or after the change reaches ``incr_1g`` only
after the window, so it still waits for the class's boundary. The counter is 4 bits for all
classes, and no copy of the increment is kept.

The rate can leave 1 Gb/s inside the window. That change ends the window and, like every rate
change, puts the new rate's increment into the credit sum in its own cycle. The counter is
cleared only at the end of that cycle, so the assertion on the window (``SettleOnlyAt1G``) checks
the registered rate and not ``link_rate_i``. The window also opens in the first cycle after reset
when the rate input reads 1 Gb/s, because the registered rate resets to 10 Gb/s.

Queued classes
~~~~~~~~~~~~~~

A credit machine counts its class as queued when the class has a head frame or when the preemption
controller reports the class's remainder (``remainder_valid_o``). The remainder is reported from
the cycle after the cut up to the cycle in which the frame's last word is sent, which covers the
cycle in which a remainder resumes. That cycle has no head frame, and the shaper sees the start one cycle
later, so without the remainder the class would be taken as idle and lose its positive credit. A
new frame needs no such help, because its head frame is popped only in the cycle after its start.

Debit sequence
~~~~~~~~~~~~~~

Every fragment's charge starts two cycles after its first word and ends by the end of its wire time,
and the wire takes one fragment at a time, so one sequence is enough for all classes. It holds the
class of the fragment, the full cycles left, the tail, the 1 Gb/s phase, the debit still owed and
the planned length for a cut. The bank passes the debit and the debit owed only to the class that
matches the sequence's class, and every other class sees 0 and is at a frame boundary in every
cycle. The sequence subtracts the 24 bytes of overhead from the wire bytes of a fragment whose
``first`` bit is clear, both at its start and at a cut, so a continuation fragment is charged for
its data only and its charge ends 24 byte times before its wire time.

The sequence is scheduled as follows:

- A start (``frag_start_o``) loads the sequence with the new class, whatever the class before.
- A start may come in the cycle of the last debit of the fragment before, which is either its last
  full cycle with no tail or its tail. That debit still goes to the old class, and the sequence
  takes the new class and fragment at the end of the cycle. The debit owed then holds only the new
  fragment, because the old one owed exactly its last debit.
- A start any earlier would need a second sequence. ``FragmentAfterWire`` checks that it never
  comes.
- A cut (``frag_cut_o``) always belongs to the class in the sequence and never meets a start
  (``CutLeavesCycles`` and ``StartCutApart``).

The eligibility of the class on the wire still subtracts the debit owed for its own fragment. A
class whose fragment has been cut and is waiting to resume owes nothing, since its charge ended
with the cut.

The flop bits below are from Yosys (``read_slang`` of the unit's files, ``proc``, ``flatten``,
``stat``), before the increments and the debit sequence were shared and after.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - unit
     - before
     - after
   * - ``tul_shaper_bank``
     - 2,320
     - 935
   * - ``tul_regfile`` with ``tul_regfile_slope`` and ``tul_regfile_counters``
     - 4,104
     - 3,480

Gate control engine
-------------------

The engine is split into a time base, the list RAM port, the change flow, the compiler and the
executor, with a two-stage time-left calculation and an output stage behind it.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - module
     - job
   * - ``tul_gate_timebase``
     - 1588 time to a 64-bit ns count plus the lead, seconds product, per-cycle delta, step and
       adjustment detection
   * - ``tul_gate_ram_arb``
     - list windows and the one port of the list RAM (executor, then window, then compiler, except
       that the copy-back goes ahead of the window while the list is locked)
   * - ``tul_gate_change``
     - admin snapshot, change time, pending state, swap, lock release count
   * - ``tul_gate_modreduce``
     - modular reduction of a 64-bit time difference by the cycle time, shared by the change flow
       and the resync
   * - ``tul_gate_compiler``
     - forward pass (start offsets, cut at the cycle time, hold carried), two backward passes (close
       times, open runs, longest window), copy-back
   * - ``tul_gate_executor``
     - entry in force, next entry prefetch, cycle planner, arming of a change, swap, resync after a
       step
   * - ``tul_gate_timeleft``, ``tul_gate_output``
     - time left with the change applied, class modes, registered outputs


The compiler makes three passes over the admin bank. The forward pass writes each entry's start and
end offset and its effective hold. The backward passes walk the list from its last entry and derive,
per class, the close time of each entry (counted from the entry's end, saturated at 65,535 ns) from
its successor. The second pass starts with the successor of the last entry already known, so a
window that is open across the end of the cycle is joined. Next to the close time it keeps an open
run saturated only at ``TimeLeftMax``, and the longest window of a class is the largest entry
duration plus open run over the entries where the class is open. It is held with the pending change
and switches with the gates at the change time.

The released window is the same maximum taken only over entries with no hold, because a preemptable
frame can start only there while its close may lie in a held entry. The compiler keeps one value per
list bank, written when a compile ends, and selects it with the operational bank. The bank flips at
the install in the same edge as the executor takes the pending longest window, and the output stage
delays the released window by the executor's two stages, so both switch with the gates. A swap made
by a step loads the executor's longest window past those stages, so for the two cycles after it
the output stage takes the new bank directly. Neither the change logic nor the
executor carries it. A bit per bank records whether any entry has no hold, and a class that is not
gated reads a released window of 0 from it while the list is enabled. The remainder discard uses the
same window as the head drop.

The executor keeps every time relative to the current instant and moves it by the delta each cycle,
so a boundary is crossed when a remaining time drops to the delta or below. A tracked delta is at
most 12 ns, because the time base reports a larger advance as a step, and a boundary counts only
while the time is tracked. The boundary test therefore takes the sign and the upper bits from the
register and compares only the low 4 bits with the delta, which keeps ``swap_o`` a few gates from
``delta_i``. For the same reason the entry that comes into force with a new list is selected by the
mode rather than by the swap, so that the swap does not drive the wide entry load. A planner
computes the length of the current cycle (cut or extended by an armed change) and the plan of the
next cycle. When a cycle starts from a plan that saw the current arming state, we only plan the
cycle after it, which takes three cycles. After an arm or a disarm the whole plan is made again in
six cycles. A disarm by a cancel drops a cut or an extension of the running cycle and the cut of the
next cycle at once, because a boundary can fall inside the replanning and the time left must follow
the cancel. The prefetched next entry is kept through every replan. Whether it ends the cycle is
worked out again in every cycle against the length the cycle will have next, so a cancel that lands
at the end of a short entry still finds the successor ready. The read of the next entry does not
wait for the boundary tests of its cycle, which would put them in front of the list RAM address. A
boundary crossed in that cycle drops the data, and the successor of the new entry is read in the
next cycle. That extra read can only delay a window or compiler access, or the read of entry 0 by
the arming, by one cycle, and only when a boundary comes before the successor has been read.

The arming takes six cycles and the replan four more, so a change published just before the end of
a cycle that it extends would reach the plan only after the executor had started the next cycle.
The executor therefore keeps the start of the running cycle and its planned and longest ends in
absolute time (``start_at_q``, ``end_at_q``, ``ext_end_at_q``), built from the previous instant and
``pos_q`` in three stages, and compares the published change time with the two ends in the cycle
after publication (``stretch_due_q``). Each stage is one 64-bit add or compare. While that compare
holds and the change stays published, the executor does not cross the cycle end. The last entry
then runs past the nominal end with its gates as in any extended cycle before the change is final,
until the plan stretches the cycle. A cancel releases the crossing at once. The absolute times
follow a new cycle three clock cycles late, which is harmless because no cycle is that short.

In a cycle that the change extends, the stored close of an entry counts the last entry at its
nominal length. The first time-left stage therefore also compares each close with the nominal end
of the cycle (``rem_free_cycle_q``). The subtraction of the entry end from the nominal end is shared
by the eight classes, so the stage stays within two adder delays. A close that reaches the nominal
end is replaced like one at or after the change time, but only once the change flow is in the swap
state, because a cancel before that ends the cycle at the nominal end again.

The change flow moves to the swap state, which refuses every cancel, once the executor reports the
change near. That is 16,800 ns ahead of the change, so that no frame admitted on a time left that
counted on the change can still be on the wire when a cancel takes it back. In a cycle that the
change extends it is earlier, from the start of the last entry, whose own end is the change time,
or from the cycle after the first time-left stage found an open gate that reaches the nominal end.
Such a gate counts on the extension from the first instant that the executor handles in the swap
state.

The lock rises one cycle after the executor enters the last entry, and a cancel in that cycle or in
the one before still reaches the change flow while the executor holds the end at the change time.
The executor therefore hands the time-left stages the nominal end of the cycle as the end of the last
entry, so its gates count on the extension only in the swap state, like every other gate that
reaches the nominal end. The select is a register (``stretched_q``, set with the cycle length)
rather than the length compare, to keep the first stage within two adder delays.
``LIST_LOCKED`` follows the swap state. The executor works four cycles ahead of the gate outputs, so
the lock reads 1 two cycles before the first output whose instant lies past the lock point.

Past the nominal end and before the change is final, the time to the end of the last entry is
negative. The first stage clips it to a signed value one bit wider than the time left and adds each
close to it, so a gate whose close under the old list lies ahead stays open with the time left it
had before the end. A sum of 0 or below marks the gate closed unless its close is moved to the
change. The add of each class is 20 bits wide, and the clip is shared by the eight classes.

The register file raises the cancel and ``CONFIG_CHANGE`` strobes in the access cycle of the write,
so that the lock check and the cancel fall in the same cycle, as they do in the first access cycle
of the list window. The strobes are decoded from the registered access state, which under the APB
protocol marks the access cycle, so no APB input reaches the change flow. A write in the last
cycle before the lock therefore cancels or replaces the change, and one in the next cycle is
refused.

Shared reducer
~~~~~~~~~~~~~~

The change flow and the resync after a step both need a 64-bit time difference reduced modulo the
cycle time, and they share one reducer (``tul_gate_modreduce``). A request carries a minuend, a
subtrahend and the cycle time, and the result is the difference modulo the cycle time, never
negative. A client holds its operands in registers from the start of the request to the next
cycle, the load cycle, so that no path runs from a client's inputs through the subtraction. In the
load cycle the reducer takes the magnitude of the difference and its sign and makes the first
restoring step. It runs the other 63 steps after it, and in one more cycle turns the remainder of a
negative difference into cycle time minus remainder. A result is ready 66 cycles after the request.

The two clients use it as follows:

- The change flow asks for (base time - earliest change time) mod cycle time, which is the
  distance from the earliest change time to the next cycle start. Its request is held from
  ``ChStart`` until the result comes, and the change time is earliest time plus the result.
- The resync asks for (step instant + 1,024 ns - base time) mod cycle time, the position of the
  target in its cycle, in the cycle in which it starts. It registers the three operands with its
  start, which keeps the 64-bit add off the path from the time input to the reducer.

A resync always takes the reducer at once, because the gates stay closed until it has placed the
list. A change request waits while a resync holds the reducer, and a change reduction that a
resync displaces is started again once the resync has its result. A cancel or a restart of the
change drops its reduction.

The change flow takes its time sample in ``ChLimit``. It learns of a step from the early step flag
of the time base, in the cycle after the step reaches the ports, which is 10 cycles before the new
time and ``step_i`` leave the time base. A counter holds the flight of the step for those cycles.
While a step is in flight ``ChLimit`` does not sample, and a step in flight or a ``step_i`` from
``ChCompare`` to ``ChPublish`` sends the flow back to ``ChLimit``, which drops its reduction and
samples the time after the step. The time base reports an invalid time as a step, so a seconds
step is handled the same way. The result is held in ``earliest_q`` and goes to ``change_q`` only in
``ChPublish``. A step that reaches the ports up to the cycle before ``ChPublish`` is therefore
always seen, and ``CHANGE_TIME`` never shows a change time worked out on the time before it. A step
in the cycle of ``ChPublish`` or later is left to the executor. From the new sample the change flow
waits for the resync of that step and then for its own reduction, so the change time is published
up to 136 cycles (about 435 ns) after its sample. That comes out of the 2,048 ns that the change
margin leaves for loading the new list.

The resync starts its bisection 73 cycles after its start, whatever the reducer took, so the list
reads and the reopening of the gates after a step do not depend on the reducer.

Only these 64-bit registers are left in the change flow and the resync:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - register
     - content
   * - ``tul_gate_change.base_q``
     - base time in ns, formed from the snapshot in 4 cycles (seconds times 1,000 three times,
       then the nanoseconds)
   * - ``tul_gate_change.earliest_q``
     - sample instant plus the change margin, then the change time until it is published
   * - ``tul_gate_change.change_q``
     - change time, published
   * - ``tul_gate_resync.minuend_q``
     - step instant plus 1,024 ns, the minuend of the resync request
   * - ``tul_gate_resync.subtrahend_q``
     - base time of the list at the step, the subtrahend of the resync request
   * - ``tul_gate_modreduce.dividend_q``
     - magnitude of the difference, shifted out one bit per step

Time base
~~~~~~~~~

The time base forms the instant as seconds x 10^9 plus nanoseconds plus the lead. We keep the
seconds product in ``product_q`` beside the seconds value it stands for (``product_sec_q``), and
compare the seconds of every sample with that value rather than with the previous sample:

- Equal seconds use the product as it is.
- Seconds one higher add 10^9 to the product and advance ``product_sec_q``.
- Any other value starts a multiply on the new seconds.

The multiply is a shift-add over the 48 second bits, most significant bit first, one bit a cycle.
``product_q`` is doubled each cycle and takes 10^9 when the bit is set, and ``product_sec_q`` is
rotated by one bit to supply it, so it holds its own value again after 48 cycles. The compare then
resumes, so a second that passed while the multiply ran is added in the first cycle after it, and
any other change of the seconds starts a new multiply. Note that the sample that starts the
multiply and the 48 samples after it (156.8 ns of instants) have no valid time.

.. list-table::
   :header-rows: 1
   :widths: 14 34 52

   * - cycle
     - registers
     - content
   * - 1
     - ``sec_q``, ``nsec_q``, ``frac_q``
     - 1588 inputs, early step and adjustment of the sample
   * - 2
     - ``product_q``, ``product_ok_q``, ``small_q``
     - seconds product for the sample and whether it stands for it, nanoseconds plus lead
   * - 3 to 11
     - ``time_q``, ``time_frac_q``, ``valid_q``
     - the sum, delayed so that the 11 cycles the lead counts on are kept
   * - 11
     - ``delta_q``, ``step_q``
     - advance since the previous sample, step

A sample without a valid time leaves ``valid_o`` low, and ``step_o`` is high from the first such
sample up to and including the first valid one after them, which starts the resync. While the time
is invalid, the executor tracks no boundary, does not arm or swap, and closes every gate of an
installed list (``time_lost_q``) as during a resync. The change flow does not take the time for a
change time or compare it with the change time of a disabled list. Both CQF gates are closed, so the
queue choice of the enqueue holds its phase.

The time base adds the lead of 27 cycles as 86 ns and 26,214 units of 2^-16 ns, so the instant
it hands over lies 0.4 unit before the exact one. The output stage adds that remainder, as 4 tenths
of a unit, to the rounding constant of the fraction. The rounded fraction is then that of the exact
instant for every value of ``ptp_frac_i``, at no cost in logic.

Time steps
~~~~~~~~~~

The step detector works on the input ports themselves and registers the step at the end of the
cycle it arrives in. It keeps bounds from the previous cycle's inputs in registers (the nanoseconds
and fraction plus the limit, and the same value less one second, with its limit, for a seconds field
that advances by one), so the input path is one compare of about 48 bits against a register, behind
the 30% input delay. In ``make synth`` this path from ``ptp_frac_i`` to the step register is the
worst one of the gate engine, with +974 ps of setup slack at the slow corner (synthesized netlist,
no wires). That figure was measured before the adjustment bounds below were added, and ``make
synth`` has not been run since.

The time base delays the registered step by 10 cycles beside the converted time, where it starts
the resync of the executor 11 cycles after the 1588 inputs. After a multiply the resync starts at
the first valid sample instead, because the step that started it was taken while the time was
invalid.

The detector also finds adjustments, changes that are not steps but lie outside the advance
window around 3.2 ns. Four more bounds are registered beside the step bounds (the previous input
plus the low and high ends of the window, and both less one second), so its input path is still
one compare against a register. The adjustment is ORed with the early step into ``step_o`` and the
hold of the output stage, and it cancels the same planned starts. It does not reach the executor,
which keeps moving its times by the per-cycle delta, and the samples from 15 cycles after the
adjustment use the adjusted time.

The early step goes straight to ``step_o`` in the next cycle, and ``tul_gate_output`` holds
``step_o`` for 15 more cycles. The gate state of a sample was computed from 1588 inputs 15 cycles
older, so every sample up to 14 cycles after the step, and every reservation up to 16 cycles after
it, still counted on the old time. The preemption controller cancels a planned start while
``step_o`` is high or when it rose during the reservation, so every planned start from 1 to 26
cycles after the step is cancelled. A start in the cycle the step arrives in cannot be cancelled,
because its first word is already at the port in that cycle.

A step drops the arming of a pending change, and the arming starts again only once the resync has
placed the list. With a change pending, the executor keeps every gate closed after the resync until
the change is armed again and the cycle has been planned with it, which takes about 15 cycles, so
that no open gate reports a time left without the change. A change more than 2^34 ns away is armed
only later, and the gates open as soon as the arming finds it that far. Before the first list is
installed there is no resync, and the gates that show ``ADMIN_GATE_STATES`` are held closed after a
step in the same way until the change is armed again. The hold ends before the instant
1,024 ns after the step for which the resync placed the list (assertion ``rearm_before_target``),
so the closure after a step keeps the 1.5 us bound. A step that starts a multiply starts the resync
49 samples later, so its closure ends before the instant 1,181 ns after the step.

Enabling the list also drops the arming. With a change pending, the enable sets ``rearm_q`` on both
paths out of ``ExOff``, the resync of an installed list and the ``ADMIN_GATE_STATES`` of no list,
so no gate reads open before the change is armed again.

A step can arrive while the resync of an earlier one runs. The step restarts the resync, and the
result of the earlier one must then never be loaded, because the restart has already moved
``mode_q`` back to ``ExResync`` and a late load would leave the restarted result unused. We
therefore drop a result (``resync_load``) when it meets a restart, a disable or a sample that is
not a plain advance. The delta of such a sample is not the advance, so ``rem_target_q`` and the
placement could not be moved by it. The first valid sample after it is always flagged as a step and
starts the resync again, so the executor stays in ``ExResync`` with the gates closed until then.

The hold of the timeleft stage is frozen (``keep_hold_i``) for as long as the gates are held closed
after a step, in ``ExResync``, during the lead-in, the rearm, the cycle after a late swap and while
the time is lost. The resync load takes the hold of the entry found up to 1,024 ns before that entry
starts, and a hold that came into force then could stop a preemptable fragment, or let a remainder
start, on a hold state that the list does not give yet. The hold of the entry found therefore
comes into force in the same sample as its gates.

A step that lands less than 1,024 ns before the change time, or past it, would make the resync
place the old list past the change. The executor therefore compares the change time with the new
time in the cycle in which the full detector reports the step, requests the lock in the next cycle
and makes the swap in the cycle after that, whether or not the lock had to be requested. The
resync of the old list that the step started is then started again on the new bank. This swap
comes exactly two cycles after the first sample of the new time, so the change flow starts the
release count two cycles short and the longest window skips its two delay registers, which keeps
R = S + 4 x L + 64 with S the first sample after the step. The gates are held closed in the cycle
between the swap and the new resync, because the entry 0 values loaded by an ordinary swap are not
there.

A step that lands earlier but past the nominal end of the last cycle before the change lands in
the extension of that cycle. The resync works out the change time minus the start of the nominal
cycle that holds the target, plus one cycle time, in its alignment cycles, so the bisection keeps
its start. When that length is no more than the cycle time plus the extension, the target belongs
to the extended cycle. Its position is then moved on by one cycle time, or by two when the
extension holds a whole cycle before the target, and the bisection ends on the last effective
entry by itself. The executor loads that entry with a cycle that ends at the change time
(``cycle_len_q``, ``rem_cycle_q``, ``stretched_q``), and raises the lock as in any extended cycle
once the change is armed again. Two cycle times are enough when the extended cycle starts further
back, because a close of the last entry that is not saturated then lies before the target either
way, and the time left before the change is final is the same.

The plan made before the change is armed again would end the loaded cycle at its nominal end,
which has passed. It is therefore not applied while ``placed_stretched_q`` is set, from the load
until the plan of the armed change is in force and the swap has begun. A cancel or a replacement
in that time makes the executor place the old list again (``resync_owed_q``), with the gates closed
as after a step, because the entry in force under the list's own boundaries was never read. A step
into a cut last cycle needs nothing new, because the resync finds the entry at the target and the
plan of the armed change cuts the cycle at the change time.

The lock after a swap is released by a count rather than by the end of the copy-back. The count is
4 x L + 66 cycles from the swap, which leaves the executor one cycle in four. The copy-back needs
three port cycles per entry, and the executor reads at most once per entry of at least 10 cycles,
so the copy-back always ends first unless a time step makes the executor read the list.

Tests and proofs
~~~~~~~~~~~~~~~~

The unit testbench (``make unit UNIT=gate_engine``) compiles every list it writes in its own model
and checks the gate state, time left, longest window and hold of every class in every cycle, and the
delayed gate state one lead later. Icarus runs a shorter sequence (``+short``) that leaves out the
long entries, the list of 1,024 entries, the compile boundary, two of the three cut entries, the
cancel and replace sequence, six of the eight cancel distances before a cut cycle, 31 of the 33
cancels around a short entry 0, two of the four admin strobes around the lock, the change off
the clock grid after the list of 1,024 and seven of the eleven steps into an extension, because it
simulates about 1,500 cycles a second.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - test
     - covers
   * - list of one entry, four entries with hold and release
     - change from no list, hold carried, gate and time left every cycle
   * - base time 100 cycles in the past, change in the extension
     - modular reduction, ``CHANGE_ERRORS``, an extended cycle
   * - base time just inside and outside the compile time
     - the change time margin
   * - last entry cut to 4, 7 and 10 ns
     - a cut entry followed by the cached entry 0
   * - cancel and replace, same-value rewrite
     - cancel by a window write and by the register strobe, replacement
   * - lock release cycle
     - entry 0 of 32 ns right after the swap, a write refused in R - 1 and accepted in R
   * - four entries after a list of 1,024
     - the first four entries of a running 200 us list of 1,024, changed inside a cycle after a
       change at a cycle start, a write refused in R - 1 and accepted in R (left out by ``+short``)
   * - changes and cancels near a boundary
     - a change that extends a cycle, changes that truncate a cycle at the end of entry 0 and
       inside it, a cancel 1 to 8 cycles before the start of a cycle cut inside entry 0 (taken), a
       cancel early in an extended cycle (taken), in its entry 1, where two classes open to its
       end begin (refused), and 1 to 8 cycles before its own end (refused)
   * - change 3,295 ns after a cycle end, extending a 40 us cycle of four entries
     - time left of gates that close before, exactly at and after the nominal end of the extended
       cycle, a cancel in entry 0 (taken), a change that lands, a cancel in entry 1 that only
       the gate open to the nominal end locks (refused), and a 2 us step forward in entry 1
   * - steps of 2 us forward and 3 us back, landing 4 us before a change that cuts a 20 us cycle
       15 us in
     - gates closed until the change is armed again, time left of an open gate past the change
   * - cancels from 8 cycles before to 24 cycles after the start of a cycle that the change cuts
       inside entry 1, after an entry 0 of 62 ns
     - the prefetch of entry 1 and the end of entry 0 while the cancel is replanned, the cut
       dropped at once
   * - register strobes from two cycles before to one cycle after the last unlocked cycle, in a
       cycle that the change cuts
     - the lock cycle, cancel and replacement taken in the last unlocked cycle and ignored once
       locked
   * - the same strobes before a cycle that the change extends, whose lock starts at an entry
       with a gate open to the nominal end (``+test=lock_edge_extension``, Verilator only)
     - the lock cycle, cancels before it taken without a broken time left
   * - the same strobes where no gate is open across the start of the last entry of the extended
       cycle, so the lock waits for that entry (``+test=lock_edge_last_entry``, Verilator only)
     - the lock cycle, the last entry reported up to the nominal end until the change is final
   * - a change armed 3, 2, 1 and 0 cycles before and 1 cycle after the first executor instant at
       the nominal end of the cycle it extends (``+test=arm_near_end``, Verilator only)
     - the extension of that cycle, and the gates of its last entry past the nominal end before
       the change is final, open up to their close under the old list (classes 0 and 1, also
       checked at the executor outputs) and closed past it unless their close moves to the change
   * - change time 1.6 ns from the sample instants on both sides, on a list of four entries and
       after two changes of the list of 1,024
     - the lock release cycle off the clock grid (the second case left out by ``+short``)
   * - steps to 2 us past, exactly to and 700 ns before a change before its swap, and 5 us
       past, 900 ns before, 12 us before and back to 30 us before it within the swap
     - the swap at the step, the new list found at the new time, the release cycle from the first
       sample after the step, and the old list up to the change after the two steps that land
       earlier
   * - steps to 5 us, 1.5 us, 1.2 us, 800 ns and 600 ns before a change 6 us after the end of a
       20 us cycle with a 10 us extension, to 3 us before a change that cuts the cycle 12 us in,
       and to 6 us, 3.5 us and 1.5 us before a change 1 us after the end of a 4 us cycle with the
       same extension, with a cancel after one step for each list
       (``+test=step_into_extension``, four steps under ``+short``)
     - the last entry of the extended cycle up to the change, also when the extension holds two
       whole cycles before the landing point, the swap first within 1,024 ns, the cut last cycle,
       and the old list placed again by a cancel
   * - change just after a long frame could start, hold across a change and a step, replacement
       after a step back
     - the second-reading cases on change margin, hold and cancellation
   * - entries of 100 us to 1 ms, steps into long entries, steps while a list runs
     - saturation of close times, resync
   * - steps of -1 s, -0.25 s, +1 s, +2 s and +2.75 s that land 1 to 60 cycles before a seconds
       rollover (1, 48, 49 and 60 under ``+short``), with a change pending 1.5 s after it
     - the instant after the multiply, gates back within 1.5 us, no swap on an invalid time or
       before the change time, then the change on time
   * - one-entry list of 3,472 ns with its base time 10 to 60 cycles in the past, steps of
       38,414 ns forward and back 0 to 120 cycles after ``CONFIG_CHANGE`` (every eighth cycle,
       every thirtieth under ``+short``)
     - change time on the time after a step that reaches the engine before it is published, on
       the cycle grid and no cycle later than needed, ``CHANGE_ERRORS``, then swap and copy-back
   * - list of 1,024 entries (Verilator only)
     - compile and copy-back time, writes and ``CONFIG_CHANGE`` during the copy-back
   * - time adjustments, with no list and while a list runs
     - changes of 209,460 and 209,971 units (advances) and 209,459, 209,972, 0 and 734,003 units
       (adjustments), within a second and across a second boundary, ``step_o`` every cycle, gates
       followed without a resync
   * - fraction of the instant for every ``ptp_frac_i``
     - all 65,536 values under a running list, the rounded fraction against the exact instant
       (``+short`` drives only 6,554, 19,661, 39,322 and 52,429)
   * - gating disabled 900, 2,200 and 3,500 cycles after the first change locks with no list
       installed, and enabled again 10, 97 and 300 cycles later (the first pair under ``+short``)
     - time left of every open gated class counted on the locked change from the first output
       after the enable
   * - a step of -4,666 ns and, 30 to 60 cycles later, one of -42,952 ns below a whole second
       (32 and 45 cycles under ``+short``)
     - gates back within 1.5 us of the second step and then through a whole list cycle
   * - steps of +3,212 ns and +12,539 ns 60 to 95 cycles apart, with no change and with one
       pending 2 s ahead (79 to 82 cycles under ``+short``)
     - gates through a whole list cycle after the second step, then the change on time
   * - steps landing 100 to 1,100 ns before the start and the end of a hold, forward and back
       (100 and 747 ns under ``+short``)
     - ``hold_o`` as before the step while the gates are held closed, and as the list gives it
       from the first sample that shows them open

The mutant rows of the engine run in ``make mutants``. m027, m028 and m029 are killed by the unit
testbench. m025 and m026 have equivalence scripts in ``mutants/equiv``. They use a miter over the
change flow, the compiler and one shared time base, each copy with its own reducer, with the RAM
grant, the read data and ``exec_leap_i`` left free but shared by both copies. m025 is proved by
one-step induction. For m026 a PDR proof was meant to show first that the change time calculation
never starts before the time base and the base time are ready. That no longer holds, because the
time base has no valid time for 49 samples after a seconds multiply starts, so ``ChLimit`` can be
reached while the time is invalid. The m026 mutant would then take the invalid time, and the row
survives until a unit case ends a compile inside such a multiply. The line of m030, a reset value
in the old delay of the time base, went with the sequential multiply, and the row is dropped.

Register file
-------------

The register file is two modules. ``tul_regfile_apb`` is the APB slave. It decodes a transfer in
its setup phase, applies the refusal rules, registers the access state, and runs the gate list
window and the change strobes. ``tul_regfile`` holds the configuration registers, the counters
and the interrupt, and builds the read data. The address words of the register map are constants
of ``tul_regfile_pkg``, which the register header check of ``make lint`` compares with the
specification and ``sw/tul_regs.h``.

The list request is not a register of its own. Its fields are the registered address and write
data of the access, which stay still until the access ends, and a list read returns its data in
the write data register, which a read does not otherwise use.

Counters
~~~~~~~~

The 72 class counters and ``ORPHAN_WORDS`` are words of a RAM. A class counter sits at word
kind x 8 + class, with the kinds in the order of the class words from ``TX_FRAMES`` to
``DROP_REMAINDER``, and ``ORPHAN_WORDS`` is word 72. The array goes through ``tul_ram_sp`` declared
256 deep, because the wrapper keeps an array of up to 4,096 bits in flops, and so takes one
``fakeram7_256x32``. Updates work as follows:

- Every counter has a 9-bit accumulator in flops, which takes its events. Any number of counters
  can count in the same cycle.
- A sweep moves the accumulators into the RAM one word at a time, in word order. It reads the word
  in a free cycle of the port and writes word plus accumulator in the next free cycle. The write
  clears the accumulator on the same edge and keeps an event of that cycle, so RAM word plus
  accumulator is the count after every edge and no event is lost.
- An APB counter read takes the port in its decode cycle, and its access cycle returns the RAM word
  plus the accumulator of that cycle. An event in the access cycle is therefore counted after the
  read. A sweep write of the same word in the access cycle moves the same sum and does not change
  the result.
- When the cycle after a sweep read goes to an APB read, the word is kept in ``sweep_data_q`` until
  the next free cycle.
- Reset clears the accumulators only. The first pass of the sweep after reset writes the
  accumulators without a read, which clears the RAM, and a read of a word that this pass has not
  reached returns the accumulator alone.

The width of the accumulators follows from the port schedule. Two APB reads are never decoded in
consecutive cycles, because every transfer has a setup cycle before its access cycle. The sweep
therefore writes a word at least every 4 cycles, each word is written at least every
73 x 4 = 292 cycles, and a counter that counts in every cycle collects at most 293 events in
between. Assertions in ``tul_regfile_counters`` check each step of this (``ReadsApart``,
``SweepStalls``, ``AccumulatorRoom``, ``ReadOwnsPort``, ``ReadDataNotTaken``, ``SweepWordKept`` and
``FlushWritesOwnEntry``). The unit testbench drives every event source in every cycle, with one drop
counter, ``ORPHAN_WORDS`` and the eight ``CQF_OVERRUN`` counters counting in every cycle, while it
reads counters back to back.

The counters in flops took 2,336 flops and a 32-bit incrementer each. We counted the register file
alone with Yosys (``read_slang`` of its files, ``proc``, ``flatten`` and ``stat`` for the flops, then
``synth``, ``dfflibmap`` and ``abc`` onto the ASAP7 RVT cells at the slow corner for the cells). This
is not the OpenROAD flow of ``make synth``, which gave 19,072 cells for the old register file and
has not been run since.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - register file
     - flops
     - ASAP7 cells
   * - counters in flops
     - 4,104
     - 16,145
   * - counters in a RAM with accumulators
     - 2,399
     - 11,606 and one ``fakeram7_256x32``

Of the remaining flops, 657 are the accumulators, and 992 are the idle slopes and their increments.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - invariant
     - where it is checked
   * - no byte of a class leaves while its gate is closed
     - selection fit rule, top-level monitor, gate exclusion proof
   * - an express frame starts only if it finishes before its gate closes
     - fit rule in selection, top-level monitor
   * - frames of one class leave in arrival order
     - buffer manager queues, scoreboard
   * - cells are conserved
     - buffer manager assertion, drain check at the top level
   * - the first word leaves at exactly sample + 12
     - controller assertion, unit testbench
   * - ``tx_ready_i`` is high in every slot of a fragment after its first word
     - controller assertion
   * - a cut leaves at least 60 bytes and a non-final fragment carries the minimum
     - ``tul_pc_cut`` assertions, preemption unit testbench
   * - no new preemptable frame is reserved while a remainder is pending
     - controller assertion, preemption unit testbench

The credit bounds belong to the shaper and are listed in the test plan.

Formal proofs
-------------

``make formal`` runs every task of every ``formal/*/*.sby`` file as its own SymbiYosys job,
``FORMAL_JOBS`` at a time (the number of cores by default). A job that has not finished after
``FORMAL_TIMEOUT`` seconds (900 by default) is stopped and counts as failed, and so does any
result other than a pass, unless the proof is listed with its reason in
``formal/known_undecided.list``. Such a proof is still run and reported as known undecided, and
it does not fail the run. The summary goes to ``build/formal/summary.txt``. Every proof runs at 4
classes, and its properties are written again as concurrent assertions for Verilator.

.. list-table::
   :header-rows: 1
   :widths: 18 22 14 20 26

   * - proof
     - method
     - run time
     - concurrent assertions
     - Verilator run
   * - cell conservation
     - BMC, depth 14, pass
     - 2 min 19 s
     - ``Conservation``, ``FreePool``
     - ``make unit UNIT=buffer_mgr``
   * - class order
     - BMC, depth 20, pass
     - 3 min 38 s
     - ``ClassOrder`` (order watch)
     - ``make unit UNIT=buffer_mgr``
   * - credit bounds (loCredit)
     - k-induction, depth 1, nine tasks, pass
     - 13 s to 7 min 50 s a task, 42 min 56 s in all, two at a time under a load of 30 to 40
     - ``CreditAboveLo``, ``RemainingDebit``, ``DebitTailLegal``
     - ``make unit UNIT=shaper``
   * - credit bounds (hiCredit)
     - BMC, depth 45, pass for D + 24 a multiple of 4 and for any D
     - 94 s and 111 s, two at a time under a load of 30 to 40
     - ``CreditBelowHi``
     - ``make unit UNIT=shaper``
   * - preemption (three proofs)
     - BMC, depths 38 to 50, pass
     - 2 to 3 min each
     - ``tul_tb_preempt_sva``
     - ``make unit UNIT=preempt``

Run times are those of one job on a shared 8-core machine. The buffer manager proofs are described
with the buffer manager above, the preemption proofs in ``formal/preempt/README.md`` and the gate
exclusion proof with the gate engine.

The credit-bounds proof is one induction split into levels of invariants
(``credit_bounds_level1`` to ``credit_bounds_level6``). The task of a level asserts the
invariants of that level for every class and assumes those of the lower levels, which their own
tasks prove. Level 5 is proved one class at a time, which is sound because the invariant of
each class is inductive on its own over the lower levels, although the classes share the debit
sequence. Every task also asserts the two invariants of ``tul_shaper_debit`` on the debit still
owed (``RemainingDebit`` and ``DebitTailLegal``). The harness starts a fragment of any class only
when the debit sequence is idle or in its last debit, as the wire does. The remainder report is
a free input, because it can only add gain and keep positive credit.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - level
     - invariants of every class
   * - 1
     - the held increment is at most 32f, the credit is 0 outside the CBS modes,
       and the fragments still to come of a preempted frame carry at least 60 bytes each
   * - 2
     - the registered lead gain is at most 13 times the 10 Gb/s increment, and the debit owed
       plus the charge still to come is at most the charge of the largest frame
   * - 3
     - after an eligible result from a cycle without a start of the class, the credit less the
       debit owed is at least minus the lead gain
   * - 4
     - the same margin in every cycle of the selection lead since such a result, while the class
       has not started a fragment
   * - 5
     - the credit less the debit owed and the charge still to come is at least loCredit
   * - 6
     - the credit is at least loCredit

With every invariant in one task the step did not finish within the 900 s limit. Level by level,
bitwuzla closes each step at the full 40-bit width, while yices did not finish level 3 of a single
class within two minutes. The debit-owed check at 1 Gb/s used to multiply the cycle count by
``Debit1GOther``, and no solver finished a step through that product. It is now scaled by 5, so
that only shifts and a multiplication by 5 remain, and it accepts the same states as before.

The proof takes the selection contract of the specification as assumptions, and it treats a cut
fragment as one started with its cut length, which the shaper unit testbench checks. It is shown
to fail on a copy of the credit machine in which the credit is not sign-extended into the
eligibility sum. There the induction step of level 3 fails, and ``CreditAboveLo`` fires in the
shaper unit testbench.

The upper bound is not proved by induction. A second harness (``fv_credit_upper``) checks
hiCredit of the highest CBS class by BMC to depth 45, at 10 Gb/s with f = 1/4 and no preemption.
Its selection chooses one frame at a time, releases it no earlier than 12 cycles after its sample
and once the wire is free, and gives the class under test every sample in which it is eligible
with a head frame. The bound counts the lower frame's wire time rounded up to whole slots,
because the next fragment starts only in the slot after its last word. It holds for any D
(``credit_bounds_upper_any_length``) and for D + 24 a multiple of 4
(``credit_bounds_upper_whole_words``), and the credit meets it exactly in step 37
(``credit_bounds_upper_cover``). The shaper unit testbench checks hiCredit of
the highest CBS class in every cycle of its bound phases, including one in which a lower frame of
the largest size is put on the wire each time the class becomes eligible (peak 4,048 bits against
a hiCredit of 4,240 bits, ``make unit UNIT=shaper``).

Protocol models
---------------

``make model`` runs two Murphi models with Rumur's own deadlock check. In each, a finished round
starts a fresh one, so the only legitimate end state has a successor and any other state without
one is reported.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - model
     - scope
     - states
     - run time
   * - ``preempt_stream``
     - fragments between the controller and the encoder: five preemptable frames, two express
       frames, two hold windows and a loss of verification
     - 107,222
     - under 1 s
   * - ``preempt_pipeline``
     - the controller cycle by cycle: both selection stages, the reservation, the lead countdown,
       the start, the cut decision at every word, resume, hold, and cancels for ``tx_ready_i`` low,
       a rate change and a step, with one express and two preemptable classes
     - 457,137
     - 14 s

The pipeline model checks that only one channel is booked for the wire, that a start always finds
the wire free and takes the frame at the head of its class, that no preemptable frame starts while
a remainder is pending, the frame and fragment counts, the minimum fragment, per-class order and
reassembled length at the encoder, and the express wait against its bound while no cancel, step,
rate change or hold occurs. It found the stale preemptable candidate above, which the controller
already refuses. It is scaled down: a lead of 4 cycles, fragments of at least 2 words, a gap of 1
cycle and one word per cycle. It leaves out gates and time left, the fit rule, the shapers, the
lower rates' slot spacing, a loss of verification, status changes and the remainder discard. Hold
is taken as the value for the transmit instant, so the model checks no timing of hold itself.
