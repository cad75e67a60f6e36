// Two forward steps 75 to 90 cycles apart, the second landing in the open stretch of the cycle
// that a pending change cuts, and the same steps with no change pending. The new list is the
// running one again with its base at the change time, so class 2 closes there for 1 us while the
// old list would keep it open 2 us longer.
localparam longint TwoStepsCycleNs = 10000;
localparam longint TwoStepsCutNs = 6000;      // change time, into a cycle of the old list
localparam longint TwoStepsFirstNs = 3212;
localparam longint TwoStepsSetupNs = 125000;  // change time after CONFIG_CHANGE
localparam int     TwoStepsFrameBytes = 1000;
localparam int     TwoStepsFrames = 6;
localparam int     TwoStepsCases = 4;

task automatic two_steps_list(input longint base_ns);
  gate_list(3, TwoStepsCycleNs, 0, base_ns);
  gate_entry(0, 8'hFB, 1000);
  gate_entry(1, 8'hFF, 7000);
  gate_entry(2, 8'hFB, 2000);
endtask

task automatic test_gate_two_forward_steps();
  longint second_ns [TwoStepsCases] = '{12539, 5000, 21000, 29800};
  int     gaps [TwoStepsCases] = '{80, 75, 86, 90};
  longint land_ns [TwoStepsCases] = '{3400, 2600, 4200, 4800};  // before the cut
  longint base_ns;
  longint cut_ns;
  longint before_ns;
  longint first_cycle;
  longint second_cycle;
  longint offset;
  longint fit;
  longint due;
  longint port;
  longint opening;
  int unsigned tags [TwoStepsFrames];
  int unsigned tag;
  bit     pending;
  string  what;

  tb_set_budget(900000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  two_steps_list(base_ns);
  gate_change_at(base_ns, "list");
  gate_wait_unlocked("list");

  for (int n = 0; n < 2 * TwoStepsCases; n++) begin
    pending = n % 2 == 0;
    what = $sformatf("steps +%0d ns and +%0d ns %0d cycles apart, %s", TwoStepsFirstNs,
                     second_ns[n / 2], gaps[n / 2], pending ? "change pending" : "no change");

    // CUT INSTANT
    // With a change pending it is the change time, otherwise the same place in a cycle
    cut_ns = gate_now_ns() + TwoStepsSetupNs;
    cut_ns += (TwoStepsCutNs - (cut_ns - base_ns) % TwoStepsCycleNs + TwoStepsCycleNs) % TwoStepsCycleNs;
    if (pending) begin
      two_steps_list(cut_ns);
      gate_change_at(cut_ns, what);
    end

    // STEPS
    before_ns = cut_ns - land_ns[n / 2] - second_ns[n / 2] - TwoStepsFirstNs;
    first_cycle = gate_cycle_of(before_ns * 1000 - longint'(gaps[n / 2]) * ClockPs);
    second_cycle = first_cycle + gaps[n / 2];
    gate_wait_cycle(first_cycle - 400);
    foreach (tags[i]) tags[i] = fabric_frame(2, TwoStepsFrameBytes, $urandom);
    gate_wait_cycle(first_cycle - 20);
    offset = longint'(u_monitors.cycle) - longint'(tb_now());
    ptp_step_at(longint'(first_cycle - offset), TwoStepsFirstNs);
    ptp_step_at(longint'(second_cycle - offset), second_ns[n / 2]);
    gate_wait_cycle(second_cycle + 2);
    if (tul_tb_gate_model_pkg::gm_last_step() != second_cycle)
      tb_error($sformatf("%s: second step seen at cycle %0d, meant for %0d", what,
                         tul_tb_gate_model_pkg::gm_last_step(), second_cycle));

    // The first frame still waiting leaves in the first window that holds it from 1.5 us on
    fit = tul_tb_gate_model_pkg::gm_first_fit(2,
        tul_tb_gate_model_pkg::gm_time_at(second_cycle + GateStepResyncCycles),
        gate_need_ps(TwoStepsFrameBytes, 3), tul_tb_gate_model_pkg::gm_time_at(second_cycle));
    due = gate_cycle_of(fit) + GateAccuracyCycles;
    gate_wait_cycle(due + 4);
    foreach (tags[i]) begin
      port = gate_port_of(tags[i]);
      if (port >= 0 && port <= second_cycle) continue;
      if (port < 0 || port > due)
        tb_error($sformatf("%s: class 2 frame %0d left at cycle %0d, due by %0d", what, i, port, due));
      break;
    end

    // AFTER THE CUT
    gate_wait_until((cut_ns + 12000) * 1000);
    if (pending) begin
      expect_read(GateRegOperCycleTime, 32'(TwoStepsCycleNs), {what, ": OPER_CYCLE_TIME"});
      expect_read(GateRegOperBaseNsec, 32'(cut_ns % NsPerSecond), {what, ": OPER_BASE_TIME"});
      gate_wait_unlocked(what);
      base_ns = cut_ns;
    end
    opening = tul_tb_gate_model_pkg::gm_open_after(2,
        tul_tb_gate_model_pkg::gm_close_after(2, gate_now_ps()));
    gate_wait_until(opening - 800000);
    if (u_monitors.stored_count[2] == 0) begin
      tag = fabric_frame(2, 200, $urandom);
      gate_wait_until(opening + 1000000);
      gate_expect_opening(tag, opening, {what, ", next opening"});
    end else begin
      tb_error($sformatf("%s: class 2 frames still queued at the next closed stretch", what));
    end
  end

  gate_release_all();
  finish_test();
endtask
