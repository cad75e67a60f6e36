// Forward steps past the change time of a pending change. The old list opens class 2 for the first
// half of a 10 us cycle. The new lists open it twice in a short cycle, from 3 us or 5 us into the
// cycle, and each step lands 500 ns or 300 ns into a cycle of the new list, so the first opening
// after the step comes well after the resync.
localparam longint PastChangeOldCycleNs = 10000;
localparam int     PastChangeLength = 4;
localparam int     PastChangeFrameBytes = 1000;  // 809.6 ns at 10 Gb/s, two fit a 2 us window

// STATUS with the list enabled at 10 Gb/s
function automatic logic [31:0] past_change_status(input bit locked, input bit pending);
  return {24'h0, 1'b1, 1'b0, 2'd3, 2'b00, locked, pending} | (32'(mac_verified_i) << 2);
endfunction

// A new list of four entries, class 2 closed, open, closed, open
task automatic past_change_program(input longint base_ns, input longint first_closed,
                                   input longint second_closed, input longint cycle_ns);
  gate_list(PastChangeLength, cycle_ns, 0, base_ns);
  gate_entry(0, 8'hFB, first_closed);
  gate_entry(1, 8'hFF, 2000);
  gate_entry(2, 8'hFB, second_closed);
  gate_entry(3, 8'hFF, cycle_ns - first_closed - 2000 - second_closed);
endtask

// Step in monitor cycle `step_cycle` so that the time of day lands at `landing` (ps, to within 1 ns)
task automatic past_change_step(input longint step_cycle, input longint landing,
                                output longint delta_ns);
  longint offset;
  gate_wait_cycle(step_cycle - 20);
  delta_ns = (landing - gate_now_ps() - (step_cycle - longint'(u_monitors.cycle)) * ClockPs) / 1000;
  offset = longint'(u_monitors.cycle) - longint'(tb_now());
  ptp_step_at(longint'(step_cycle - offset), delta_ns);
  gate_wait_cycle(step_cycle + 2);
  if (tul_tb_gate_model_pkg::gm_last_step() != step_cycle)
    tb_error($sformatf("step seen at cycle %0d, meant for %0d", tul_tb_gate_model_pkg::gm_last_step(),
                       step_cycle));
endtask

// After a step in `step_cycle` to past the change time of a list of `length` entries: nothing
// pending and the lock set once the block has seen the step, then LIST_DONE at the release cycle.
// S is the step cycle, because its sample instant is the first at or after the change time. The
// step comes as the copy-back starts, so R may move out by up to the resync time.
task automatic past_change_expect_swap(input longint step_cycle, input string what);
  longint release_cycle;
  longint done_cycle;
  longint delay;
  int waited;

  release_cycle = step_cycle + 4 * PastChangeLength + 64;
  gate_wait_cycle(step_cycle + 36);
  expect_read(RegStatus, past_change_status(1'b1, 1'b0), {what, ": STATUS 36 cycles after the step"});

  waited = 0;
  while (irq_o !== 1'b1 && waited < 20000) begin
    gate_tick();
    waited++;
  end
  done_cycle = u_monitors.cycle;
  delay = done_cycle - release_cycle;
  $display("MEASURED gate_step_past_change: %s, irq_o rose %0d cycles after R = S + 4 x %0d + 64",
           what, delay, PastChangeLength);
  if (waited >= 20000) tb_error({what, ": LIST_DONE never raised irq_o"});
  else if (delay < 0 || delay > 1 + GateStepResyncCycles)
    tb_error($sformatf("%s: irq_o rose %0d cycles after the release cycle, allowed 0 to %0d", what,
                       delay, 1 + GateStepResyncCycles));
  expect_read(RegStatus, past_change_status(1'b0, 1'b0), {what, ": STATUS after LIST_DONE"});
  expect_read(RegIrqStatus, 32'h1, {what, ": IRQ_STATUS after the copy-back"});
  apb_write(RegIrqStatus, 32'h1);
endtask

// No class 2 frame starts from the step to the first opening of the new list
task automatic past_change_none_before(input longint step_cycle, input longint opening,
                                       input string what);
  for (int unsigned k = 0; k < 4096 && k < sent_total(); k++) begin
    int unsigned index = sent_total() - 1 - k;
    if (sent_port_time(index) <= step_cycle) break;
    if (sent_class(index) == 2 && sent_port_time(index) < gate_cycle_of(opening))
      tb_error($sformatf("%s: class 2 frame at cycle %0d, after the step and before the opening at %0d ns",
                         what, sent_port_time(index), opening / 1000));
  end
endtask

task automatic test_gate_step_past_change();
  longint base_ns;
  longint change_ns;
  longint new_base;
  longint cycle_start;
  longint step_cycle;
  longint landing;
  longint delta_ns;
  longint new_cycle;
  int unsigned tags [3];
  bit quick;

  quick = $test$plusargs("quick");
  tb_set_budget(600000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  apb_write(RegIrqEnable, 32'h1);

  // RUNNING LIST
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, PastChangeOldCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 5000);
  gate_entry(1, 8'hFB, 5000);
  gate_change_at(base_ns, "running list");
  gate_wait_unlocked("running list");
  apb_write(RegIrqStatus, 32'h1);

  // STEP OVER THE WHOLE WAIT
  // A change 1 ms ahead, and a step of about 0.9 ms taken in the closed half of an old cycle that
  // lands 12 new cycles and 500 ns past the change time
  if (!quick) begin
    new_cycle = 8000;
    new_base = gate_round_us(gate_now_ns() + 1000000);
    past_change_program(new_base, 3000, 2000, new_cycle);
    gate_change_at(new_base, "change 1 ms ahead");
    change_ns = new_base;
    expect_read(RegStatus, past_change_status(1'b0, 1'b1), "change 1 ms ahead: STATUS before the step");

    cycle_start = base_ns * 1000 + ((gate_now_ns() - base_ns) / PastChangeOldCycleNs + 1) *
                  PastChangeOldCycleNs * 1000;
    gate_wait_until(cycle_start + 5200000);
    foreach (tags[i]) tags[i] = fabric_frame(2, PastChangeFrameBytes, $urandom);
    step_cycle = gate_cycle_of(cycle_start + 8000000);
    landing = change_ns * 1000 + (12 * new_cycle + 500) * 1000;
    past_change_step(step_cycle, landing, delta_ns);
    tb_info($sformatf("step of %0d ns at cycle %0d, %0d ns before the change time", delta_ns,
                      step_cycle, change_ns - (gate_now_ps() / 1000 - delta_ns)));
    past_change_expect_swap(step_cycle, "step over 0.9 ms");

    // two frames in the first window of the new list, the third at the next one
    cycle_start = change_ns * 1000 + 12 * new_cycle * 1000;
    gate_wait_until(cycle_start + (new_cycle + 1000) * 1000);
    past_change_none_before(step_cycle, cycle_start + 3000000, "step over 0.9 ms");
    gate_expect_opening(tags[0], cycle_start + 3000000, "step over 0.9 ms, first window of the new list");
    gate_expect_not_before(tags[1], cycle_start + 3000000, "step over 0.9 ms, second frame");
    if (gate_port_of(tags[1]) >= gate_cycle_of(cycle_start + 5000000))
      tb_error("step over 0.9 ms: second frame missed the first window of the new list");
    gate_expect_opening(tags[2], cycle_start + 7000000, "step over 0.9 ms, second window of the new list");
    expect_read(GateRegOperCycleTime, 32'(new_cycle), "step over 0.9 ms: OPER_CYCLE_TIME");
    expect_read(GateRegOperListLen, 32'(PastChangeLength), "step over 0.9 ms: OPER_LIST_LEN");
  end

  // STEP FROM BEFORE THE SWAP TO PAST THE CHANGE TIME
  // The step arrives 5 cycles before the swap would begin and lands 300 ns past the change time.
  // Class 2 is closed for the first 5 us of the new cycle, so the frames are written after it.
  new_cycle = 9000;
  new_base = gate_round_us(gate_now_ns() + 100000);
  past_change_program(new_base, 5000, 1000, new_cycle);
  gate_change_at(new_base, "step across the swap");
  change_ns = new_base;
  step_cycle = gate_sample_cycle(change_ns - 16800) - 2 - 5;
  landing = (change_ns + 300) * 1000;
  past_change_step(step_cycle, landing, delta_ns);
  tb_info($sformatf("step of %0d ns at cycle %0d, 5 cycles before the swap start", delta_ns, step_cycle));
  foreach (tags[i]) tags[i] = fabric_frame(2, PastChangeFrameBytes, $urandom);
  past_change_expect_swap(step_cycle, "step across the swap");

  gate_wait_until((change_ns + new_cycle + 1000) * 1000);
  past_change_none_before(step_cycle, (change_ns + 5000) * 1000, "step across the swap");
  gate_expect_opening(tags[0], (change_ns + 5000) * 1000, "step across the swap, first window of the new list");
  gate_expect_not_before(tags[1], (change_ns + 5000) * 1000, "step across the swap, second frame");
  if (gate_port_of(tags[1]) >= gate_cycle_of((change_ns + 7000) * 1000))
    tb_error("step across the swap: second frame missed the first window of the new list");
  gate_expect_opening(tags[2], (change_ns + 8000) * 1000, "step across the swap, second window of the new list");
  expect_read(GateRegOperCycleTime, 32'(new_cycle), "step across the swap: OPER_CYCLE_TIME");

  gate_release_all();
  finish_test();
endtask
