# Preemption proofs

The harness `fv_preempt.sv` places `tul_preempt_ctrl` at four classes between free candidates and
a model of the two read channels, and checks the transmit port with `tul_tb_preempt_sva`. The same
checker is bound into every `tul_preempt_ctrl` of the Verilator builds, where its properties run as
concurrent assertions. In the proofs every channel word carries its class, its index in the frame
and the frame length, so the checks read them at the port rather than inside the controller.

## Properties

| proof | property | assertions |
| --- | --- | --- |
| `preempt_fragment_size` | A non-final preemptable fragment carries at least 60 + 64 x addFragSize data bytes, the final fragment of a cut frame at least 60, and a cut frame has at least 120 + 64 x addFragSize bytes. | `FragmentMinimum`, `FinalFragmentMinimum`, `ShortFrameUncut` |
| `preempt_express_progress` | A preemptable fragment that is on the wire when an express frame becomes eligible leaves the wire within the express blocking bound. | `ExpressProgress`, `ExpressProgressLastWord` |
| `preempt_order` | No frame of a class starts while an earlier frame of that class is preempted, every continuation belongs to an open frame of its class, and the words of a class leave in index order. | `ClassOvertake`, `ContinuationOrphan`, word index checks in the harness |

The yield is armed in cycle c, the first cycle after the first word of a preemptable fragment in
which the express candidate (from the sample of cycle c - 2) is valid and preemption is active. A
fragment of D data bytes with port time S holds the wire until S + ceil((D + 24) x 10 / u). The
proof requires this to be no later than c + B, where B = W - 1 is the express blocking bound of the
interface specification and W = ceil((143 + 64 x addFragSize) x 10 / u). At 10 Gb/s B is 35, 51,
67 and 83 cycles for addFragSize 0 to 3. The specification counts B from the release instant,
which is 10 cycles after c, so for a fragment already on the wire this check is the stricter one.
The last word must also come no later than c + B - 1, which turns a fragment that never ends into
a failure within the depth.

## Assumptions

- Reset is held for two cycles. Every other input is free in every cycle unless listed here.
- The encoder holds `tx_ready_i` high in every slot of a fragment after its first word.
- Candidates stand for both selectors and may carry any class and any length from 60 to 2,044
  bytes. While preemption was active at the sample, a preemptable class comes only as a
  preemptable candidate and any other class only as an express candidate. A class with a
  preempted frame at the sample is offered by neither.
- addFragSize and the `PREEMPTABLE` bits are picked by the solver and then held. A status change
  is therefore not covered.
- The link rate is fixed at 10 Gb/s in all three proofs. At the lower rates a minimum fragment
  takes 30 to 150 cycles, which the depths below do not reach.
- A channel presents the words of a reserved frame from the cycle after its reservation pulse.
  The slower delivery that the buffer manager may take is not covered.

## Results

All runs use `abc bmc3`. They were run one at a time (`make formal FORMAL_JOBS=1 PROOF=...`)
on a shared 8-core machine.

| proof | task | depth | result | time |
| --- | --- | ---: | --- | ---: |
| `preempt_fragment_size` | | 50 | pass | 1 min 54 s |
| `preempt_express_progress` | | 50 | pass | 3 min 8 s |
| `preempt_order` | `steady` | 38 | pass | 1 min 50 s |
| `preempt_order` | `toggle` | 40 | pass | 3 min 6 s |

Earlier runs of the same proofs took 6 to 8 minutes with 15 to 20 processes competing for the 8
cores, so the time depends mostly on the load.

The proofs are bounded and cover only the first frames after reset. The earliest preemptable first
word is presented at step 15 and the earliest cut fragment ends at step 29, so a depth of 50 covers
the first cut and a yield armed on the first preemptable fragment. By the pipeline count the final
fragment of a cut frame ends at step 57 at the earliest, so `FinalFragmentMinimum` is checked in
simulation only. The order proof at depth 38 covers frames that start while the first remainder
waits, but no continuation fragment. An unbounded `abc pdr` run on an earlier version of this
harness, with selection in place of the free candidates, gave no result in about 12 minutes, and
k-induction was not tried.

Each proof was shown to fail on a copy of the RTL with one line changed:

| fault | proof | fails at |
| --- | --- | ---: |
| `tul_pc_cut` minimum fragment one word short | `preempt_fragment_size` | step 28 |
| `tul_preempt_ctrl` yield without the express candidate | `preempt_express_progress` | step 45 |
| `tul_pc_output` start flag only on express fragments | `preempt_order`, `steady` | step 15 |

In simulation these faults and two more were run in the preemption unit testbench, built as
`make unit UNIT=preempt` builds it but with `tul_tb_preempt_sva.sv` added to its file list. Every
concurrent assertion fired under at least one of them:

| fault | assertions that fired |
| --- | --- |
| `tul_pc_cut` minimum fragment one word short | `FragmentMinimum`, `ShortFrameUncut` |
| `tul_pc_cut` cut legal with 52 bytes left | `FinalFragmentMinimum`, `ShortFrameUncut` |
| `tul_preempt_ctrl` yield without the express candidate | `ExpressProgress`, `ExpressProgressLastWord` |
| `tul_pc_output` start flag only on express fragments | `ContinuationOrphan` |
| `tul_pc_output` start flag on every fragment | `ClassOvertake` |

The unfaulted unit testbench passes with the checker in place, and so does `smoke_all_classes`,
which sends no preemptable frame.

The `toggle` task of the order proof found a real case, which is now fixed. A preemptable frame of
class 0 was on the wire when preemption stopped for a cycle and became active again. Selection
sampled class 0 in the inactive cycle, so its next frame reached the controller as an express
candidate, was reserved on the wire that a cut freed, and started at step 36 while the class 0
remainder waited. The controller now refuses an express candidate whose class has a preemptable
frame reserved, on the wire or preempted. The `steady` task keeps preemption inactive once it has
stopped, and the `toggle` task lets it return.
