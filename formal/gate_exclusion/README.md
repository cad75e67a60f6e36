# Gate exclusion proof

The harness `fv_gate_exclusion.sv` places `tul_gate_executor` at four classes behind a model of
the list RAM and checks its gate state and time left with `tul_tb_gate_sva`. The same checker is
bound into every `tul_gate_executor` of the Verilator builds, where its properties run as the
concurrent assertions `GateExclusion` and `TimeLeftSteady`.

## Properties

Let S be the time left T of an open class capped at the wire time of the longest frame (16,544 ns
in simulation, scaled to 16 ns in the proof). The cap is there because a frame that fits T can
hold the wire no longer than that, and because a change published after the report may cut the
gate once that frame has left. Every task uses the cap, also after the last change of the proof
is armed.

| assertion | property |
| --- | --- |
| `GateExclusion` | A class reported open at instant t must stay open at every instant of the outputs before t + S. |
| `TimeLeftSteady` | If a class is open at instant t with S greater than the time d to the next instant, it is still open there with at least S - d. |

`TimeLeftSteady` applied from one instant to the next gives `GateExclusion`, and it spans a single
step, so the proof checks `TimeLeftSteady`. Simulation checks both. The checker drops its state
after a time step, invalid time or a disabled list, and starts again 4 cycles later, because the
specification lets the gates close at once in those cases.

With the cap, a time left that is too long is found when the gate closes while it is still
reported, and one that is corrected more than 16 ns before the close is not found. The checker
can also promise the whole time left (`exact_i`). We tried that in the swap task, where it made
every step about twice as slow, so the harness keeps the cap.

Only class 0 is checked. Every class runs through the same per-class logic in the executor and the
time-left stages, and the lists are free, so any gate pattern of another class can be presented to
class 0. The harness therefore gives class 0 alone gates and close times, and the other classes
read closed, which takes their datapaths out of the cone of the property. Simulation checks all
eight classes.

### Time left in a cycle that the change extends

When the change time falls in the extension of a cycle of list A, the last entry of that cycle
runs until the change. A class that is open from an earlier entry through the last one is then
open until the change, and beyond it if entry 0 of list B opens it too. The compiled close of that
earlier entry only counts the last entry at its nominal length when the class is closed in entry 0
of list A. The proof allows any time left there up to the true close, which is the change time or
the close in list B. It does not check that the time left is not short, and it passed with an
executor that reported the nominal cycle end there, before the time left was taken to the change
time.

## Tasks

| task | start | events |
| --- | --- | --- |
| `install` | reset, no list, a change to list A pending | arming, the swap to list A, the first settled state of list A |
| `running` | a settled state in entry 0 of list A (below), a change to list B published at a free cycle | boundaries and a wrap of list A, arming |
| `swap` | an armed state of list A (below), at most 24 ns before the change to list B | the swap that cuts or extends a cycle of list A, the time left in an extended cycle, two entry boundaries and a wrap of list B |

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
task assumes them in its first state. The `running` task starts in entry 0, at any position in
it, because a free entry index makes every later list read a 16-way choice and the solver no
longer finishes a step in time.

An armed state adds the change to list B at time C, armed and planned in the cycle of list A that
the change ends, with C at most the cycle time plus the extension from the cycle start. The entry
in force may be any entry of list A, as long as the cycle ends in it or in the prefetched entry.
In it:

- entry 0 of list B has been read, with the time class 0 stays open from the start of list B,
- the remaining times to the change, to the end of the first cycle of list B and to the end of its
  entry 0 are C, C plus the cycle time of list B and C plus the end of its entry 0, less the
  instant,
- the current cycle has length C and ends at C, and the plan of the next cycle is empty,
- the entry in force ends the cycle if it is the last entry or reaches C, and then ends at C,
- otherwise the prefetched entry is the next one, with the same rule for the cycle end.

The `swap` task assumes these relations in its first state. They are the plan that the planner
makes for an armed change in the cycle it ends, and no task proves them. A run from the start of
the `running` task that asserted them, with the checker left out, did not finish step 15 within 10
minutes, and step 15 is where the first such state is reached. The armed states of the `running`
and `install` tasks come too late in their traces to be checked against them.

In the `running` and `swap` tasks the time-left pipeline and every register that the executor
loads before it reads it are left free, and the checker waits until the pipeline has refilled.

## Assumptions

