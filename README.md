# Tullow-TSN

Tullow-TSN is an eight-class time-sensitive egress scheduler for one Ethernet port of up to
10 Gb/s, written in SystemVerilog for ASAP7 at 312.5 MHz. Frames from the switch fabric are stored
whole in a 64 KiB cell buffer and leave toward the MAC merge encoder under strict priority, a
time-aware gate list, a credit-based shaper per class, a CQF queue pair and frame preemption.

```
               +-------------+  rows   +----------------+  words  +------------------+
 fabric  ----> | tul_enqueue | ------> | tul_buffer_mgr | ------> | tul_preempt_ctrl | ----> encoder
 AXI4-Stream   +-------------+  cells  +----------------+         +------------------+
                     ^                  |  ^ head drop               ^         |
                     | gate now,        |  |                         |         | fragment starts
                     | CQF phase        v  |                         |         v  and cuts
                     |               +---------------+  candidates   |   +-----------------+
                     |               | tul_tx_select | --------------+   | tul_shaper_bank |
                     |               +---------------+                   +-----------------+
                     |                  ^         ^  shaper eligibility          |
                     |   gate state,    |         +------------------------------+
 1588 time ----> +-----------------+ ---+  time left, longest window, hold
                 | tul_gate_engine |
                 +-----------------+
 APB4 ---------> | tul_regfile     | ----> configuration to every unit, counters, irq_o
                 +-----------------+
```

The interface specification is `doc/interface.rst`, the design notes are `doc/design.rst`, the
test plan is `doc/testplan.rst` and the review cases with their tests are `doc/design_review.rst`.
Software sees the block through `sw/tul_regs.h`.

## Features

Built and tested at the top level (`make test`, on Verilator and Icarus):

- All eight classes end to end through the real buffer, selection and transmit path at 1, 2.5, 5
  and 10 Gb/s, with back-to-back 64-byte frames at line rate.
- Frame checks with per-class drop counters by reason, start-of-frame tracking on
  `s_axis_tuser_i[3]`, and exact per-cell admission with reserved and maximum cells per class.
- 64 KiB buffer of 512 cells in eight `fakeram7_256x256` macros, per-class frame queues, two read
  channels with row prefetch, head drop and channel discard that return a frame's chain unread.
- Gate control list of 1,024 entries after IEEE 802.1Q clause 8.6.9: admin and operational lists,
  compile, change time by modular reduction for base times any number of cycles in the past,
  cycle-time extension, cancel and replace of a pending change, copy-back with the list lock
  released in a stated cycle, hold and release, and time steps. Selection applies the
  length-aware fit rule against the time left at the transmit instant, and drops and counts a
  head frame that fits no window of its class (`DROP_NOWINDOW`).
- Credit-based shaper on every class with per-rate increments, so the slopes rescale with the link
  rate, per-byte charging with fragment overhead, freeze while the gate is closed, and
  saturation. Per-class modes (strict, CBS, CQF member, gated, gated with CBS) change at the
  class's next frame boundary.
- CQF on a configured queue pair, with the queue chosen at the first byte and `CQF_OVERRUN`
  counted.
- Express and preemptable transmission after IEEE 802.3br: cuts on 4-byte words at the first
  legal boundary for an express frame, a hold or a step, with `ADD_FRAG_SIZE` 0 to 3, resume before
  any other preemptable frame, the frame and fragment counts on the sideband, status changes only
  on an idle class, discard of a remainder with no usable window (`DROP_REMAINDER`), and
  `HOLD_ADVANCE`.
- APB4 register file with the complete register map, PSLVERR rules, counters and the interrupt.

## Running

```
make lint      # Verilator -Wall and slang on the shipped build, and the register header check
make elab      # Yosys read_slang: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests on Verilator and Icarus (TEST=, SIM=, SEED=, JOBS=)
make coverage  # line and branch coverage of rtl/ and the test plan's cover points (Verilator)
make mutants   # one-line faults against their tests
make model     # Murphi models of the fragment stream and the controller pipeline (outside CI)
make formal    # SymbiYosys proofs in parallel, with a time limit each (outside CI)
make synth     # OpenROAD flow synthesis for ASAP7 and timing (outside CI)
make pnr       # OpenROAD flow layout unit by unit, UNIT= for one (outside CI, hours)
make gatesim   # the synthesized netlist from X in Icarus under one top-level test (outside CI)
```

