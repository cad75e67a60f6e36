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
  channels of two rows each with row prefetch, data RAM grants in order of need (enqueue write,
  refill, first row of a reserved frame, prefetch), two enqueue row buffers, and head drop and
  channel discard that return a frame's chain unread. The free list takes every returned chain in
  the cycle it arrives, keeps two spare cells for one-cell aborts, and links cells in a memory
  with one read and one write port (one `fakeregfile_128x64`, four links to a row).
- Gate control list of 1,024 entries after IEEE 802.1Q clause 8.6.9: admin and operational lists,
  compile, change time by modular reduction for base times any number of cycles in the past (one
  reducer shared by the change logic and the resync after a step),
  cycle-time extension, cancel and replace of a pending change, copy-back with the list lock
  released in a stated cycle, hold and release, and time steps (a step at or past the change time
  of a pending change swaps first and resynchronises the new list). Selection applies the
  length-aware fit rule against the time left at the transmit instant, and drops and counts a
  head frame that does not fit the longest window of its class less 3.3 ns, one time advance
  (`DROP_NOWINDOW`), with no drop at the sample after a drop.
- Credit-based shaper on every class with the increment of the current rate held per class, so
  the slopes rescale with the link rate, one debit sequence for the fragment on the wire,
  per-byte charging with the frame's own overhead once, freeze while the gate is closed, and
  saturation. Per-class modes (strict, CBS, CQF member, gated, gated with CBS) change at the class's next
  frame boundary.
- CQF on a configured queue pair, with the queue chosen at the first byte and `CQF_OVERRUN`
  counted.
- Express and preemptable transmission after IEEE 802.3br: cuts on 4-byte words at the first
  legal boundary for an express frame, a hold or a step, with `ADD_FRAG_SIZE` 0 to 3, resume before
  any other preemptable frame, the frame and fragment counts on the sideband, status changes only
  on an idle class, discard of a remainder with no usable window (`DROP_REMAINDER`), and
  `HOLD_ADVANCE`. While preemption is active, a preemptable head frame, of a gated class or not,
  that fits no window free of Set-And-Hold-MAC is dropped and counted (`DROP_NOWINDOW`).
- APB4 register file with the complete register map, PSLVERR rules, the interrupt, and exact
  counters kept in one `fakeram7_256x32` with a small accumulator per counter.

## Running

```
make lint      # Verilator -Wall and slang on the shipped build, and the register header check
make elab      # Yosys read_slang: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests on Verilator and Icarus (TEST=, SIM=, SEED=, JOBS=)
make coverage  # line and branch coverage of rtl/ and the test plan's cover points (Verilator)
make mutants   # one-line faults against their tests
make model     # Murphi models of the fragment stream and the controller pipeline (outside CI)
make formal    # SymbiYosys proofs in parallel, with a time limit each
make synth     # OpenROAD flow synthesis for ASAP7 and timing (outside CI)
make pnr       # OpenROAD flow layout of every unit and gate engine part, extracted and timed (outside CI, hours)
make gatesim   # the synthesized netlist from X in Icarus, reset run and one top-level test (outside CI)
```

`.ci/run` installs what it needs and runs `make lint`, `make elab`, `make test`, `make coverage`,
`make mutants` and `make formal`. The design builds and tests from this repository alone. On a
clean clone of commit f3686d5 with an empty HOME, on this 8-core machine shared with layouts,
`.ci/run` took about 3 hours and failed in `make mutants`: `make test` 192 passed and 0 failed,
`make coverage` 97.1% of lines and 95.5% of branches, `make formal` 33 of 33 proofs passed, and
the equivalence proof of m025 failed, because its harness did not compare the reducer's new operand
load flag. The harness now compares it and `mutants/equiv/run.sh m025` passes, but `.ci/run` has
not been run again since.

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
| CBS bandwidth | idleSlope within 0.1% over 10,000 frames | +0.0007%, -0.0035% and -0.0027% for slopes 0.25, 0.15 and 0.10 with two strict classes below, and +0.0012%, +0.0019% and +0.0007% with preemption and cuts (`TEST=cbs_bandwidth_preempt`) | `make test TEST=cbs_bandwidth` |
| CBS bandwidth after a rate change | the slope's fraction of the new rate | within 0.0012% at every rate for slopes 0.3 and 0.95 | `make test TEST=cbs_rate_negative_credit`, `TEST=cbs_rate_large_slope` |
| store and forward release | within 16 + 12 cycles of `tlast` | 16 cycles at every rate | `make test TEST=release_timing` |
| list compile and copy-back, 1,024 entries | compile and change time within 66 us, copy-back ended by the release cycle R = S + 4 x 1,024 + 64 (specification) | 10,244 cycles to publish, copy-back ended 4,056 cycles after the swap | `make unit UNIT=gate_engine` |
| list lock release | exactly 4 x length + 64 cycles after the change sample | exact in every change of the unit testbench, 4 to 1,024 entries, and for the admin entry writes in R - 1 and R of four-entry changes on and off the time grid | `make unit UNIT=gate_engine`, `make test TEST=gate_copyback_short_alone` |
| data RAM first word after a reservation | 8 cycles at most | 5 cycles worst over seeds 1, 2, 3, 7, 11, 19, 23 and 31, and every first word valid 3 cycles before its planned start in the 10 Gb/s lead case | `make unit UNIT=buffer_mgr SEED=n` |
| line and branch coverage of rtl/ | 90% each | 97.1% of lines and 95.5% of branches over the Verilator regression (macro models excluded) | `make coverage` |
| test plan cover points | every point and bin hit | 50 of 50 points, every bin hit, none excluded | `make coverage` |
| 312.5 MHz at the ASAP7 slow and fast corners | no negative slack | synthesized netlist: setup +270.6 ps at WC and +386.2 ps at BC, hold +11.0 ps and 0.0 ps after hold repair; layouts: 12 of 14 parts routed with no negative slack, the buffer manager and the gate list RAM port not routed (not met, Layout) | `make synth`, `make pnr` |
| area (architecture budget) | at most 50,000 standard cells and about 10,000 flops | 142,066 cells and 20,606 timing endpoints, synthesized netlist (not met) | `make synth` |