- Reset is held for two cycles in `install`. In `running` and `swap` the executor is not reset.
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
- In `swap` the change time lies 1 to 24 ns after the instant before the first one, so the swap
  can come in the first cycle. A wider window makes every step of the proof far slower.
- The swap is allowed from the cycle after the executor reports the change near, as in the change
  flow, and the new list is installed with the swap. No change is cancelled.
- The list RAM returns the entry one cycle after each request and never refuses one.

## Results

The proofs use `abc bmc3`, the cover tasks of `install` and `running` use `smtbmc yices` and the
cover task of `swap` uses `btor btormc`, because `smtbmc yices` had not reached the second entry
boundary of list B after 11 minutes. Each task was run with `make formal PROOF=...`, at most two
at once, on a shared machine with a load of 15 to 25 on its 8 cores. Time is wall-clock time of
the whole task, model build included.

| task | depth | result | time |
| --- | ---: | --- | ---: |
| `install` | 22 | pass | 1 min 16 s |
| `running` | 12 | pass | 2 min 34 s |
| `swap` | 21 | pass, before the change below | 7 min 10 s |
| `install_cover` | 22 | pass | 25 s |
| `running_cover` | 16 | pass | 29 s |
| `swap_cover` | 21 | pass | 7 min 33 s |

These runs used the executor and time-left stages before the time left in a cycle that the change
extends was taken to the change time. After that change the `install` task passed in 52 s and the
`running` task in 1 min 45 s, `swap_cover` passed in 5 min 37 s with the steps below, and the
`swap` task reached only step 10 of 21 in 15 minutes. Once the gates were also held closed after
a resync until a pending change is armed again, the `swap` task passed in 5 min 47 s
(`make formal PROOF=gate_exclusion_swap`, run alone).

The covers show where each event first occurs:

| task | event | step |
| --- | --- | ---: |
| `install_cover` | swap from no list to list A | 15 |
| `install_cover` | first settled state of list A | 17 |
| `running_cover` | entry boundary of list A | 2 |
| `running_cover` | wrap of list A | 2 |
| `running_cover` | second change armed | 9 |
| `running_cover` | swap to list B that cuts a cycle of list A | 14 |
| `swap_cover` | swap to list B that cuts a cycle of list A | 2 |
| `swap_cover` | swap to list B at the end of a cycle that the change extends | 2 |
| `swap_cover` | class 0 open in the entry before the last of an extended cycle, closed in entry 0 of list A, with the checker tracking | 6 |
| `swap_cover` | first entry boundary of list B | 9 |
| `swap_cover` | second entry boundary of list B | 17 |
| `swap_cover` | wrap of list B after two boundaries | 18 |

The outputs that describe an instant appear 3 cycles after it, and a check is reported one step
after the values it reads, like a cover, so the time left across an event reported at step n is
checked at step n + 3. The `swap` proof at depth 21 therefore checks the time left across the swap
and across both entry boundaries of list B. The wrap of list B is reached at step 18, within the
depth, but its time left would be checked at step 21, one step past the depth. A run at depth 22
did not finish that last step in 9 minutes. The `running` proof stops at step 11, before the swap
at step 14, which the `swap` task covers.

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
| `tul_gate_timeleft`: every close replaced by the change time plus the time in entry 0 of the new list once a change is armed, also a close before the change | `swap` fails at step 7 | `gate_ext_change` stopped by `GateExclusion`, unit testbench stopped by its own time left check first |
| `tul_gate_executor`: entry 0 of the new list ends one time step early after the swap | `swap` has no failure up to step 18, where the run was stopped | unit testbench and `gate_ext_change` stopped by `TimeLeftSteady` |

The simulation runs of the first three faults used the executor from before the cancel fix, and
their proof runs a later one. The last two were run on the RTL before the time left in an
extended cycle was taken to the change time.

The proof does not find the last fault. After the swap the time left follows the shortened entry,
so it stays consistent with the gates, and no promise made before the swap reaches the end of
entry 0, because promises are capped at 16 ns and every entry but the last lasts at least 32 ns.
The checker in simulation, with its cap of 16,544 ns, finds it.

## Not covered

- Cancels, time steps, the resync after a step, a disabled list and the hold are left out.
- Entries longer than 63 ns and lists longer than 16 entries are not covered.
- An armed change that ends a later cycle than the one in force, or that lies more than one entry
  past the entry in force, is not a start of the `swap` task.
- k-induction was not tried to the end. The induction step needs the settled state relations in
  every state, including those inside the planner and the arming, and these were not written.