`.ci/run` installs what it needs and runs `make lint`, `make elab`, `make test`, `make coverage`
and `make mutants`. The design builds and tests from this repository alone.

Each testbench is built once per simulator, and a build whose sources, tool version and options
are unchanged is not repeated. Verilator always builds with line and user coverage, so `make test`
leaves a coverage data file for every Verilator run and `make coverage` only runs again what has
changed since. The mutant runs use the same build options and share its compiler cache. Runs start
longest first, from the run times in `dv/tests/durations.tsv`, which
`scripts/run_tests.py --record-durations LOG` rewrites from the output of a regression.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| 64-byte line rate at 10 Gb/s | one frame every 21 cycles | 1,200 frames, every gap 21 cycles | `make test TEST=line_rate_64` |
| gate accuracy | first word within 2 cycles of the opening | 0 cycles worst over 40 openings at the four rates, with enqueue traffic | `make test TEST=gate_accuracy` |
| express blocking | bound plus one gap | equal to the bound at all four rates and `ADD_FRAG_SIZE` 0 to 3 (35 to 837 cycles), at most 689 of 837 behind cuttable frames | `make test TEST=preempt_express_blocking` |
| CBS bandwidth | idleSlope within 0.1% over 10,000 frames | +0.0051%, -0.0072% and -0.0068% for slopes 0.25, 0.15 and 0.10 with two strict classes below | `make test TEST=cbs_bandwidth` |
| CBS bandwidth after a rate change | the slope's fraction of the new rate | within 0.0012% at every rate for slopes 0.3 and 0.95 | `make test TEST=cbs_rate_negative_credit`, `TEST=cbs_rate_large_slope` |
| store and forward release | within 16 + 12 cycles of `tlast` | 16 cycles at every rate | `make test TEST=release_timing` |
| list compile and copy-back, 1,024 entries | 66 us and 3,200 cycles at most (specification) | 10,244 cycles to publish, 3,162 from swap to done | `make unit UNIT=gate_engine` |
| list lock release | exactly 4 x length + 64 cycles after the change sample | exact in every change of the unit testbench, 4 to 1,024 entries | `make unit UNIT=gate_engine` |
| data RAM first word after a reservation | 8 cycles at most | 6 cycles worst over seeds 1 to 40 | `make unit UNIT=buffer_mgr SEED=n` |
| line and branch coverage of rtl/ | 90% each | 96.6% of lines and 94.9% of branches over the Verilator regression (macro models excluded) | `make coverage` |
| test plan cover points | every point and bin hit | 50 of 50 points, every bin hit, none excluded | `make coverage` |
| 312.5 MHz at the ASAP7 slow corner | no negative slack | +163 ps setup at WC, +14 ps hold at BC, synthesized netlist only | `make synth` |

The CBS figures and the express blocking table are Verilator runs. On Icarus the bandwidth tests
run 1,000 CBS frames and the rate tests 10-frame windows, and the express blocking test measures
10 and 5 Gb/s only, because the full loads take well over ten minutes there.

### Synthesis

`make synth` runs the stock OpenROAD flow on `syn/config.mk` and `syn/constraints.sdc` in a
copy under `build/syn`. Yosys with the slang frontend maps the full-size design onto ASAP7 RVT
cells and the fakeram7 macros, and OpenSTA times the netlist with the 3.2 ns clock, setup at the
slow corner (WC) and hold at the fast corner (BC). The seven units keep their own hierarchy so
that cells can be counted per unit. The run takes about 9 minutes and fails on negative slack or on
a report that is missing or cannot be parsed.

| unit | standard cells | macros |
| --- | ---: | --- |
| enqueue | 7,961 | |
| buffer manager | 29,216 | 8 `fakeram7_256x256`, 4 `fakeram7_256x32` |
| gate engine | 60,014 | 8 `fakeram7_256x256` |
| shaper | 25,786 | |
| selection | 5,470 | |
| preemption controller | 5,381 | |
| register file | 19,135 | |
| top level | 5 | |
| total | 152,968 | 20 |

