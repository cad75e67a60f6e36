# Free list proof

The harness `fv_free_list.sv` places `tul_buf_free_list` alone, with the same port counts as in
the buffer manager (four chain return ports and two link readers). Its link memory is the real
`tul_ram_2p` on the `fakeregfile_128x64` model. The read data of that memory only reaches the list
head and the cell identities, which are outside the cone of both checks, so the model build
removes the memory and no abstraction of it is needed.

Every port of the free list is a free input. The assumptions describe only how the other units
space their returns and chain writes, and which frame a one-cell abort can come from. The harness
checks the conditions of the RTL assertions `ReturnNoOverflow` and `SpareOverflow` as immediate
assertions on the signals of the DUT. In the Verilator builds the same conditions run as the
concurrent assertions of the free list.

## Properties

| assertion | property |
| --- | --- |
| `ReturnNoOverflow` | The chains in the return queue plus the chains pushed in this cycle never exceed `ReturnDepth` = 9. |
| `SpareOverflow` | A one-cell abort never finds the spare stack full unless a take pops it in the same cycle. |

The harness sums the queue count in full width, so a sum past 15 cannot wrap as it would in the
4-bit compare of the RTL assertion.

## Assumptions

Arrivals are spaced as follows, each by its own counter of the cycles since its last event:

- a multi-cell abort (`abort_i` valid with a count other than 1) comes at least 33 cycles after
  the last one,
- each channel return port (`return_i[0]` and `return_i[1]`) takes at most one chain in 15
  cycles,
- a chain write comes at least 29 cycles after the last one.

Head drops use one free pulse input that stands for the pulses of all classes. Pulses are at least
2 cycles apart. Every pulse returns exactly one chain, on drop port 2 or 3, between 1 and
`DropReturnMax` cycles after the pulse. A shift register holds the pulses whose chains are not
back yet. Each drop return is matched to the oldest of them, every return must find one, and a
pulse that reaches `DropReturnMax` must be matched in that cycle. Matching the oldest first loses
no behaviour, because the free list cannot tell two dropped chains apart and the oldest pulse has
the earliest deadline. The return in the pulse cycle is left out because the buffer manager
registers the pulse before it returns the chain.

The open frames are modelled as two slots, each holding no cell, one cell or more:

- a take goes to a slot chosen freely,
- a slot can be emptied freely before the take of its cycle, which stands for a commit, an abort
  of more cells or an abort of no cell,
- a one-cell abort must name a slot that holds exactly one cell after the take of its cycle and
  empties it.

A take and a one-cell abort of the same frame can meet in one cycle, because the buffer manager
can serve a waiting request of the frame that it aborts, and the abort then counts that cell. The
slots are not tied to the aborts of more cells, which leaves those freer than in the buffer
manager.

Everything else is free. This includes the cell numbers, the counts of the returned chains
(including 0), the link read requests and takes while no cell is offered.

## Method

A first `abc pdr` run on the DUT condition alone had not finished after 8 minutes, and a
k-induction of it had not passed at k = 16 after about 4 minutes. On a chain-write cycle the
count fields of the queued chains and the list state decide whether a chain still leaves, and the
solvers carried that state along. The proof is therefore split in two.

The harness keeps a queue count under the slowest service (`slow_count_q`). It takes the same
pushes and loses a chain only when it is not empty and no chain write is offered.

- `arrivals` proves with `abc pdr` that this count plus the pushes of the cycle never exceeds 9
  (`SlowNoOverflow`). Its cone holds only the arrival model, so the DUT state drops out. The same
  run proves that the count stays at or below 9, that no two open pulses are adjacent and that
  every spacing counter stays between 1 and its gap.
- `queue` assumes `SlowNoOverflow` and proves by k-induction that the DUT queue never holds more
  chains than `slow_count_q` (`SlowerService`), and with it `ReturnNoOverflow`. This holds
  because the free list loses a chain whenever the slow queue does (`ReturnService`) and can also
  recycle or adopt beside a chain write.
- `spare` proves `SpareOverflow` by k-induction, together with the invariant that the spare cells
  and the slots that hold exactly one cell never number more than two (`SpareFrames`).

All four proofs are unbounded. The assumption in `queue` is sound because `arrivals` proves
it on the same harness under the same assumptions.

`arrivals_late` repeats `arrivals` with drop returns up to 10 cycles after the pulse. This is the
wait that `DropReturnWait` in the buffer manager allows, because it counts its 9 cycles from the
first cycle in which the drop is pending.

## Results

Every task was run with `make formal FORMAL_JOBS=2` and `PROOF` naming the five tasks, on the
shared 8-core machine at a load of about 5 to 8. Times are wall-clock times of the whole task.

| task | engine | result | time |
| --- | --- | --- | ---: |
| `free_list_arrivals` | `abc pdr` | pass, unbounded | 118 s |
| `free_list_arrivals_late` | `abc pdr` | pass, unbounded | 140 s |
| `free_list_queue` | `smtbmc bitwuzla`, k-induction | pass at k = 2 | 1 s |
| `free_list_spare` | `smtbmc bitwuzla`, k-induction | pass at k = 2 | 1 s |
| `free_list_cover` | `smtbmc bitwuzla`, depth 16 | pass | 25 s |

The cover task reaches these states under all assumptions:

| cover | state | step |
| --- | --- | ---: |
| `SpareFull` | two spare cells | 5 |
| `QueueSeven` | 7 chains in the return queue | 12 |
| `QueueFull` | queued chains plus pushes of exactly 9 | 15 |

`QueueFull` shows that the depth of 9 is reached, so no smaller queue meets these spacings.

## Faults

Each fault was applied to a copy of the RTL or of the harness in `build/`:

| fault | proof |
| --- | --- |
| a one-cell chain at the queue head waits for prefetch room instead of being appended | `queue` fails (`SlowerService` and `ReturnNoOverflow` in induction), a BMC run fails `SlowerService` at step 7 and, without that check, `ReturnNoOverflow` at step 17 |
| a take uses the prefetch first and the spare stack only when the prefetch is empty | `spare` fails (`SpareOverflow` in induction), a BMC run fails `SpareOverflow` at step 5 |
| channel returns allowed 3 cycles apart instead of 15 | `arrivals` fails `SlowNoOverflow` with a trace of 29 steps |
| no constraint on one-cell aborts | a BMC run of `spare` fails `SpareOverflow` at step 4 |

## Not covered

- The spacings are assumed here and argued in the design notes (Buffer manager). The units that
  make them assert them in the Verilator builds: the enqueue (`NextCellSpacing`,
  `LongAbortSpacing`, with `AllocLatency` of the buffer manager for the 29 cycles between chain
  writes), the preemption controller (`ChanEndSpacing`), selection (`DropsAdjacent`) and the
  buffer manager (`DropReturnWait`). None of these is proved.
- The slot model of the open frames is not checked against the records of the buffer manager.
- The other assertions of the free list (`TakeEmpty`, `ListBound`, `PrefetchOverflow` and the
  chain counts) are not part of this proof. The free takes and the free chain counts can break
  them here without affecting either check.
