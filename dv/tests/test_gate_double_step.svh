// Two backward steps 30 to 60 cycles apart. The second takes the time below a whole second, so
// the seconds field falls by one while the resync of the first is still running.
localparam longint DoubleStepCycleNs = 23000;
localparam longint DoubleStepFirstNs = -4666;
localparam longint DoubleStepSecondNs = -42952;
localparam int     DoubleStepFrameBytes = 194;
localparam int     DoubleStepCases = 8;

task automatic test_gate_double_step();
  int     gaps [DoubleStepCases] = '{30, 32, 36, 41, 47, 53, 58, 60};
  longint closed_ns [DoubleStepCases] = '{700, 1500, 2900, 1100, 2300, 1900, 800, 2600};
  longint base_ns;
  longint second;
  longint first_ns;
  longint phase;
  longint first_cycle;
  longint second_cycle;
  longint fit;
  longint due;
  longint port;
  longint opening;
  longint landing_ns;
  int unsigned tag;
  string  what;

  tb_set_budget(600000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  gate_set_mode(5, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, DoubleStepCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 20000);
  gate_entry(1, 8'hDB, 3000);
  gate_change_at(base_ns, "list");
  gate_wait_unlocked("list");

  for (int n = 0; n < DoubleStepCases; n++) begin
    what = $sformatf("steps %0d cycles apart", gaps[n]);

    // CLOCK SET 20 US BEFORE A WHOLE SECOND
    second = gate_now_ns() / NsPerSecond + 2;
    ptp_set(second - 1, int'(NsPerSecond - 20000), 0);
    wait_cycles(3 * TxLeadCycles);

    // First step in the closed entry, at least 5 us after the second, so only the second step
    // crosses back over it
    first_ns = second * NsPerSecond + 5000;
    phase = (first_ns - base_ns) % DoubleStepCycleNs;
    first_ns += (20000 + closed_ns[n] - phase + DoubleStepCycleNs) % DoubleStepCycleNs;

    // class 5 frame waiting in the closed entry
    gate_wait_until((first_ns - closed_ns[n] + 100) * 1000);
    tag = fabric_frame(5, DoubleStepFrameBytes, $urandom);

    // STEPS
    first_cycle = gate_cycle_of(first_ns * 1000);
    second_cycle = first_cycle + gaps[n];
    gate_wait_cycle(first_cycle - 20);
    ptp_step_in(first_cycle, DoubleStepFirstNs);
    ptp_step_in(second_cycle, DoubleStepSecondNs);
    gate_wait_cycle(second_cycle + 2);
    if (tul_tb_gate_model_pkg::gm_last_step() != second_cycle)
      tb_error($sformatf("%s: second step seen at cycle %0d, meant for %0d", what,
                         tul_tb_gate_model_pkg::gm_last_step(), second_cycle));
    if (gate_now_ns() >= second * NsPerSecond)
      tb_error($sformatf("%s: time of day %0d ns after the second step is not below the second",
                         what, gate_now_ns()));

    // Class 5 follows the list again at most 1.5 us after the second step, so the frame leaves
    // in the first window from there that holds it
    fit = tul_tb_gate_model_pkg::gm_first_fit(5,
        tul_tb_gate_model_pkg::gm_time_at(second_cycle + GateStepResyncCycles),
        gate_need_ps(DoubleStepFrameBytes, 3), tul_tb_gate_model_pkg::gm_time_at(second_cycle));
    due = gate_cycle_of(fit) + GateAccuracyCycles;
    // The transmit log takes a frame at its last word
    gate_wait_cycle(due + frame_wire_cycles(DoubleStepFrameBytes, 3));
    port = gate_port_of(tag);
    while (port < 0 && u_monitors.cycle < due + 2 * DoubleStepCycleNs * 1000 / ClockPs) begin
      gate_tick();
      port = gate_port_of(tag);
    end
    landing_ns = tul_tb_gate_model_pkg::gm_time_at(second_cycle) / 1000;
    tb_info($sformatf("%s: steps at cycles %0d and %0d, time at the ports %0d ns after the second, %0d ns into the list cycle",
                      what, first_cycle, second_cycle, landing_ns, (landing_ns - base_ns) % DoubleStepCycleNs));
    tb_info($sformatf("%s: first fit from 1.5 us at %0d ps, %0d ps into the list cycle, due by cycle %0d, class 5 frame at %0d, %0d ps into the list cycle",
                      what, fit, (fit - base_ns * 1000) % (DoubleStepCycleNs * 1000), due, port,
                      port < 0 ? -1 :
                      (tul_tb_gate_model_pkg::gm_time_at(port) - base_ns * 1000) % (DoubleStepCycleNs * 1000)));
    if (port < 0 || port > due)
      tb_error($sformatf("%s: class 5 frame left at cycle %0d, due by cycle %0d (%0d cycles after the second step)",
                         what, port, due, due - second_cycle));

    // NEXT OPENING
    // A frame written in the following closed entry meets the opening that ends it
    opening = tul_tb_gate_model_pkg::gm_open_after(5,
        tul_tb_gate_model_pkg::gm_close_after(5, gate_now_ps()));
    gate_wait_until(opening - 2000000);
    tag = fabric_frame(5, DoubleStepFrameBytes, $urandom);
    gate_wait_until(opening + 1000000);
    gate_expect_opening(tag, opening, {what, ", next opening"});
  end

  gate_release_all();
  finish_test();
endtask