| check | corner | worst slack | failing endpoints |
| --- | --- | ---: | --- |
| setup | WC | +469 ps | 0 of 24,467 |
| hold | BC | +14 ps | 0 of 24,467 |

The clock is ideal and the nets carry no wire load, because nothing is placed yet. Recovery and
removal are not checked either, as the reset tree is not buffered before placement. Wires will take
a share of every margin, and we therefore also count the setup endpoints with less than 1 ns of
slack, which hold more than about two adder delays of logic:

- Buffer manager, 29 endpoints in the two read channels (FIFO count and pointers, frame records
  and word index), worst +574 ps on a path from `tx_ready_i`, which the constraints let arrive at
  half the period.
- Register file, 54 endpoints, 46 of them on `list_req_o`, worst +821 ps from `paddr_i`.
- Preemption controller, 16 endpoints, worst +862 ps from `tx_ready_i`.
- Shaper, 35 endpoints, 33 of them credit registers, worst +988 ps from `mac_link_rate_i`.
- Two port paths, worst `penable_i` to `pslverr_o` with +469 ps.

The admission decision used to run from the held-cell counts through `tul_enqueue` and back into
the buffer manager's counters, class queues, free list and descriptor RAM address in one cycle,
with +75 ps. The enqueue now registers the request and the abort, no enqueue endpoint has less
than 1 ns of slack, and the worst one (+1,381 ps) is a fabric input path.


### Layout

At about 151,000 cells the design is far over the 40,000 that the flow routes whole, so `make pnr`
lays it out unit by unit in `build/pnr`, each unit as the top of its own run from the same
`syn/config.mk` and `syn/constraints.sdc` (`TUL_UNIT` picks the top). The gate engine is over the
limit on its own, and its six submodules are laid out apart: the executor with the resync and
time-left blocks (about 33,000 cells), the compiler, the change logic, the list RAM arbiter with
its eight macros, the time base and the output stage. The registers of `tul_gate_engine` itself and
the reset synchronizer of the top level are in no layout.

Every run goes through floorplan, placement, clock tree, global and detailed routing on three
threads. `syn/pnr_report.tcl` then extracts the routed wires with OpenRCX and times setup and
recovery at WC and hold and removal at BC, and `scripts/pnr_report.py` prints one line per unit.
A unit passes with every net routed, no router DRC violation and no negative slack, and the
script fails on anything else, including a report that is missing or cannot be parsed.

The SDC applies to a unit as follows:

- Every input and output gets the same budgets as the ports of the full design (30% of the
  period, 50% for the APB inputs and `tx_ready_i`), with the minimum delays for hold.
- `rst_ni` of a unit is the output of the reset synchronizer, so it is timed like data, and
  recovery and removal are checked at every flop. At the top level it is a false path.
- A path that crosses two units through logic on both sides is split by these budgets. The
  admission path uses about 1.85 ns in `tul_enqueue` and 1.2 ns in the buffer manager, inside
  both budgets, and it is timed whole only on the netlist of `make synth`.
- A unit with wide ports and little logic is pin-limited at 40% utilization, so the preemption
  controller and selection are placed at 25%, enqueue at 30% and the gate output stage at 5%.

| unit | cells | area (um²) | routed | DRC | setup at WC | hold at BC | make target |
| --- | ---: | ---: | --- | ---: | ---: | ---: | --- |
| preemption controller | 5,871 | 729 | yes | 0 | +176 ps | +16 ps | `make pnr UNIT=preempt_ctrl` |
| selection | | | not run | | | | `make pnr UNIT=tx_select` |
| enqueue | | | not run | | | | `make pnr UNIT=enqueue` |
| register file | | | not run | | | | `make pnr UNIT=regfile` |
| shaper | | | not run | | | | `make pnr UNIT=shaper_bank` |
| gate output stage | | | not run | | | | `make pnr UNIT=gate_output` |
| gate time base | | | not run | | | | `make pnr UNIT=gate_timebase` |
| gate change logic | | | not run | | | | `make pnr UNIT=gate_change` |
| gate compiler | | | not run | | | | `make pnr UNIT=gate_compiler` |
| gate list RAM arbiter | | | not run | | | | `make pnr UNIT=gate_ram_arb` |
| buffer manager | | | not run | | | | `make pnr UNIT=buffer_mgr` |
| gate executor | | | not run | | | | `make pnr UNIT=gate_executor` |