The CBS figures and the express blocking table are Verilator runs. On Icarus the bandwidth tests
run 1,000 CBS frames and the rate tests 10-frame windows, and the express blocking test measures
10 and 5 Gb/s only, because the full loads take well over ten minutes there.

### Proofs

`make formal` runs every task of `formal/*/*.sby` at 4 classes and 16 list entries, in parallel,
with a limit of 1,500 s each. Each property is also a concurrent assertion in the Verilator builds.
The times below are wall-clock times of the `make formal` step of one `.ci/run` on this 8-core
machine with 8 jobs. On the same machine under a load of 30 to 40, `gate_exclusion_swap` took
847 s and `class_order_bmc` 900 s with 2 jobs, which is why the limit was raised from 900 s to
1,500 s.

| proof | property | method | result | time |
| --- | --- | --- | --- | ---: |
| `gate_exclusion_install` | a gate reported open stays open for the time left it reports, from reset through the first list change | BMC, depth 22 | pass | 124 s |
| `gate_exclusion_running` | the same, from a running list through boundaries, a wrap and the arming of a change | BMC, depth 12 | pass | 98 s |
| `gate_exclusion_swap` | the same, from an armed change through the swap that cuts or extends a cycle and two entry boundaries of the new list | BMC, depth 21 | pass | 459 s |
| `cell_conservation_bmc` | free + held cells = 512 and the free pool is consistent | BMC, depth 14 | pass | 249 s |
| `class_order_bmc` | frames of one class leave the buffer in arrival order | BMC, depth 20 | pass | 428 s |
| `preempt_fragment_size` | fragment minimums, short frames never cut, through the real selection | BMC, depth 50, link rate picked once and held | pass | 138 s |
| `preempt_express_progress` | a preemptable fragment leaves the wire within the express blocking bound, through the real selection | BMC, depth 50, link rate picked once and held | pass | 125 s |
| `preempt_cover` | the final fragment of a cut frame reaches the port (10 Gb/s, steered traffic) | cover, depth 82 | reached at step 79 | 160 s |
| `preempt_order_steady`, `preempt_order_toggle` | no frame of a class overtakes its preempted frame (stand-in for selection, 10 Gb/s) | BMC, depths 38 and 40 | pass | 107 s, 149 s |
| `credit_bounds_level1` to `credit_bounds_level6` | credit stays at or above loCredit, in six levels of invariants, level 5 as one task per class | k-induction, depth 1 | pass | 10 s to 307 s a task, 1,848 s in all |
| `credit_bounds_upper_whole_words` | credit of the highest CBS class stays at or below hiCredit, 10 Gb/s, f = 1/4, D + 24 a multiple of 4 | BMC, depth 45 | pass | 71 s |
| `credit_bounds_upper_any_length` | the same for any D | BMC, depth 45 | pass | 81 s |
| `free_list_arrivals`, `free_list_arrivals_late` | the return queue under its slowest service, with its assumed return gaps, never holds more than 9 chains (drop returns up to 9 and 10 cycles after the pulse) | `abc pdr` | pass, unbounded | 144 s, 171 s |
| `free_list_queue` | the free list's return queue never holds more than that queue (`ReturnNoOverflow`) | k-induction, k = 2 | pass | 1 s |
| `free_list_spare` | the spare stack never overflows (`SpareOverflow`) | k-induction, k = 2 | pass | 1 s |

The hiCredit harness models selection as one frame chosen at a time, released no earlier than 12
cycles after its sample and once the wire is free, with the class under test winning every
sample in which it is eligible with a head frame. Its cover task (`credit_bounds_upper_cover`,
18 s) reaches a credit exactly at hiCredit in step 37 with D + 24 a multiple of 4.

The free list's cover task (`free_list_cover`, 20 s) reaches two spare cells and a return queue
plus pushes of exactly 9 chains, so the depth of 9 is needed under the assumed gaps. The free list
times are from the `.ci/run` of commit cd178df, the other times from an earlier `.ci/run`.

