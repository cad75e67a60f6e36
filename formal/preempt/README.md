# Preemption proofs

The harness `fv_preempt.sv` places `tul_preempt_ctrl` at four classes between the candidates of
selection and a model of the two read channels, and checks the transmit port with
`tul_tb_preempt_sva`. The fragment size and express progress proofs and the cover task run the
real selection (`tul_tx_select`) on free head frames, gates and shaper eligibility. The order proof
still uses free candidates in its place. The same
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
- With real selection, every class may show a head frame of any length from 60 to 2,044 bytes in
  any cycle, and its gate state, time left, longest window and shaper eligibility are free. The
  frame reserved on a channel is the candidate that the controller took, so the head may change
  under a candidate in ways the buffer manager never shows. This only adds traces.
- The selector rules below are asserted of real selection in its two proofs, and assumed of the
  free candidates in the order proof. While preemption was active at the sample, a preemptable
  class comes only as a preemptable candidate and any other class only as an express candidate. A
  class with a preempted frame at the sample is offered by neither.
- addFragSize and the `PREEMPTABLE` bits are picked by the solver and then held. A status change
  is therefore not covered.
- In the fragment size and express progress proofs the link rate is picked by the solver and then
  held, so one task covers all four rates. The order proof runs at 10 Gb/s only. A rate change is
  not covered.
- A channel presents the words of a reserved frame from the cycle after its reservation pulse.
  The slower delivery that the buffer manager may take is not covered.

## Results

The proofs use `abc bmc3` and the cover task uses `smtbmc yices`. Each was run with
`make formal PROOF=... FORMAL_JOBS=1`, at most two at once, on the shared 8-core machine at a load
of 20 to 40. Time is wall-clock time of the whole task.

| proof | task | selection | rate | depth | result | time |
| --- | --- | --- | --- | ---: | --- | ---: |
| `preempt_fragment_size` | | real | any, held | 50 | pass | 3 min 35 s |
| `preempt_express_progress` | | real | any, held | 50 | pass | 4 min 12 s |
| `preempt_cover` | | real | 10 Gb/s | 82 | pass, reached at step 79 | 5 min 51 s |
| `preempt_order` | `steady` | free candidates | 10 Gb/s | 38 | pass | 2 min 56 s |
| `preempt_order` | `toggle` | free candidates | 10 Gb/s | 40 | pass | 5 min 25 s |

The proofs are bounded and cover only the first frames after reset. Selection adds its two
registered stages in front of the candidates, so every event comes about two steps later than with
free candidates, and at 10 Gb/s a depth of 50 still covers the first cut and a yield armed on the
first preemptable fragment.
At the lower rates a fragment of 60 bytes takes 30 (5 Gb/s) to 150 cycles (1 Gb/s), so the same
depth reaches only the first words of the first frame there, and neither a cut nor the end of a
yield is checked at 1, 2.5 or 5 Gb/s.

The cover task shows that the final fragment of a cut frame reaches the port at step 79 at
10 Gb/s. It steers the traffic (one preemptable class with frames of 124 to 200 bytes, one express
class with 60-byte frames, addFragSize 0, open gates, a ready link) and skips the checks of the
first 76 steps, because a run that checked every step had reached only step 74 after 6 minutes.
The step was found first by `abc bmc3` on the negated cover. The size and progress proofs at
depth 50 stop before it, so `FinalFragmentMinimum` is still checked in simulation only. From the
wire times above the same event would come near step 150 at 5 Gb/s and near step 600 at 1 Gb/s.
No task was run at those depths, so the cover stands for 10 Gb/s only.

The order proof at depth 38 covers frames that start while the first remainder waits, but no
continuation fragment. An unbounded `abc pdr` run on an earlier version of this harness, with
selection in place of the free candidates, gave no result in about 12 minutes, and k-induction
was not tried.

Each proof was shown to fail on a copy of the RTL with one line changed. These runs used free
candidates at 10 Gb/s for all three proofs, and they have not been repeated with selection:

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