## Known issues

Failing tests, each listed in `dv/tests/known_failing.list` with its reason:

- `gate_fit_fraction`: the time left counts from the whole nanoseconds of the transmit instant, so a
  63-byte frame starts in a 60 ns window 0.6 ns after the opening and its FCS ends 0.6 ns after the
  close.
- `gate_long_entries`: on Icarus only, at +scale=10: no frame of the class follows the 25 us window
  at 1 Gb/s.
- `gate_copyback_short_early` and `gate_copyback_short_late` (Verilator only): after two or four
  1,024-entry changes, a change to a list of four entries (the first four of the running list, with
  its 200 us cycle) refuses an admin entry write whose access phase begins in its release cycle
  R = S + 4 x 4 + 64, so the list is still locked in R.

Found by reasoning, with no test yet:

- A write of 0x0044 to 0x005C or of `CONFIG_CHANGE` whose access phase falls in the last cycle
  before `LIST_LOCKED` reads 1 is accepted, but its strobe reaches the change flow one cycle
  later, after the swap has begun. The pending change is then neither cancelled nor replaced.

Targets and checks not met or not run:

- `make formal` is not yet part of `.ci/run`, and it fails today because two proofs are not decided
  within the limit of 900 s per proof. The credit-bounds proof (k-induction, depth 1, with
  strengthening invariants on the credit machine) passes its base case, but its induction step did
  not finish in 10 minutes alone or in 900 s within the whole run. A single step of the 40-bit
  credit arithmetic already takes 24 s to 150 s depending on the solver, so the lower bound is not
  proved and is checked in simulation only (`make unit UNIT=shaper`). The upper bound (hiCredit) is
  checked in the shaper unit testbench and not proved. The gate exclusion proof (`formal/gate_exclusion`)
  is bounded and checks class 0 only, by symmetry. From reset it reaches the change from no list
  and the first entry of the new list (depth 22, 2 min 9 s). From a running list it reaches entry
  boundaries, a wrap and the arming of a change, but not the swap that cuts the cycle or any entry
  of the list after it (depth 12, 2 min 50 s). Its cover tasks pass, and k-induction was not tried
  to the end.
- `make formal` is not yet part of `.ci/run`, and it fails today because two proofs are not
  decided within the limit of 900 s per proof. The credit-bounds proof (k-induction, depth 1,
  with strengthening invariants on the credit machine) passes its base case, but its induction
  step did not finish in 10 minutes with bitwuzla. A single step of the 40-bit credit arithmetic
  already takes 24 s to 150 s depending on the solver, so the lower bound is not proved. The
  upper bound (hiCredit) is checked in the shaper unit testbench and not proved. The gate
  exclusion proof (`formal/gate_exclusion`) is bounded and checks class 0 only, by symmetry. From
  reset it reaches the change from no list and the first entry of the new list (depth 22, 2 min
  9 s). From a running list it reaches entry boundaries, a wrap and the arming of a change, but not
  the swap that cuts the cycle or any entry of the list after it (depth 12, 2 min 50 s). k-induction
  was not tried to the end.
- The other proofs are bounded and pass: cell conservation (depth 14, 4 min 20 s) and class order
  (depth 20, 9 min 6 s) on the buffer manager, and the preemption proofs (`formal/preempt`, depths
  38 to 50, 2 to 3 minutes each), which run at 10 Gb/s only, with a stand-in for selection, and
  reach the first cut after reset but not the final fragment of a cut frame. No proof is
  k-induction. These times are of one job at a time (`make formal PROOF=name`). A whole run with
  `make formal FORMAL_JOBS=3` at a load average near 50 took 32 minutes, with cell conservation at
  575 s and class order at 760 s, and ended with the two failures above.
