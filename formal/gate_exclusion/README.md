# Gate exclusion proof

The harness `fv_gate_exclusion.sv` places `tul_gate_executor` at four classes behind a model of
the list RAM and checks its gate state and time left with `tul_tb_gate_sva`. The same checker is
bound into every `tul_gate_executor` of the Verilator builds, where its properties run as the
concurrent assertions `GateExclusion` and `TimeLeftSteady`.

## Properties

Let S be the time left T of an open class capped at the wire time of the longest frame (16,544 ns
in simulation, scaled to 16 ns in the proof). The cap is there because a change published after
the report may cut the gate once that frame has left. Once the last change of the proof is armed
no change can follow, and S is the whole of T.

| assertion | property |
| --- | --- |
| `GateExclusion` | A class reported open at instant t must stay open at every instant of the outputs before t + S. |
| `TimeLeftSteady` | If a class is open at instant t with S greater than the time d to the next instant, it is still open there with at least S - d. |

`TimeLeftSteady` applied from one instant to the next gives `GateExclusion`, and it spans a single
step, so the proof checks `TimeLeftSteady`. Simulation checks both. The checker drops its state
after a time step, invalid time or a disabled list, and starts again 4 cycles later, because the
specification lets the gates close at once in those cases.

Only class 0 is checked in the proof. Every class runs through the same per-class logic in the
executor and the time-left stages, and the lists are free, so any gate pattern of another class
can be presented to class 0. The other classes' datapaths then fall out of the cone of the
property. Simulation checks all eight classes.

## Tasks

| task | start | events |
| --- | --- | --- |
| `install` | reset, no list, a change to list A pending | arming, the swap to list A, the first settled state of list A |
| `running` | a settled state in entry 0 of list A (below), a change to list B published at a free cycle | boundaries and a wrap of list A, arming, the swap to list B inside a cycle of list A |

A settled state of list A is one in which the executor runs list A with no change armed, and the
planner, the arming, the fetch and the resync are idle with the next entry prefetched. In it the
executor state follows from the entry in force and the position in the cycle:

- the list parameters, entry 0 and the entry in force are those of list A,
- the position lies inside the entry in force, or up to 3 ns past the end of a last entry that is
  cut shorter than one time step,
- the remaining times to the entry end and the cycle end are the entry end and the cycle time
  minus the position, and the cycle has its own length,
- the prefetched entry is the next one, with its end relative to the same position,
- the plan of the next cycle is ready, has no cut and, for a list of more than one entry, was made
  with no change armed.

The `install` task asserts these relations in every settled state it reaches, and the `running`
task assumes them in its first state. The time-left pipeline and every register that the executor
loads before it reads it are left free, and the checker waits until the pipeline has refilled.
The `running` task starts in entry 0, at any position in it, because a free entry index makes
every later list read a 16-way choice and the solver no longer finishes a step in time.

## Assumptions

- Reset is held for two cycles in `install`. In `running` the executor is not reset.
- Time advances by 3 or 4 ns in every cycle, chosen freely, with no step, and the list stays
  enabled. The time left therefore never has a fraction.
- Lists A and B are any compiled lists of 1 to 16 entries, picked once. Every entry except the
  last lasts 32 to 63 ns (`MinIntervalNs` is 32 ns), the last entry 1 to 63 ns, and the close
  times of class 0 follow from the successor of each entry, as the compiler derives them,
  saturated at 65,535 ns. The cycle time extension of list A is 0 to 1,023 ns, and list B has none.
- The change time lies at least 48 ns after the change is published, which scales down the
  margin of the specification (a 2,048-byte frame at 1 Gb/s plus 2,048 ns to load the list). In
  `install` the change is published at reset. The second change is published at a free cycle, in
  `install` at least 3 cycles after the first swap, where the specification waits for the lock
  release.
- The swap is allowed from the cycle after the executor reports the change near, as in the change
  flow, and the new list is installed with the swap. No change is cancelled.
- The list RAM returns the entry one cycle after each request and never refuses one.

## Results

The proofs use `abc bmc3` and the cover tasks `smtbmc yices`. Each was run with `make formal
PROOF=...` on a shared machine with about 40 processes competing for 8 cores. Time is wall-clock
time of the whole task, model build included.

| task | depth | result | time |
| --- | ---: | --- | ---: |
| `install` | 22 | pass | 2 min 9 s |
| `running` | 12 | pass | 2 min 50 s |
| `install_cover` | 22 | pass | 28 s |
| `running_cover` | 16 | pass | 37 s |

The covers show where each event first occurs:

| task | event | step |
| --- | --- | ---: |
| `install_cover` | swap from no list to list A | 15 |
| `install_cover` | first settled state of list A | 17 |
| `running_cover` | entry boundary of list A | 2 |
| `running_cover` | wrap of list A | 2 |
| `running_cover` | second change armed | 9 |
| `running_cover` | swap to list B that cuts a cycle of list A | 14 |

The `install` proof covers the change from no list and the first entry of list A, and the
`running` proof covers boundaries and wraps of a running list and the arming of a change. The
`running` proof stops before the swap to list B, which comes at step 14. A run of `running` at
depth 16 passed every step up to 14 in 16 min 21 s and was stopped during step 15, so even that
run does not reach the outputs of list B, which appear two cycles after the swap. No entry
boundary of list B is reached.

Every task fails the run on anything but a pass, an unreached cover included. After `abc bmc3`
reports a failure, sby ends with an error rather than a failure because it cannot write the
witness, and the task still fails. The `smtbmc yices` engine names the failed assertion.

## Faults

Each fault was applied to a copy of the RTL in `build/`:

| fault | proof | simulation |
| --- | --- | --- |
| `tul_gate_executor`: `cross_end` true 4 ns early, so an entry ends before its time | `running` fails at step 7 | unit testbench stopped by `GateExclusion` |
| `tul_gate_executor`: time left beyond a change counted for a class closed in entry 0 of the new list | `install` fails at step 18 (`TimeLeftSteady`) | unit testbench stopped by its own time left check first |
| `tul_gate_timeleft`: time left 8 ns too long | `running` fails at step 7 | `gate_ext_change` stopped by `GateExclusion`, unit testbench stopped by its own time left check first |

The simulation runs of the fault table used the executor from before the cancel fix, and the proof
runs the present one.

## Not covered

- Cancels, time steps, the resync after a step, a disabled list and the hold are left out.
- Entries longer than 63 ns and lists longer than 16 entries are not covered.
- k-induction was not tried to the end. The induction step needs the settled state relations in
  every state, including those inside the planner and the arming, and these were not written.
