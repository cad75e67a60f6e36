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
| 312.5 MHz at the ASAP7 slow corner | no negative slack | +75 ps setup at WC, +14 ps hold at BC, synthesized netlist only | `make synth` |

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
| enqueue | 6,798 | |
| buffer manager | 29,684 | 8 `fakeram7_256x256`, 4 `fakeram7_256x32` |
| gate engine | 57,715 | 8 `fakeram7_256x256` |
| shaper | 23,257 | |
| selection | 6,005 | |
| preemption controller | 4,947 | |
| register file | 18,935 | |
| top level | 5 | |
| total | 147,346 | 20 |

| check | corner | worst slack | failing endpoints |
| --- | --- | ---: | --- |
| setup | WC | +75 ps | 0 of 24,048 |
| hold | BC | +14 ps | 0 of 24,048 |

The clock is ideal and the nets carry no wire load, because nothing is placed yet. Recovery and
removal are not checked either, as the reset tree is not buffered before placement. Wires will take
a share of every margin, and we therefore also count the setup endpoints with less than 1 ns of
slack, which hold more than about two adder delays of logic:

- Buffer manager, 1,220 endpoints, worst +75 ps. The admission decision in `tul_enqueue` runs
  from the held-cell counts to `alloc_req_o` in about 1.75 ns, and the buffer manager uses the
  request in the same cycle for its counters, class queues, free list and descriptor RAM address
  (63 cells in all). An earlier run on the same logic of these two units gave +177 ps, so the
  mapping alone moves this path by about 100 ps.
- Preemption controller, 174 endpoints, worst +720 ps, all from `tx_ready_i`, which the
  constraints let arrive at half the period.
- Register file, 55 endpoints, worst +677 ps, from `paddr_i` into the reservation total check.
- One port path, `penable_i` to `pslverr_o`, +384 ps.

At about 147,000 cells the design is well over the 40,000 that `make pnr` takes whole. Layout
will therefore go unit by unit, each unit as the top of its own run from the same config and SDC.
The gate engine is over the limit on its own, so its executor (with the resync and time-left
blocks, about 33,000 cells) will be laid out apart from the rest of the engine (about 30,000
cells with the list RAM). These two figures come from the same flow run with every module above
1,000 gates kept (`SYNTH_MINIMUM_KEEP_SIZE=1000` in place of the unit list).

## Known issues

Failing tests, each listed in `dv/tests/known_failing.list` with its reason:

- `gate_fit_fraction`: the 63-byte frame is held through the 60 ns windows as it should be. When
  the test then clears `GATE_CTRL`, the top-level work-conservation monitor counts the frame
  eligible from the cycle of the write, without the selection lead, and reports the port idle 14
  cycles before the frame leaves (error at cycle 50323, first word at 50337, seed 41).
- `gate_long_entries`: on Icarus only, at +scale=10: no frame of the class follows the 25 us window
  at 1 Gb/s.

Targets and checks not met or not run:

- `make formal` is not yet part of `.ci/run`, and it fails today because two proofs are not
  decided within the limit of 900 s per proof. The credit-bounds proof (k-induction, depth 1,
  with strengthening invariants on the credit machine) passes its base case, but its induction
  step did not finish in 10 minutes with bitwuzla. A single step of the 40-bit credit arithmetic
  already takes 24 s to 150 s depending on the solver, so the lower bound is not proved. The
  upper bound (hiCredit) is checked in the shaper unit testbench and not proved. The gate
  exclusion proof is bounded at depth 22, stops before the first entry boundary of the new list
  after a change, and took about 36 minutes.
- The other proofs are bounded and pass: cell conservation (depth 14, 4 min 20 s) and class order
  (depth 20, 9 min 6 s) on the buffer manager, and the preemption proofs (`formal/preempt`,
  depths 38 to 50, 2 to 3 minutes each), which run at 10 Gb/s only, with a stand-in for
  selection, and reach the first cut after reset but not the final fragment of a cut frame. No
  proof is k-induction.
- `make pnr` does not exist, and `syn/constraints.sdc` names only the top-level ports, so it cannot
  yet constrain a unit laid out on its own. Timing has been run only on the synthesized netlist,
  with an ideal clock, no wires and no reset recovery checks. The admission path from the buffer
  manager's held-cell counts through `tul_enqueue` and back has 75 ps of slack there and will
  likely fail once wires are added. The design has about 147,000 cells against 20,000 to 45,000 in
  the plan, most of them in the gate engine (58,000), buffer manager (30,000) and shaper (23,000).
- The test plan's cover points are prose. No cover property counts them, so `make coverage`
  measures lines and branches only.
- `.ci/run` took 28 minutes on a clean clone with an empty HOME, on 8 cores shared with other
  work, against the ten-minute aim for lint, elab and test. The longest single run is
  `gate_copyback` on Icarus (a 1,024-entry list and its copy-back), about 20 minutes.

Deviations and weaknesses:

- The time left is counted from the whole nanoseconds of the transmit instant. The gate engine
  sends the fraction of the instant in tenths of a ns, rounded up, and the time left in tenths
  next to it, so the fit rule and the cut before a close are exact to the tenth of a nanosecond.
  At the top level the gate model still allows a frame to run up to 999 ps past its close, while
  the work-conservation monitor only expects a frame to leave when it fits with a cycle and 1 ns
  to spare. That a frame which fits exactly is sent is checked by the selection unit testbench
  (`make unit UNIT=tx_select`), at all four rates against a picosecond reference.
- A time step that arrives in the cycle of a planned start is not seen for that frame, which can
  then leave into a gate that is closed at the stepped time. A step 1 to 6 cycles before the
  planned start cancels it (`make test TEST=gate_step_lead`).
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
- The duplicated stretches between the proof harnesses of cell conservation and class order have
  not been folded into shared files. The preemption and transmit path unit testbenches share their
  DUT wiring, rate tables, clock, class queues and run control (`dv/unit/tx_core.svh` and
  `dv/unit/tx_rules.svh`), and `duplicates` still pairs their `defaults` tasks (9 lines of the
  same shape with other values) and their file lists.
- With random initial state, the outputs are unknown until the first clock edge of the power-up
  reset, because the reset input has no falling edge in simulation. The testbench checks reset
  outputs from that edge on.