- `make pnr` does not exist, and `syn/constraints.sdc` names only the top-level ports, so it cannot
  yet constrain a unit laid out on its own. Timing has been run only on the synthesized netlist,
  with an ideal clock, no wires and no reset recovery checks. The design has about 153,000 cells
  against 20,000 to 45,000 in the plan, most of them in the gate engine (58,000), buffer manager
  (30,000) and shaper (27,000).
  (depth 20, 9 min 6 s) on the buffer manager, and the preemption proofs (`formal/preempt`,
  depths 38 to 50, 2 to 3 minutes each), which run at 10 Gb/s only, with a stand-in for
  selection, and reach the first cut after reset but not the final fragment of a cut frame. No
  proof is k-induction.
- `make pnr` has been run to the end for the preemption controller only, which passes. Layout of
  one unit took 85 minutes on a shared machine, so the other eleven units and gate engine parts
  were not run, and the admission path, the largest units and the macro placement of the buffer
  manager and the gate list RAM have not been through layout. The cells counted per unit in the
  layout table include the buffers and hold cells that the flow adds. The design has about 151,000
  cells against 20,000 to 45,000 in the plan, most of them in the gate engine (58,000), buffer
  manager (29,000) and shaper (27,000).
- `gate_random` makes no time step while a class is in gated with CBS mode, and has no class in
  that mode when the base time lies in the past, because the credit monitor does not model the
  closure of up to 1.5 us after a step and sees a new list only from the change time read back.
  Steps with preemption active, steps while a change is pending and backward steps to before the
  change time of the running list are not generated either.
- The test plan's cover points are prose. No cover property counts them, so `make coverage`
  measures lines and branches only.
- `.ci/run` took 28 minutes on a clean clone with an empty HOME, on 8 cores shared with other
  work, against the ten-minute aim for lint, elab and test. The longest single run is
  `gate_copyback` on Icarus (a 1,024-entry list and its copy-back), about 20 minutes.
- The cover points are counted on Verilator only, because Icarus has no covergroups. A run that
  an assertion stops (a failing test above) leaves no coverage data, so `make coverage` runs it
  again and counts nothing from it.
- `make test` is far over the ten-minute aim for lint, elab and test. Its runs add up to 143
  minutes on this machine (8 cores at a load average of 27 to 55 from other work), and
  `make test JOBS=2` took 75 minutes in list order. The longest run, `gate_copyback` on Icarus (a
  1,024-entry list and its copy-back), took 24 minutes, so no order of the runs brings `make test`
  below that. With 8 jobs the recorded run times give about 24 minutes longest first against 34
  in list order, a figure computed from those times and not measured. `make coverage` used to
  build the Verilator testbench again and repeat every Verilator run (an 11-minute build and 14
  minutes of runs with 2 jobs, timed apart). After `make test` on the same sources it now builds
  and runs nothing (10 seconds with `make coverage JOBS=2`). A whole `.ci/run` has not been timed
  since.

Deviations and weaknesses:

- The time left is taken from the whole nanoseconds of the transmit instant, so it can be up to
  one nanosecond longer than the specification's value when the instant has a fraction. In
  `gate_fit_fraction` a 63-byte fabric frame (60.0 ns at 10 Gb/s) starts in a 60 ns window whose
  first selection instant lies 0.6 ns after the opening, and its FCS ends 0.6 ns after the close.
  No rule on a whole-nanosecond time left is exact at 10 Gb/s, because frame times there fall on a
  0.8 ns grid. With 63.5 ns to the close a 63.2 ns frame fits and a 64.0 ns frame does not, and no
  whole number of nanoseconds separates the two.
  Taking 1 ns off when the instant has a fraction keeps that frame back, but the frames that fit
  exactly in `gate_fit_64` (at 10, 5 and 2.5 Gb/s) and `gate_cancel_boundary` then wait as well,
  and the top-level eligibility monitor reports the port idle. The fit rule in selection and the
  fragment size before a close need the fraction of the instant next to the time left.
