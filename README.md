# Tullow-TSN

Tullow-TSN is an eight-class time-sensitive egress scheduler for one Ethernet port of up to
10 Gb/s, written in SystemVerilog for ASAP7 at 312.5 MHz. Frames from the switch fabric are stored
whole in a 64 KiB cell buffer and leave toward the MAC merge encoder under strict priority, a
time-aware gate list, a credit-based shaper per class, a CQF queue pair and frame preemption.

```
               +-------------+  rows   +----------------+  words  +------------------+
 fabric  ----> | tul_enqueue | ------> | tul_buffer_mgr | ------> | tul_preempt_ctrl | ----> encoder
 AXI4-Stream   +-------------+  cells  +----------------+         +------------------+
                     ^                     | head frames              ^         |
                     | gate now            v                          |         | fragment starts
                     |               +---------------+  candidates    |         v
                     |               | tul_tx_select | ---------------+   +-----------------+
                     |               +---------------+                    | tul_shaper_bank |
                     |                  ^         ^  eligibility          +-----------------+
                     |      gate state  |         +----------------------------+
 1588 time ----> +-----------------+ ---+
                 | tul_gate_engine |
                 +-----------------+
 APB4 ---------> | tul_regfile     | ----> configuration to every unit, counters, irq_o
                 +-----------------+
```

The interface specification is `doc/interface.rst`, the design notes are `doc/design.rst`, the
test plan is `doc/testplan.rst` and the review cases with their tests are `doc/design_review.rst`.
Software sees the block through `sw/tul_regs.h`.

## Features

Built and tested at the top level (`make test`):

- All eight classes end to end through the real buffer, selection and transmit path at 1, 2.5, 5
  and 10 Gb/s, with the gate list disabled, strict priority and every frame express.
- Frame checks with per-class drop counters by reason, start-of-frame tracking on
  `s_axis_tuser_i[3]` (the tail of a frame cut by reset is discarded), and exact per-cell admission
  with reserved and maximum cells per class.
- 64 KiB buffer of 512 cells in eight `fakeram7_256x256` macros, per-class frame queues, two read
  channels with row prefetch, pop at the first word and chain return at the last.
- Strict-priority selection with the length-aware fit rule, release at exactly the selection sample
  plus 12 cycles, wire pacing with preamble, FCS and gap, and cancellation on `tx_ready_i` low, a
  rate change or a time step inside the lead.
- APB4 register file with the complete register map, PSLVERR rules, counters and the interrupt.

Built and tested in their own unit testbenches (`make unit UNIT=...`), not yet at the top level:

- Gate control engine: time base and step detection, admin and operational lists with
  validation, compiler, change time by modular reduction, bank swap and copy-back with the list
  lock released in an exact cycle, cycle-time extension, cancel on any admin write, executor with
  time left and longest window per class, hold and release, step resync.
- Shaper bank: eight credit machines with per-rate increments, per-byte charging, freeze while
  closed, saturation, mode and slope changes at the class's frame boundary, and CQF overrun
  events. A k-induction proof of the lower credit bound is set up (`make formal`), and its
  induction step has not finished yet (see known issues).
- CQF queue choice in enqueue, with the CQF phase kept in every cycle.
- Preemption controller: cuts at the first legal boundary for an express frame, a hold or a step,
  resume before any other preemptable frame with a cut before the close, sideband counts, remainder
  discard, status changes only on an idle class, and `HOLD_ADVANCE` (`make unit UNIT=preempt`).