The cover tasks of the buffer, credit and gate exclusion proofs also pass, which shows that the
events their harnesses name are reached within the depth (`formal/gate_exclusion/README.md`). The
preemption proofs have no cover task, and `formal/preempt/README.md` states what their depth
reaches.

### Synthesis

`make synth` runs the stock OpenROAD flow on `syn/config.mk` and `syn/constraints.sdc` in a
copy under `build/syn`. Yosys with the slang frontend maps the full-size design onto ASAP7 RVT
cells and the fakeram7 macros, and OpenSTA times the netlist with the 3.2 ns clock, setup and
hold at both the slow corner (WC) and the fast corner (BC). The constraints give the ideal clock a
setup and a hold uncertainty, every data input the drive of a `BUFx2` and every output a 4 fF
load, each with its reason in `syn/constraints.sdc`. The seven units keep their own hierarchy so
that cells can be counted per unit.

Before timing, `syn/timing.tcl` repairs hold on the synthesized netlist with `repair_timing -hold`,
with the same ideal clock and uncertainty. The layout flow repairs hold in the same way once the
clock tree is built, so the netlist that is timed holds the buffers that any layout adds, and the
count is reported. The run fails on negative slack, on a constraint problem, or on a report that
is missing or cannot be parsed. It took 25 minutes on two threads while layouts loaded the machine.

The figures below are from one run of `make synth` on the design of this release (the RTL of
commit e362101).

| unit | standard cells | macros |
| --- | ---: | --- |
| enqueue | 6,350 | |
| buffer manager | 24,994 | 8 `fakeram7_256x256`, 2 `fakeram7_256x32`, 1 `fakeregfile_128x64` |
| gate engine | 68,447 | 8 `fakeram7_256x256` |
| shaper | 17,039 | |
| selection | 6,321 | |
| preemption controller | 5,755 | |
| register file | 13,155 | 1 `fakeram7_256x32` |
| top level | 5 | |
| total | 142,066 | 20 |

The counts are before the hold repair, which then inserted 2,651 buffers.

| check | corner | worst slack | failing endpoints |
| --- | --- | ---: | --- |
| setup | WC | +270.6 ps | 0 of 20,606 |
| setup | BC | +386.2 ps | 0 of 20,606 |
| hold | WC | +11.0 ps | 0 of 20,606 |
| hold | BC | 0.0 ps | 0 of 20,606 |

The clock is ideal and the nets carry no wire load, because nothing is placed yet. Recovery and
removal are not checked either, as the reset tree is not buffered before placement. Wires will take
a share of every margin, and we therefore also count the setup endpoints at WC with less than 1 ns
of slack, which hold more than about two adder delays of logic:

- Register file, 727 endpoints, worst +648 ps from `paddr_i`. Most of them lie behind the
  counter RAM, whose address comes from the APB address in the setup cycle.
- Shaper, 363 endpoints, worst +817 ps from `mac_link_rate_i` into the credit registers.
- Preemption controller, 147 endpoints, worst +684 ps from `tx_ready_i`.
- Buffer manager, 22 endpoints in the two read channels, worst +546 ps on a path from
  `tx_ready_i`, which the constraints let arrive at half the period.
- Gate engine, 11 endpoints, worst +785 ps from `ptp_sec_i` into the time base.
- Five port paths, worst `psel_i` to `pslverr_o` with +271 ps.

### Layout

The block synthesizes to about 142,000 cells, far past the 40,000 above which the requirements
allow a layout unit by unit, and a whole layout would not fit in the 24 GB of these machines. `make
pnr` therefore lays out every unit as its own top, from the same `syn/config.mk` and
`syn/constraints.sdc` as `make synth` (`TUL_PART` names the top). The gate engine is laid out as
its seven parts, because it alone holds about 68,000 cells, and the engine module itself holds
only their wiring. The reset synchronizer is the fourteenth part. `scripts/pnr_report.py` checks
that every module instantiated by `tul_sched_top` and `tul_gate_engine` is in a part and fails if
one is not. `PNR_JOBS` parts run at once (3 unless given), each on `PNR_CORES` threads, and
`PART=name` (or a quoted list) runs only those.

Every part goes through floorplan, placement, clock tree, global and detailed routing. Then
`syn/pnr_report.tcl` extracts the routed wires with OpenRCX and times setup, recovery, hold and
removal at both corners on the propagated clock. A part passes with every net routed, no router
DRC violation, no negative slack and an empty constraint check. The script fails on anything else,
including a part that did not finish and a report that is missing or cannot be parsed, and it
prints the failing paths.

