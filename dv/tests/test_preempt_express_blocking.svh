// Cycles from a stored express frame's tlast to its first word on an idle port
task automatic idle_release_delay(output longint delay);
  int unsigned tag;
  int          from;
  int          index;
  from  = frag_total();
  tag   = fabric_frame(ExpressClass, 60, $urandom);
  wait_drain(100000);
  index = fragment_index(tag, 0, from);
  delay = (index >= 0) ? frag_port(index) - longint'(fr_tlast_cycle[tag_frame[tag % MaxFrames] - 1])
                       : 0;
endtask

// Next preemptable start fragment on the wire, -1 if none comes
task automatic wait_preemptable_start(inout longint seen, output longint start);
  int waited;
  waited = 0;
  while (!(u_mac.in_fragment && u_mac.fragment_start != seen && !u_mac.fragment_sideband[6] &&
           u_mac.fragment_sideband[5]) && waited < 20000) begin
    wait_cycles(1);
    waited++;
  end
  if (waited >= 20000) begin
    tb_error("no preemptable frame started within 20000 cycles");
    start = -1;
    return;
  end
  start = u_mac.fragment_start;
  seen  = start;
endtask

// An express frame whose idle-port start would fall `phase` cycles after a preemptable start,
// counted from the start seen last and whole preemptable frames of `period` cycles. Returns the
// extra wait over the idle port.
task automatic express_at_phase(input longint phase, input longint period, input longint delay,
                                inout longint seen, output longint wait_cycles_seen);
  longint      start;
  longint      target;
  int unsigned tag;
  int          frame;
  int          from;
  int          index;
  wait_cycles_seen = -1;
  wait_preemptable_start(seen, start);
  if (start < 0) return;
  target = start + period + phase - delay;
  while (target - 15 < longint'(tb_now()) + 2) target += period;
  while (longint'(tb_now()) < target - 15) wait_cycles(1);
  from = frag_total();
  tag  = fabric_frame(ExpressClass, 60, $urandom);
  wait_fate(tag, FateLeft, 100000);
  frame = tag_frame[tag % MaxFrames] - 1;
  index = fragment_index(tag, 0, from);
  wait_cycles_seen = (index >= 0) ? frag_port(index) - (longint'(fr_tlast_cycle[frame]) + delay) : -1;
endtask

task automatic blocking_at(input int rate, input int add_frag);
  int     uncuttable;
  longint period;
  longint delay;
  longint check_delay;
  longint seen;
  longint waited;
  longint worst_uncut;
  longint worst_cut;
  longint phase;
  int     bound;

  mac_set_rate(rate);
  preemption_on(add_frag);
  uncuttable = 119 + 64 * add_frag;
  period     = frame_wire_cycles(uncuttable, rate);
  bound      = blocking_bound(rate, add_frag);
  idle_release_delay(delay);
  idle_release_delay(check_delay);
  if (delay != check_delay) tb_error($sformatf("idle release delay %0d then %0d cycles", delay,
                                               check_delay));

  // UNCUTTABLE FRAMES
  // A backlog is stored while the encoder refuses every start, so the fabric is free afterwards
  // for express frames at chosen instants. Phases -2 to 6 cover the worst case, one cycle after a
  // preemptable start, and three more spread over the frame.
  worst_uncut = 0;
  seen        = -1;
  mac_ready_random(100);
  for (int i = 0; i < 36; i++) void'(fabric_frame(PreemptClass, uncuttable, $urandom));
  fabric_wait_idle();
  wait_cycles(40);
  mac_ready_always();
  for (int p = 0; p < 12; p++) begin
    phase = (p < 9) ? p - 2 : (p - 8) * period / 4;
    express_at_phase(phase, period, delay, seen, waited);
    if (waited < 0) break;
    if (waited > worst_uncut) worst_uncut = waited;
  end
  wait_drain(400000);

  // CUTTABLE FRAMES
  worst_cut = 0;
  mac_ready_random(100);
  for (int i = 0; i < 20; i++) void'(fabric_frame(PreemptClass, 1000, $urandom));
  fabric_wait_idle();
  wait_cycles(40);
  mac_ready_always();
  for (int p = 0; p < 8; p++) begin
    phase = (p < 4) ? p : $urandom % frame_wire_cycles(1000, rate);
    express_at_phase(phase, frame_wire_cycles(1000, rate), delay, seen, waited);
    if (waited < 0) break;
    if (waited > worst_cut) worst_cut = waited;
  end
  wait_drain(400000);

  tb_info($sformatf("MEASURED express_blocking rate %0d ADD_FRAG_SIZE %0d: worst wait %0d cycles behind uncuttable frames, %0d behind cuttable frames, bound %0d cycles (idle release %0d cycles)",
                    rate, add_frag, worst_uncut, worst_cut, bound, delay));
  if (worst_uncut != bound)
    tb_error($sformatf("rate %0d ADD_FRAG_SIZE %0d: worst wait %0d cycles, the bound is %0d", rate,
                       add_frag, worst_uncut, bound));
  if (worst_cut > bound)
    tb_error($sformatf("rate %0d ADD_FRAG_SIZE %0d: wait %0d cycles behind a cuttable frame, above the bound %0d",
                       rate, add_frag, worst_cut, bound));
endtask

task automatic test_preempt_express_blocking();
  int lowest_rate;
  tb_set_budget(4000000);
  if (!$value$plusargs("lowest_rate=%d", lowest_rate)) lowest_rate = 0;
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  for (int rate = 3; rate >= lowest_rate; rate--)
    for (int add_frag = 0; add_frag < 4; add_frag++) blocking_at(rate, add_frag);
  finish_test();
endtask