- A time step that arrives in the cycle of a planned start is not seen for that frame, which can
  then leave into a gate that is closed at the stepped time. A step 1 to 6 cycles before the
  planned start cancels it (`make test TEST=gate_step_lead`), and so does a step 26 cycles before
  it, while one 27 cycles before it does not (`make test TEST=gate_step_range`).
- The gate engine takes a `CLASS_MODE` change at once, while the shaper waits for the class's
  frame boundary. A change into a gated mode can therefore close the gate under a frame of that
  class that is reserved or on the wire. The specification tells software to make that change
  with the class empty or the gate list disabled.
- A pending change can no longer be cancelled from 16,800 ns before its change time, or from the
  start of the last entry of a cycle it extends, because a time left already reported may count on
  it. The change-time margin for a frame on the wire uses the largest allowed frame (2,048 bytes at
  1 Gb/s) rather than `MAX_FRAME`, which is stronger than required.
- A frame offered by one selector while its class's express or preemptable status is still
  changing is refused until the class is idle, and that selector offers no other class meanwhile,
  for at most one frame time of the class. An express candidate whose class has a preemptable
  frame reserved, on the wire or preempted is refused, and the cut made for it sends nothing in
  its place.
- `RELEASE_ADVANCE` reads 0, because the hold is evaluated at the transmit instant.
- The bound of 32 cycles from a head drop to the return of its cells is argued from the design.
  The buffer manager unit testbench checks 24 cycles for each drop, and no test drops all eight
  heads at once.
- The credit monitor checks hiCredit only under the interference that the specification assumes,
  so it is left unchecked above a strict class that sends, after refused first words and after a
  rate change under an unfinished charge, until the credit is back to 0.
- The Murphi pipeline model has no gates, fit rule, shapers, lower-rate slot spacing, loss of
  verification or remainder discard (design notes, Protocol models).
- Mutants: all 30 drawn rows that still build run in `make mutants`. m021, m025, m026 and m030 are
  proved equivalent by the scripts in `mutants/equiv/`. m013 and m016 change reset values that are
  never read before they are loaded and are waived as equivalent (`mutants/waivers.tsv`), because a
  miter proof from reset did not finish reliably within the CI limit. m017's line is gone, and
  m031 was drawn for the same unit.
- Icarus runs shorter loads, because the full ones take well over ten minutes there:
  `random_traffic` (300 frames a phase), `preempt_random` (60 frames a rate), `cbs_bandwidth` and
  `cbs_bandwidth_preempt` (1,000 CBS frames), the rate tests (10-frame windows),
  `preempt_express_blocking` (10 and 5 Gb/s), `gate_accuracy` (two openings per class and rate),
  `gate_long_entries` (windows of 10 to 100 us), `gate_cancel_boundary` (cancels 1 and 8 cycles
  before the boundary) and the gate engine unit testbench (`+short`, design notes).
- The preemption and transmit path unit testbenches share their DUT wiring, rate tables, clock,
  class queues and run control (`dv/unit/tx_core.svh` and `dv/unit/tx_rules.svh`), and
  `duplicates` still pairs their `defaults` tasks (9 lines of the same shape with other values)
  and their file lists.
  before the boundary), `gate_copyback` (the admin entry writes around the release cycle, without
  the register writes) and the gate engine unit testbench (`+short`, design notes). The two
  `gate_copyback_short_` tests run on Verilator only.
  `gate_long_entries` (windows of 10 to 100 us, frames of at most 1,237 bytes),
  `gate_cancel_boundary` (cancels 1 and 8 cycles before the boundary), `gate_random` (one phase,
  with the 1,024-entry list, against twelve) and the gate engine unit testbench (`+short`, design
  notes).
- The duplicated stretches between the proof harnesses of cell conservation and class order have
  not been folded into shared files. The preemption and transmit path unit testbenches share their
  DUT wiring, rate tables, clock, class queues and run control (`dv/unit/tx_core.svh` and
  `dv/unit/tx_rules.svh`), and `duplicates` still pairs their `defaults` tasks (9 lines of the
  same shape with other values) and their file lists.
- With random initial state, the outputs are unknown until the first clock edge of the power-up
  reset, because the reset input has no falling edge in simulation. The testbench checks reset
  outputs from that edge on.