Each port of a part is constrained as a port of the block, with the same input and output delays
and loads, so a path from one part into another meets two budgets of 30% where the whole block
would allow one path across both. Such a path is timed whole on the netlist of `make synth`.
The ports are timed from the ideal clock edge, while the flops of a part see the latency of its
own clock tree (115 to 180 ps at WC in the parts without macros, up to 750 ps at the buffer
manager's RAMs). An input that goes straight into a flop therefore needs a chain of hold buffers
that the whole block would not need, and the gate executor's layout holds 10,389 of them. The
flow's repairs would stop at 20% more cells, so `syn/clock_tree_stage.tcl` lets them add up to
100%. From clock tree synthesis on, the flow and the check take the uncertainty that the
propagated clock leaves (50 ps for setup, 10 ps for hold, `syn/propagated_clock.tcl`).

The floorplan of most parts is sized for 40% utilization. Parts with wide ports and little logic
are sparser, so that their edges hold their pins: the preemption controller and selection at 25%,
the enqueue at 30%, the gate output stage at 15% and the modular reducer at 20%. The reset
synchronizer has a fixed 20 um die. The macro placer places the macros with a 2 um halo, and the
buffer manager's pins are kept off the bottom edge, along which the macro placer lines its data
RAMs.

The table gives the last layout of every part, each one run of `make pnr PART=name` on this
8-core machine beside other layouts and test runs (minutes are the flow's elapsed time).

| part | cells | macros | unrouted | DRC | setup WC | setup BC | hold WC | hold BC | minutes | result | design and flow |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| gate executor | 45,935 | 0 | 0 | 0 | +296.3 | +825.2 | +65.9 | +21.6 | 110 | pass | this release |
| buffer manager | | 11 | | | | | | | | fail (global routing) | this release |
| shaper | 21,227 | 0 | 0 | 0 | +351.2 | +1,341.9 | +84.9 | +31.4 | 83 | pass | earlier flow |
| gate compiler | 16,750 | 0 | 0 | 0 | +598.4 | +932.0 | +74.4 | +28.4 | 77 | pass | earlier flow |
| register file | 15,631 | 1 | 0 | 0 | +115.6 | +369.1 | +68.2 | +28.5 | 119 | pass | earlier flow |
| selection | 6,937 | 0 | 0 | 0 | +1,001.9 | +1,632.7 | +58.0 | +38.1 | 41 | pass | earlier flow |
| gate change | 8,549 | 0 | 0 | 0 | +924.1 | +1,077.1 | +20.8 | +9.7 | 66 | pass | this release |
| enqueue | 7,332 | 0 | 0 | 0 | +367.9 | +1,371.2 | +70.2 | +27.1 | 43 | pass | earlier flow |
| gate output stage | 10,450 | 0 | 0 | 0 | +834.9 | +1,040.6 | +40.7 | +11.7 | 76 | pass | this release |
| preemption controller | 6,985 | 0 | 0 | 0 | +129.5 | +378.5 | +72.2 | +27.4 | 44 | pass | earlier flow |
| gate time base | 5,976 | 0 | 0 | 0 | +1,327.2 | +1,799.4 | +34.6 | +11.5 | 57 | pass | this release |
| gate list RAM port | | 8 | | | -19.5 | | | | | fail (detailed routing killed) | this release |
| gate modular reducer | 3,653 | 0 | 0 | 0 | +1,293.8 | +1,787.9 | +9.2 | +6.2 | 20 | pass | this release |
| reset synchronizer | 10 | 0 | 0 | 0 | +1,976.6 | +2,089.5 | +82.7 | +33.1 | 3 | pass | earlier flow |

Slacks are in ps, and cells count the standard cells of the routed part, hold buffers included.

- "This release" is the RTL and flow settings of this release. The gate executor, change stage,
  time base, output stage and reducer were laid out after their last RTL change. The output
  stage ran at 15% utilization, now in the config, and the others before the buffer manager's pin
  rule, which applies to no other part.
- "Earlier flow" parts were laid out on the RTL of this release with the flow as it stood before
  two later changes: the uncertainty of 50 and 10 ps from clock tree synthesis on (they were
  repaired against 150 and 40 ps, and checked at 50 and 10 ps as now), and the higher cap on hold
  buffers. Their RTL has not changed since. They were not run again after those changes.
- The check was the same in every run: the propagated clock with 50 and 10 ps of uncertainty, at
  both corners, after extraction.

The buffer manager does not lay out. Three floorplans were tried, each through clock tree
synthesis:

- With the 2 um halo and pins on every edge, the macro placer lined the data RAMs along the
  bottom edge, and the pin placer put pins in the 4 to 7 um gaps between them. Once the clock
  tree was built, the hold repair met hold (874 buffers, setup +8.0 ps), but the buffers that
  global routing added for slew could not be legalized in those gaps (4 cells), and the flow
  stopped.
- With an 8 um halo the RAMs stood 16 um apart, and hold at the descriptor RAM's data inputs
  stayed at -300 ps when the hold repair reached the flow's cap of 20% more cells, which was
  raised only after this run.
- With the bottom edge free of pins (the config now), the clock tree stage met hold and setup
  (+0.4 ps), and global routing again stopped on 5 slew buffers that could not be legalized.

So its best figure is a placed design with its clock tree, setup +8.0 ps and hold met before
routing, and no routed layout. `make pnr` fails on it.

The gate list RAM port, with the eight list RAMs, met hold after clock tree synthesis with 3,783
buffers, and after global routing it had met hold and -19.5 ps of setup on `rdata_o[21]`, which
runs from a RAM output to the port. Its detailed routing was then killed at 13.7 GB of memory
(signal 9) while `.ci/run` shared the machine, so it has no routed result. It was run once, with
no other floorplan.

### Gate-level simulation

`make gatesim` compiles the netlist of `make synth` with the ASAP7 RVT cell models and the fakeram7
models under the top-level testbench in Icarus, which starts every net at X. With `TUL_GATE_LEVEL`
the testbench also checks at every clock edge that no control output is unknown (`s_axis_tready_o`,
`pready_o`, `pslverr_o`, the `tx_` controls and counts, and `irq_o`). Two runs are made:

- the reset and the first 100 cycles after its release (`GATESIM_CYCLES`), with the smoke traffic
  starting in them,
- the smoke test of the testbench, one frame of every class with the scoreboard and counter
  checks (`TEST=` picks another top-level test).

| run | cycles | result | run time | make target |
| --- | ---: | --- | ---: | --- |
| reset and 100 cycles | 103 | pass, every control output known | 347 s | `make gatesim` |
| `smoke` | 746 | pass, 8 frames checked | 919 s | `make gatesim` |

Both runs shared the machine with layouts and a `.ci/run`, so their run times are several times
those of an idle machine.

The compile takes about 2 minutes and loading the netlist about 15 s. After that the netlist runs
at 4 to 9 cycles a second in Icarus on the loaded machine, against about 700 for the RTL
(`make test TEST=smoke_all_classes SIM=icarus`), so `smoke_all_classes` (18,459 cycles) would take
one to two hours and was not run on the netlist. A profile of the smoke run (perf) puts the time in
event propagation through the cell models, with 37% in net fan-out, 15% in the flop primitives and
13% in the event queue. The behavioural code, which holds the fakeram7 models and the testbench,
takes less than 1%. The flop models also contain gates that only feed their `specify` conditions.
A copy of the models without them ran the smoke test in 86 s against 148 s for the shipped models
(both under perf at the time), but `make gatesim` uses the models as shipped.

### Random gate sweeps

We ran `gate_random` at seeds 1 to 40 and `gate_random_steps` at seeds 1 to 20 on Verilator, on
commit fa7dbb5, whose gate engine is that of this release. Each run is what
`make test TEST=gate_random SEED=n SIM=verilator` runs, with a wall-clock limit of 1,500 s instead
of the default 300 s. The free list changed after that commit (a refused append goes ahead of the
link reads), and the sweeps were not repeated on it. The regression seeds of both tests passed on
the final design in `make test`.

| test | seeds | outcome | run time per seed |
| --- | --- | --- | --- |
| `gate_random` | 1 to 40 | all pass | 15 to 60 s |
| `gate_random_steps` | 1 to 20 | all pass | 24 to 58 s |

Seeds 9 and 13 of `gate_random_steps` failed before the resync fix of review row F27, on a step
that lands in the extension of the last cycle before a pending change. At seed 13 that fault
opened gates that the extended last entry closes. The directed case of it, `gate_step_into_extension`,
passes on both simulators. Both tests poll `CHANGE_TIME` after every CONFIG_CHANGE until it
changes, and the gate model grants the cut reading of a late extension only when that read's
sample instant has reached the nominal end of the extended cycle.

## Known issues

No test is listed in `dv/tests/known_failing.list` (an entry names a test, or one seed of it as
`name@seed`, with its reason).

Found by reasoning or by a proof attempt, with no test yet:

- The return queue depth of 9 chains of the free list (`ReturnNoOverflow`) and the bound of two
  spare cells (`SpareOverflow`) are proved on the free list alone (`free_list_*`), under assumed
  gaps between the returns and chain writes that the other units make. The units that make those
  gaps assert them in every Verilator run (`NextCellSpacing` and `LongAbortSpacing` in the enqueue,
  `ChanEndSpacing` in the preemption controller, `DropsAdjacent` in selection), but they are argued,
  not proved, and the proof's model of the
  open frames is not checked against the buffer manager's records.
- The worst first-row wait of the data RAM, 4 cycles, is argued and asserted (`FirstWait`), not
  proved.
- `plan_ready_in_time` of the gate executor fired about 96 cycles after `GATE_ENABLED` was set
  again in this sequence: a change with its base time in the past cancelled 17 cycles after its
  `CONFIG_CHANGE`, a step of -32.8 us while the list was enabled, `GATE_ENABLED` cleared, an
  adjustment of +1.18 ns and a step of -25.25 us while it was disabled. No test has this
  sequence, and it has not been run on the executor in which a stale resync result is no longer
  loaded.
- From reading the executor only: a resync result loaded within a few cycles of a cycle boundary
  might reach the boundary before the cut plan of the new position is ready. No test shows it.
- The refill bound of 11 cycles and the drop bounds are argued, asserted and checked by the
  buffer manager unit testbench (`unit:buffer_mgr/drop_storm` and
  `unit:buffer_mgr/drop_storm_mixed`), not proved. At the top level `drop_storm_ports` checks them
  at the ports, with drops in all eight classes at once in its last round, and `drop_storm_runts`
  with drops in all eight classes beside runt bursts, a discarded remainder and both transmit
  paths.
- The top-level reference model accepts every discard of a remainder, so the 3.3 ns margin of the
  discard is checked only by the preemption unit testbench. While a head-drop verdict is open the
  monitor and the model do not compare `CELLS_HELD` and `FREE_CELLS`, and `drop_refill_timing`
  accepts a drop's cells at the first read at or after 33 cycles after its sample.
- A head frame or remainder that ends within 3.3 ns of its longest window is dropped even where the
  phase of the time of day would let it fit. This is the specification's rule (Eligibility), and
  it makes the drop independent of that phase.

Targets and checks not met or not run:

- Area. `make synth` gives 142,066 standard cells against the architecture's 50,000 (table
  under Synthesis). Two rounds of reduction were made: the shaper, register file and time base
  first, then the read channel and enqueue row buffers and one modular reducer shared by the
  change logic and the resync. The executor's list entries (each held whole in several
  registers), the shared narrow time-left datapath, and the streaming of list entries through the
  compiler, copy-back and list window are not built. The gate engine remains the largest unit.
