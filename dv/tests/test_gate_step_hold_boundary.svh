// Steps that land 100 ns to 1,100 ns before the end and before the start of a hold. Class 0 is
// strict and preemptable, class 5 express and gated. The hold is set by two Set-And-Hold-MAC
// entries and carried by a third, from 1,681 ns to 12,270 ns of a 15,707 ns cycle, and class 5
// is open only under it.
localparam longint HoldStepCycleNs = 15707;
localparam longint HoldStepStartNs = 1681;
localparam longint HoldStepEndNs = 12270;
localparam int     HoldStepCases = 7;
localparam int     HoldStepFrameBytes = 1500;
localparam longint HoldStepYieldCycles = 2;  // yield decision to the earliest last word

// The MAC model logs fragments by tb_now(), one below the monitor cycles of gate_sample_cycle and
// gate_port_of
function automatic longint frag_cycle(input int index);
  return frag_port(index) + 1;
endfunction

// Keeps class 0 backlogged up to a cycle
task automatic hold_step_backlog(input longint until_cycle);
  while (u_monitors.cycle < until_cycle) begin
    if (queue_count[0] < 3 && fabric_pending() == 0)
      void'(fabric_frame(0, HoldStepFrameBytes, $urandom));
    gate_tick();
  end
endtask

function automatic longint hold_step_cycle_start(input longint base_ns);
  longint now = gate_now_ns();
  return now - (now - base_ns) % HoldStepCycleNs;
endfunction

// Step in `step_cycle` from the time of day there to `target_ns`
task automatic hold_step_at(input longint step_cycle, input longint target_ns, input string what);
  longint delta_ns;
  hold_step_backlog(step_cycle - 20);
  delta_ns = target_ns - (tul_tb_gate_model_pkg::gm_time_at(step_cycle) / 1000);
  ptp_step_in(step_cycle, delta_ns);
  hold_step_backlog(step_cycle + 2);
  if (tul_tb_gate_model_pkg::gm_last_step() != step_cycle)
    tb_error($sformatf("%s: step seen at cycle %0d, meant for %0d", what,
                       tul_tb_gate_model_pkg::gm_last_step(), step_cycle));
  tb_info($sformatf("%s: step of %0d ns at cycle %0d", what, delta_ns, step_cycle));
endtask

// A remainder waits under the hold, and the step lands `before_ns` ahead of its end. The hold of
// before the step stays through the resync, and the entry found then still holds, so the
// remainder leaves when the hold ends, or when the list is followed again if that is later.
task automatic hold_step_before_end(input longint base_ns, input longint before_ns, input bit backward);
  longint start;
  longint step_cycle;
  longint target_ns;
  longint end_ns;
  longint earliest;
  longint due;
  longint port;
  int unsigned tag;
  int     from;
  int     index;
  string  what;

  what = $sformatf("step %s to %0d ns before the end of the hold", backward ? "back" : "forward",
                   before_ns);
  start = hold_step_cycle_start(base_ns) + HoldStepCycleNs;
  hold_step_backlog(gate_cycle_of((start + 3000) * 1000));
  if (!u_mac.preempted_open) begin
    tb_error($sformatf("%s: no remainder waits 3 us into the hold", what));
    return;
  end
  tag = u_mac.preempt_tag;
  from = frag_total();

  // From 5 us into the cycle to the hold end of the same cycle, or of the cycle before
  target_ns = start + HoldStepEndNs - before_ns - (backward ? HoldStepCycleNs : 0);
  step_cycle = gate_cycle_of((start + 5000) * 1000);
  hold_step_at(step_cycle, target_ns, what);
  end_ns = target_ns + before_ns;

  // The first sample whose instant is past the hold releases the remainder, a lead later
  earliest = gate_sample_cycle(end_ns) + TxLeadCycles;
  due = earliest + GateAccuracyCycles;
  if (due < step_cycle + GateStepResyncCycles + GateAccuracyCycles)
    due = step_cycle + GateStepResyncCycles + GateAccuracyCycles;
  hold_step_backlog(due + 8);
  index = fragment_index(tag, 0, from);

  // Where a late remainder went, up to two list cycles on
  for (int k = 0; k < 2 * HoldStepCycleNs * 1000 / ClockPs && index < 0; k += 64) begin
    hold_step_backlog(u_monitors.cycle + 64);
    index = fragment_index(tag, 0, from);
  end
  port = index >= 0 ? frag_cycle(index) : -1;
  tb_info($sformatf("%s: step at cycle %0d, remainder at %0d (%0d cycles after the step), first port cycle after the hold %0d",
                    what, step_cycle, port, port - step_cycle, earliest));
  if (port < 0 || port > due)
    tb_error($sformatf("%s: remainder left at cycle %0d, due by %0d", what, port, due));
  else if (port < earliest)
    tb_error($sformatf("%s: remainder left at cycle %0d, %0d cycles before the first sample past the hold allows",
                       what, port, earliest - port));
endtask