## Running

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # Yosys read_slang: no latch, loop, undriven or multiply driven net
make test     # unit and top-level tests on Verilator and Icarus
make mutants  # one-line faults against their tests
make model    # Murphi models of the fragment stream and the controller pipeline (outside CI)
make formal   # SymbiYosys proofs (outside CI)
make synth    # OpenROAD flow synthesis for ASAP7 and timing (outside CI)
```

`.ci/run` installs what it needs and runs `make lint`, `make elab`, `make test` and `make mutants`.
The design builds and tests from this repository alone.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| 64-byte line rate at 10 Gb/s | one frame every 21 cycles | 1,200 frames, every gap 21 cycles | `make test TEST=line_rate_64` |
| store and forward release | within 16 + 12 cycles of `tlast` | 16 cycles at every rate | `make test TEST=release_timing` |
| gate accuracy | first word within 2 cycles | 0 cycles worst over 40 openings at four rates | `make test TEST=gate_accuracy` |
| express blocking | bound plus one gap | equal to the bound at all four rates and `ADD_FRAG_SIZE` 0 to 3, unit testbench only | `make unit UNIT=preempt` |
| express blocking, top level | bound plus one gap | equal to the bound (35 to 837 cycles) at all four rates and `ADD_FRAG_SIZE` 0 to 3, behind cuttable frames at most 689 of 837 | `make test TEST=preempt_express_blocking` |
| CBS bandwidth | idleSlope within 0.1% | not measured | none yet |
| list compile, 1,024 entries | 66 us at most (specification) | 10,244 cycles to publish | `make unit UNIT=gate_engine` |
| list lock release after a change | exactly 4 x length + 64 cycles after the first sample at the change time | exact in every change of the unit testbench, 4 to 1,024 entries | `make unit UNIT=gate_engine` |
| CBS bandwidth | idleSlope within 0.1% | +0.0051%, -0.0072% and -0.0068% for slopes 0.25, 0.15 and 0.10 over 10,000 CBS frames with two strict classes below, Verilator | `make test TEST=cbs_bandwidth` |
| CBS bandwidth after a rate change | the slope's fraction of the new rate | within 0.0012% at every rate for slopes 0.3 and 0.95, 40 frames a window, Verilator | `make test TEST=cbs_rate_negative_credit`, `TEST=cbs_rate_large_slope` |
| list compile and copy-back, 1,024 entries | 66 us and 3,200 cycles at most (specification) | 10,244 cycles to publish, 3,162 from swap to done | `make unit UNIT=gate_engine` |
| data RAM first word after a reservation | 8 cycles at most | 6 cycles worst over seeds 1 to 40 | `make unit UNIT=buffer_mgr SEED=n` |
| 312.5 MHz at the ASAP7 slow corner | no negative slack | +75 ps setup at WC, +14 ps hold at BC, synthesized netlist only | `make synth` |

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

Features not built yet:

- The shaper does not take `frag_cut_o` yet, so a fragment cut by a yield is charged for the
  bytes it was planned with, and its `FragmentAfterWire` assertion fails when the class's
  remainder starts before that debit ends. Top-level tests with cuts need this fixed first.
- The gate list runs at the top level, and the monitors check every fragment of a gated class
  against the gate list model `dv/tb/tul_tb_gate_model.sv` in every test. The gate tests that fail
  are listed in `dv/tests/known_failing.list` with their reasons. On Icarus, `gate_accuracy`
  measures two openings per class and rate instead of five, `gate_long_entries` runs its windows
  at a tenth of their length (10 us to 100 us), and `gate_cancel_boundary` cancels only 1 and 8
  cycles before the boundary.
- A window that fits a frame exactly from a selection instant whose time of day has a fraction of
  a nanosecond (for example 10 Gb/s, a window starting on an instant 12 cycles after a time of day
  of x.6 ns) was seen to be missed in every cycle, so such a frame never leaves. It was found by a
  probe while writing `gate_cancel_boundary`, and no regression test holds it yet.
- The bound of 32 cycles from a head drop to the return of its cells is argued from the design.
  The buffer manager unit testbench checks 24 cycles for each drop, and no test drops all eight
  heads at once.
- `gate_cancel_boundary` stops on the gate executor's assertion `next_ready_in_time` when a
  pending change is cancelled 3 cycles before the boundary of the cycle it would cut (Verilator,
  seed 71). The cancels 1, 2 and 8 cycles before and the lock timing of a change left to run pass.
- Preemption passes only its unit testbench, which has stand-ins for the gate engine and the read
  channels. The encoder model of the top-level testbench still expects `tx_final_o` to be held
  through a fragment, while the specification gives it on the last word only.
- The ten top-level preemption tests (`preempt_*`) fail until preemption is built, and are listed
  in `dv/tests/known_failing.list`. `preempt_hold_window`, `preempt_hold_left` and
  `preempt_gate_never_reopens` also need the reference model to cover the gate list and the hold.
  The express blocking bound they measure against is the test plan's reading, because the
  specification does not give it in cycles yet.
  bytes it was planned with.
- Preemption: fragmentation, resume, hold and release, the preemptable channel and the sideband
  counts are not built. `PREEMPT_EN` has no effect, `STATUS.PREEMPT_ACTIVE` reads 0 and every
  frame leaves express. `HOLD_ADVANCE` and `RELEASE_ADVANCE` read 0. The Murphi model of the
  fragment stream exists, and the model of the controller pipeline does not.
- Eight of the ten top-level preemption tests (`preempt_*`) fail and are listed in
  `dv/tests/known_failing.list`. A preemptable frame starts one cycle later than the
  specification allows after a remainder, and the reference model does not cover the gate list,
  which `preempt_hold_window`, `preempt_hold_left` and `preempt_gate_never_reopens` need.
- The gate engine and the shaper bank are not exercised at the top level. The reference model
  and the monitors have no gate list, CBS or CQF, so the gate accuracy, bandwidth and credit-bound
  targets are not measured, and no top-level test exists for the review cases that need them.
- Head drop is built in selection and the buffer manager and tested in their unit testbenches,
  but no top-level test makes a frame longer than every window of its class. The bound of 32
  cycles from a head drop to the return of its cells is argued from the design. The unit
  testbench checks 24 cycles for each drop, and no test drops all eight heads at once.
- The discard of a preempted remainder with no usable window has no top-level test yet.
- Timing has been run only on the synthesized netlist (`make synth`), with an ideal clock, no
  wires and no reset recovery checks. The admission path from the buffer manager's held-cell counts
  through `tul_enqueue` and back has 75 ps of slack there and is likely to fail once wires are
  added.
- `make pnr` does not exist yet. `syn/constraints.sdc` names only the top-level ports, so it
  cannot yet constrain a unit laid out on its own.
- The cell conservation and class order proofs are bounded, at 14 and 20 cycles (see the design
  notes). Neither is a k-induction proof: an induction run of the counter sum alone did not finish
  in 10 minutes, because the step case needs invariants over the whole queue state.

Deviations and weaknesses:

- A frame offered by one selector while its class's express or preemptable status is still
  changing is refused until the class is idle, and that selector offers no other class meanwhile,
  for at most one frame time of the class.
- The change-time margin for a frame on the wire uses the largest allowed frame (2,048 bytes at
  1 Gb/s) rather than the `MAX_FRAME` register, which is stronger than required.
- The gate exclusion proof is bounded at depth 22, which covers about 5 steps after a list change
  and not the first entry boundary of the new list, against the requirement of at least one whole
  scaled cycle of the new list. It ran once in about 36 minutes and is not part of CI. No
  k-induction version exists yet.
- Mutants: the 24 rows of enqueue, buffer manager, selection, transmit path, register file and
  shaper run in `make mutants`. m021 is proved equivalent by the Yosys equivalence script in
  `mutants/equiv/`, which calls the Yosys equivalence passes that eqy drives directly so that
  internal nets that differ by design can be left unpaired. m013 and m016 change reset values that are never read before they are loaded, and
  are waived as equivalent (`mutants/waivers.tsv`), because a miter proof from reset did not finish
  reliably within the CI limit.
- The six gate engine rows run in `make mutants`: m027, m028 and m029 are killed by the unit
  testbench, and m025, m026 and m030 are proved equivalent by the scripts in `mutants/equiv/`
  (m025 and m026 by SymbiYosys miter proofs over the change flow).
- The top-level testbench does not build on Icarus, because `rtl/tul_regfile.sv` uses an `inside`
  expression that Icarus 13 does not support.
- The gate engine takes a `CLASS_MODE` change at once, while the shaper waits for the class's
  frame boundary. A change into a gated mode can therefore close the gate under a frame of that
  class that is reserved or on the wire. The specification tells software to make that change
  with the class empty or the gate list disabled.
- The credit-bounds proof (`formal/credit_bounds`, 4 classes, k-induction at depth 6) passed
  its base case in about 1 minute on bitwuzla and on yices, but the induction step had not
  finished after 30 minutes (bitwuzla) and 20 minutes (yices) on a loaded machine, so the lower
  bound is not proved. Its cover task had not reached its covers after 35 minutes at depth 40
  either. The lower bound is asserted in the shaper unit testbench instead.
- The upper credit bound rests on the interference that the specification assumes and is not
  proved or checked by a unit test.
- The preemption proofs in `formal/preempt` (minimum fragment size, express progress and
  per-class order) are bounded, at 10 Gb/s only, and cover the first frames after reset. The final
  fragment of a cut frame lies beyond their depth and is checked only by the same properties bound
  as assertions into the Verilator builds.
- Only the lower credit bound is proved. The upper bound rests on the interference that the
  specification assumes and is not proved or checked by a unit test.
- `.ci/run` took 14 minutes on a clean clone with 8 cores, above the ten-minute aim, most of it
  the Icarus run of the gate engine unit testbench. That run now uses a shorter sequence
  (`+short`, described in the design notes) and took between 2 and 4 minutes with its build,
  depending on the load of the machine. `.ci/run` has not been timed again.
- `random_traffic` runs 1,500 frames per phase on Verilator and 300 on Icarus, because the full
  load takes about 22 minutes on Icarus.
- `cbs_bandwidth` and `cbs_bandwidth_preempt` run 1,000 CBS frames on Icarus instead of 10,000,
  and `cbs_rate_negative_credit` and `cbs_rate_large_slope` measure 10 frames a window there
  instead of 40. The error bound of a window is hiCredit over the window, so the Icarus runs are a
  weaker check of the 0.1% target.
- The credit monitor checks hiCredit only under the interference that the specification assumes,
  so it is left unchecked above a strict class that sends, after refused first words and after a
  rate change under an unfinished charge, until the credit is back to 0.
- Of the shaper, CQF, mode and configuration tests, `cqf_overrun`, `config_errors`,
  `reset_cbs_traffic`, `cbs_rate_large_slope` and `cbs_bandwidth` have passed on Icarus (92, 56,
  38, 343 and 1,043 s). The others have run on Verilator only. `cbs_bandwidth` on 1,000 frames is
  the longest Icarus run of the list.
- With random initial state, the outputs are unknown until the first clock edge of the power-up
  reset, because the reset input has no falling edge in simulation. The testbench checks reset
  outputs from that edge on.