- `make pnr` fails (Layout). The buffer manager does not route: in three floorplans, global
  routing could not legalize 4 or 5 slew buffers in the gaps between its data RAMs, or hold stayed
  at -300 ps. Its best figure is a placed design with its clock tree, setup +8.0 ps and hold met.
  The gate list RAM port (`tul_gate_ram_arb`) has no routed layout: after global routing hold was
  met and setup was -19.5 ps (`rdata_o[21]`, from its RAM to the port), and its one detailed
  routing run was killed at 13.7 GB of memory.
- The block is laid out unit by unit, not whole, because it is past the cells that a whole layout
  can take on these machines. Each part's ports are timed as block ports from the ideal clock
  edge, so paths that cross parts are checked against two budgets and timed whole only on the
  netlist of `make synth`, and the parts hold hold buffers on their inputs that the whole block
  would not need.
- Seven parts (shaper, gate compiler, register file, selection, enqueue, preemption controller,
  reset synchronizer) were laid out before the last two flow changes (the propagated-clock
  uncertainty of the flow's repairs and the higher hold buffer cap) and were not run again.
- The buffer proofs and every other proof except the credit lower bound are bounded, and the
  README's proof table gives each depth. k-induction of cell conservation and class order was
  tried and did not close (the return queue bound and the contents of the descriptor and link
  RAMs). The preemption size and progress proofs run through the real selection with the link
  rate free and held, but depth 50 reaches a cut only at 10 Gb/s, and the final fragment of a cut
  frame is covered at 10 Gb/s only.
- Credit bounds (requirement not met for one case). The specification derives no hiCredit for a
  preemptable CBS class while preemption is active (Credit bounds), because its remainder counts
  as queued and its credit rises while express frames hold the remainder off. The top-level credit
  monitor still checks f x I, or the gated with CBS bound, for such a class where no hold is
  possible, and no run has reported it. The shaper unit testbench checks hiCredit without
  preemption, and `credit_bounds_upper_*` hold the remainder low.
- The upper credit bound (hiCredit) is not proved by induction. It is checked by BMC to depth 45
  only, for the highest CBS class at 10 Gb/s with f = 1/4, no preemption and the selection model
  given under Proofs. That depth reaches frames of up to about 90 bytes. Other rates, slopes,
  lower CBS classes and gated with CBS mode are checked in simulation only, by the shaper unit
  testbench (`make unit UNIT=shaper`) and the top-level credit monitor. The proof of loCredit
  assumes the selection contract of the specification and takes a cut fragment as one started
  with its cut length, which the shaper unit testbench checks.
- The gate exclusion proof checks class 0 only, by symmetry, and caps every time left it checks at
  16 ns, its scaled frame time. Its swap task starts from an armed change at most 24 ns ahead, in
  the cycle that the change ends, and assumes the planner's state there without a proof, because a
  run that asserts it did not finish the step where that state is first reached within 10
  minutes. It also assumes that no swap owed to a step is pending in its first state, and the
  stretched-cycle flag of the executor consistent with the cycle length. The task reaches the wrap
  of the new list at step 18 but checks the time left only up to its second entry boundary. It
  allows any time left up to the true close in a cycle that the change extends, so it does not
  check that the time left there is not short. The harness ties the time base's valid flag to
  reset, so the closure while the time base multiplies is not covered by the proof.
  `gate_exclusion_swap` took 847 of its 900 s with two proofs at once on a loaded machine, and
  `class_order_bmc` 900 s, so under load either can reach the limit and fail.
- `make gatesim` runs the netlist of `make synth` through reset and 100 cycles and through the
  short smoke test only (netlist of this release, run beside layouts and `.ci/run`). `smoke_all_classes` and
  every longer test have not been run on the netlist, because the netlist runs about a hundred
  times slower than the RTL in Icarus.
- `make test` is far over the ten-minute aim for lint, elab and test, because its runs add up to
  over two hours of simulation on this machine, most of it on Icarus. `.ci/run` as a whole took the
time given under Running.
- The cover points are counted on Verilator only, because Icarus has no covergroups. A run that an
  assertion stops (a failing test above) leaves no coverage data, so `make coverage` runs it again
  and counts nothing from it.

Deviations and weaknesses:

- Four later changes to the gate engine's interface rules have no review row in
  `doc/design_review.rst`: the earlier lock in a cycle that a change extends, time adjustments
  below the step threshold, the gates held closed after a resync until a pending change is armed
  again, and `LIST_LOCKED` rising two cycles before the sample instant reaches the lock margin.

- The gate exclusion proof does not find a fault that ends entry 0 of a new list one time step
  early. The time left after the swap follows the shortened entry, and no promise made before the
  swap reaches its end, because the proof caps promises at 16 ns and every entry but the last lasts
  at least 32 ns. The gate engine unit testbench stops on `TimeLeftSteady` with that fault.
- The work-conservation monitor asks for the gate to have been open 3 cycles before the sample
  instant, and it does not judge a class in the samples taken up to the cycle of a write that
  changes `GATE_ENABLED` or the class mode, because its gate model holds only the new setting.
- A time step that arrives in the cycle of a planned start is not seen for that frame, which can
  then leave into a gate that is closed at the stepped time. A step 1 to 26 cycles before the
  planned start cancels it (`make test TEST=gate_step_lead`, `TEST=gate_step_range`). The same
  holds for a time adjustment, which can move that frame by up to 8 ns against its gate.
- The gates follow a change of the time of day 15 cycles late. A change within 1/256 ns of 3.2 ns
  is not corrected, so the gate instant can be off by up to 27/256 ns. Every larger change that is
  not a step cancels the planned starts of the next 26 cycles, so a time-sync unit that corrects
  its phase in many small jumps rather than by its rate will delay transmission at each jump. The
  adjustment cases run only in the gate engine unit testbench (`make unit UNIT=gate_engine`), and
  no top-level test of them exists yet.
- The gate engine takes a `CLASS_MODE` change at once, while the shaper waits for the class's
  frame boundary. A change into a gated mode can therefore close the gate under a frame of that
  class that is reserved or on the wire. The specification tells software to make that change
  with the class empty or the gate list disabled.
- A pending change can no longer be cancelled from 16,800 ns before its change time, or from the
  start of the last entry of a cycle it extends, because a time left already reported may count on
  it. In a cycle it extends, the lock also begins at the first entry with a gate that stays open to
  the nominal end of the cycle, because that gate then counts on the extension. The change-time
  margin for a frame on the wire uses the largest allowed frame (2,048 bytes at 1 Gb/s) rather than
  `MAX_FRAME`, which is stronger than required.
- A frame offered by one selector while its class's express or preemptable status is still
  changing is refused until the class is idle, and that selector offers no other class meanwhile,
  for at most one frame time of the class. An express candidate whose class has a preemptable
  frame reserved, on the wire or preempted is refused, and the cut made for it sends nothing in
  its place.
- `RELEASE_ADVANCE` reads 0, because the hold is evaluated at the transmit instant.
- The cells of a head drop are free 11 cycles after its sample at the latest (the specification
  allows 12), and the frame behind it shows by the sample 12 cycles after, because the free list takes every return in the
  cycle it arrives. This is argued and asserted (`DropReturnWait`, `DropLeaveWait`), not proved,
  and the unit testbench checks both bounds at the ports for every drop.
- The bound of 11 cycles from a start to the refill of the frame behind it is argued from the
  design. The buffer manager unit testbench checks the refill after every pop.
- The credit monitor checks the specification's hiCredit, which for a gated with CBS class counts
  the longest run of the class's windows that are too short for a waiting head. Under the
  1,024-entry list of `gate_random` that bound is of the order of 10^5 bits, and a class whose
  windows are all short has no bound. The monitor leaves hiCredit unchecked above a strict class
  that sends, after refused first words, after a rate change under an unfinished charge and
  after a rise in rate while any fragment is on the wire. For
  517 cycles after a step, and while a list change may already be in force but its change time
  has not been read back, it keeps the credit as a range, which closes only when the class goes
  idle, so its checks are weaker there.
- The specification does not say whether a class with positive credit and no frame queued gains
  the increment in the two cycles between a fragment's first word and the start of its charge.
  The credit monitor and `cbs_remainder_zeroing` take it to gain.
- The preemption monitor accepts an express start after a cut anywhere from the free wire to 8
  cycles after the cut's last word, the latest release instant the specification allows. At
  10 Gb/s it therefore cannot catch a block that starts such a frame one cycle late.
- The gate model does not follow a register write made in the 16 cycles after a step that puts a
  pending list in force, and it reports such a write as not modelled. No test writes there.
- A step that changes the seconds by other than +1 starts a 48-cycle multiply in the time base.
  Gated classes then read closed for up to 157 ns longer than after other steps, ending within
  1,181 ns of the step, inside the specification's 1.5 us.
- During the resync after a step the hold of the last sample before the step stays in force
  (Time of day). For 480 cycles after a step the preemption monitor checks the hold only where the
  hold from before the step and the hold at the new time agree, and it does not judge the 15
  samples still fed by the old time.
- Near a list change (from 100 cycles before the change time, from `CONFIG_CHANGE` until
  `CHANGE_TIME` is read back, and for 116 cycles after a swap made by a step), the reference
  model leaves the head-drop verdict open. A wrong drop there is caught only through the order of
  the frames that follow and the `DROP_NOWINDOW` count.
- `credit_bounds_cover` went past the former 900 s limit of `make formal` once, when it ran last in a
  batch on a machine at a load of 30 to 40. Run alone on the same machine it passed in 355 s.
- The top-level gate model fails a frame whose FCS ends even 1 ps after its close, and the
  work-conservation monitor expects a frame that ends exactly on the close to be sent. The monitor
  still asks for the gate to have been open 3 cycles before the instant, and it does not judge a
  class in the 12 samples before a write that changes `GATE_ENABLED` or the class mode takes
  effect. The selection unit testbench (`make unit UNIT=tx_select`) checks the exact fit at all
  four rates against a picosecond reference.
- The Murphi pipeline model has no gates, fit rule, shapers, lower-rate slot spacing, loss of
  verification or remainder discard (design notes, Protocol models).
- Mutants: all drawn rows that still build run in `make mutants`. m013, m016, m025 and m033 are
  proved equivalent by their scripts in `mutants/equiv/`. m013 and m016 change reset values that
  are never read before they are loaded and are proved with one-step induction from reset, m013
  on the read channel together with the wire and cut stages that read its wire units, and m016 on
  the transmit port stage alone. m033 changes a reset value of the time base that is never read,
  because the flag it feeds is registered only once `started_q` is set, and it is proved on the
  time base alone (a run of the whole gate engine did not finish within the limit). m026 survives
  its unit test and is waived (`mutants/waivers.tsv`). It is not equivalent: the mutant can take
  one sample of an invalid time after a seconds step, which the step flag voids in the next
  cycle, so its change time comes from a sample one cycle later than the design's. The
  specification gives no latency for that sample, so no test can require the design's. The rows
  were not drawn again over the changed lines of this release, and the gate engine rows do not
  reach the time-left stage, the compiler or the shared reducer. The lines of m017, m021 and m030
  are gone, and m031, m032 and m033 were drawn for their units.
- Icarus runs shorter loads, because the full ones take well over ten minutes there:
  `random_traffic` (300 frames a phase), `preempt_random` (60 frames a rate),
  `drop_storm_ports` (the first of its five rounds), `cbs_bandwidth` and
  `cbs_bandwidth_preempt` (1,000 CBS frames), the rate tests (10-frame windows),
  `preempt_express_blocking` (10 and 5 Gb/s), `gate_accuracy` (two openings per class and rate),
  `gate_long_entries` (windows of 10 to 100 us, frames of at most 1,237 bytes),
  `gate_cancel_boundary` (cancels 1 and 8 cycles before the boundary), `gate_copyback` (the first
  change and its refused writes, without the four repeats around the release cycle), `gate_random` and
  `gate_random_steps` (two phases with cycles of at most 20 us and no 1,024-entry list, against
  twelve) and the gate engine unit
  testbench (`+short`, design notes), whose cases of steps during a resync, the hold after a step, enabling while locked and steps in the change-time calculation run on Icarus as `unit:gate_engine/steps_and_enable`, so that neither run nears the time limit. The two `gate_copyback_short_` tests run on Verilator only,
  because the 1,024-entry changes before them take over 20 minutes on Icarus, and
  `gate_copyback_short_alone` runs the four-entry changes on both. `gate_lock_edge_write` places
  the writes in W - 4 to W + 1 on Icarus, against W - 8 to W + 4. On Icarus `gate_step_past_change`
  runs the step across the swap only, `gate_step_seconds_rollover` three of its eight steps,
  `gate_cancel_lock_edge` the writes in E - 4 to E - 1, and `gate_lock_last_entry` the admin writes
  without the `CONFIG_CHANGE` pass.
- The preemption and transmit path unit testbenches share their DUT wiring, rate tables, clock,
  class queues and run control (`dv/unit/tx_core.svh` and `dv/unit/tx_rules.svh`), and the two
  buffer proofs share one bench. `duplicates` still pairs short stretches of the two unit
  testbenches (their parameter lists and `defaults` tasks, alike in shape with other values) and
  8 lines of the two buffer proof harnesses.
- With random initial state, the outputs are unknown until the first clock edge of the power-up
  reset, because the reset input has no falling edge in simulation. The testbench checks reset
  outputs from that edge on.