// A preemptable fragment is on the wire and a class 5 frame waits for the hold stretch when the
// step lands `before_ns` ahead of the hold. The hold and class 5 come in together, in the first
// sample that reaches the start of the hold in the new time or a later one after the resync. A
// fragment that starts after the step yields to that sample, so its last word comes two or more
// cycles after it, and the class 5 frame leaves a lead after it or once the cut fragment has
// left the wire.
task automatic hold_step_before_start(input longint base_ns, input longint before_ns, input bit backward);
  longint start;
  longint step_cycle;
  longint target_ns;
  longint hold_ns;
  longint hold_cycle;
  longint hold_sample;
  longint last_word;
  longint express_port;
  longint wire_free;
  longint limit;
  int unsigned tag;
  int     from;
  int     previous;
  string  what;

  what = $sformatf("step %s to %0d ns before the start of the hold", backward ? "back" : "forward",
                   before_ns);
  start = hold_step_cycle_start(base_ns);
  if (gate_now_ns() > start + 12800) start += HoldStepCycleNs;
  hold_step_backlog(gate_cycle_of((start + 12800) * 1000));
  tag = fabric_frame(5, 200, $urandom);
  from = frag_total();

  // From 13.5 us into the cycle to the hold start of the next cycle, or of the same one
  target_ns = start + HoldStepStartNs - before_ns + (backward ? 0 : HoldStepCycleNs);
  step_cycle = gate_cycle_of((start + 13500) * 1000);
  hold_step_at(step_cycle, target_ns, what);
  hold_ns = target_ns + before_ns;
  hold_cycle = gate_cycle_of(hold_ns * 1000);
  hold_sample = gate_sample_cycle(hold_ns);
  hold_step_backlog(hold_cycle + GateStepResyncCycles + 400);

  // CUTS AFTER THE STEP
  for (int k = from; k < frag_total(); k++) begin
    if (frag_express(k) || frag_final(k) || frag_cycle(k) <= step_cycle) continue;
    last_word = frag_cycle(k) + (frag_bytes(k) + 3) / 4 - 1;
    tb_info($sformatf("%s: step at cycle %0d, fragment from %0d cut at %0d, hold at port cycle %0d, first sample seeing it %0d",
                      what, step_cycle, frag_cycle(k), last_word, hold_cycle, hold_sample));
    if (last_word < hold_sample + HoldStepYieldCycles)
      tb_error($sformatf("%s: preemptable fragment from cycle %0d cut at cycle %0d, %0d cycles before the hold, %0d cycles after its first sample",
                         what, frag_cycle(k), last_word, hold_cycle - last_word, last_word - hold_sample));
  end

  // EXPRESS AFTER A CUT
  express_port = gate_port_of(tag);
  if (express_port < 0) begin
    tb_error($sformatf("%s: class 5 frame never left", what));
    return;
  end
  previous = -1;
  for (int k = from; k < frag_total(); k++) if (!frag_express(k) && frag_cycle(k) < express_port) previous = k;
  if (previous >= 0 && !frag_final(previous) && frag_cycle(previous) > step_cycle) begin
    last_word = frag_cycle(previous) + (frag_bytes(previous) + 3) / 4 - 1;
    wire_free = frag_cycle(previous) + wire_cycles(frag_bytes(previous), 2'd3);
    limit = last_word - HoldStepYieldCycles + TxLeadCycles;
    if (limit < wire_free + GateAccuracyCycles) limit = wire_free + GateAccuracyCycles;
    tb_info($sformatf("%s: fragment cut at cycle %0d, wire free at %0d, class 5 frame at %0d, due by %0d",
                      what, last_word, wire_free, express_port, limit));
    if (express_port > limit)
      tb_error($sformatf("%s: class 5 frame at cycle %0d, %0d cycles after the fragment cut before it at %0d",
                         what, express_port, express_port - last_word, last_word));
  end
endtask

task automatic test_gate_step_hold_boundary();
  longint before_ns [HoldStepCases] = '{100, 300, 449, 600, 747, 900, 1100};
  longint base_ns;
  bit     quick;

  quick = $test$plusargs("quick");
  tb_set_budget(quick ? 200000 : 600000);
  mac_ready_always();
  gate_start_clock();
  set_mode_preemptable(0, ModeStrict, 1'b1);
  set_mode_preemptable(5, ModeGated, 1'b0);
  preemption_on(0);

  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(5, HoldStepCycleNs, 0, base_ns);
  gate_entry(0, 8'hDF, HoldStepStartNs, OpRelease);
  gate_entry(1, 8'hFF, 3000, OpHold);
  gate_entry(2, 8'hFF, 4000, OpHold);
  gate_entry(3, 8'hFF, HoldStepEndNs - HoldStepStartNs - 7000, OpSetGates);
  gate_entry(4, 8'hDF, HoldStepCycleNs - HoldStepEndNs, OpRelease);
  gate_change_at(base_ns, "list");
  gate_wait_until((base_ns + 2000) * 1000);

  for (int n = 0; n < HoldStepCases; n++) begin
    if (quick && n != 2 && n != 4) continue;
    hold_step_before_end(base_ns, before_ns[n], n % 2 == 1);
    hold_step_before_start(base_ns, before_ns[n], n % 2 == 0);
  end

  gate_release_all();
  finish_test();
endtask
