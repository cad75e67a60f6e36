// Time steps while class 2 follows a 10 us cycle that opens it for the first 5 us
localparam longint GateStepCycleNs = 10000;
localparam longint GateStepResyncCycles = 469;  // 1.5 us, rounded up to whole cycles

function automatic longint gate_step_cycle_start(input longint base_ns, input longint instant);
  longint base = base_ns * 1000;
  return base + (instant - base) / (GateStepCycleNs * 1000) * GateStepCycleNs * 1000;
endfunction

// Step by delta_ns in the cycle at which the time of day reaches `instant`
task automatic gate_step_when(input longint instant, input longint delta_ns);
  gate_wait_until(instant - 10 * ClockPs);
  ptp_step_at(tb_now() + 10, delta_ns);
  wait_cycles(12);
endtask

task automatic test_gate_time_step();
  longint base_ns;
  longint start;
  longint step_cycle;
  longint planned;
  longint port;
  int unsigned tag;
  int unsigned tags [8];

  tb_set_budget(300000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, GateStepCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 5000);
  gate_entry(1, 8'hFB, 5000);
  gate_change_at(base_ns, "list");
  gate_wait_until(base_ns * 1000 + 15000000);

  // BACKWARD STEP IN MID-CYCLE
  // From 6 us into the cycle back to 3 us: the gate opens again for 2 us
  start = gate_step_cycle_start(base_ns, gate_now_ps()) + GateStepCycleNs * 1000;
  gate_wait_until(start + 5500000);
  tag = fabric_frame(2, 200, $urandom);
  gate_step_when(start + 6000000, -3000);
  step_cycle = tul_tb_gate_model_pkg::gm_last_step();
  gate_wait_until(start + 5000000 + 1000000);
  port = gate_port_of(tag);
  if (port < 0 || port >= gate_cycle_of(start + 5000000))
    tb_error($sformatf("backward step: waiting class 2 frame did not leave in the reopened window (cycle %0d)", port));
  else
    $display("MEASURED gate_time_step: backward step, first word %0d cycles after the step (window closes %0d cycles after it)",
             port - step_cycle, gate_cycle_of(start + 5000000) - step_cycle);

  // gated classes follow the list again no later than 1.5 us after the step
  if (port > step_cycle + GateStepResyncCycles + GateAccuracyCycles)
    tb_error($sformatf("backward step: first word %0d cycles after the step, allowed %0d (1.5 us and the accuracy target)",
                       port - step_cycle, GateStepResyncCycles + GateAccuracyCycles));

  // FORWARD STEP
  // From 1 us to 7 us into a cycle while class 2 is backlogged: nothing starts until 10 us
  start = gate_step_cycle_start(base_ns, gate_now_ps()) + GateStepCycleNs * 1000;
  gate_wait_until(start - 2000000);
  foreach (tags[i]) tags[i] = fabric_frame(2, 1000, $urandom);
  gate_step_when(start + 1000000, 6000);
  gate_wait_until(start + 10000000 + 1000000);
  for (int i = 0; i < 8; i++) begin
    port = gate_port_of(tags[i]);
    if (port >= 0 && port > tul_tb_gate_model_pkg::gm_last_step() + 1 &&
        port < gate_cycle_of(start + 10000000))
      tb_error($sformatf("forward step: class 2 frame %0d started at cycle %0d inside the skipped closed time", i, port));
  end
  for (int i = 0; i < 8; i++) begin
    port = gate_port_of(tags[i]);
    if (port >= gate_cycle_of(start + 10000000)) begin
      gate_expect_opening(tags[i], start + 10000000, "forward step, first frame of the next window");
      break;
    end
    if (i == 7 || port < 0) tb_error("forward step: no class 2 frame opened the next window");
  end
  gate_wait_until(start + 20000000);

  // STEPS INSIDE THE SELECTION LEAD
  // A frame planned for the opening sees the time jump forward to 0.5 us before the close, and
  // later one back to 4.5 us before the opening. Either way the planned start is cancelled.
  for (int direction = 0; direction < 2; direction++) begin
    start = gate_step_cycle_start(base_ns, gate_now_ps()) + GateStepCycleNs * 1000;
    gate_wait_until(start - 3000000);
    tag = fabric_frame(2, 1000, $urandom);
    planned = gate_cycle_of(start);
    gate_wait_cycle(planned - 20);
    ptp_step_at(tb_now() + 10, direction == 0 ? 4500 : -4500);
    gate_wait_cycle(planned + 2);
    if (direction == 0) begin
      gate_wait_until(gate_step_cycle_start(base_ns, gate_now_ps()) + GateStepCycleNs * 1000 + 2000000);
      gate_expect_opening(tag, gate_step_cycle_start(base_ns, gate_now_ps()), "forward step in the lead, next opening");
    end else begin
      gate_wait_until(start + 2000000);
      gate_expect_opening(tag, start, "backward step in the lead, same opening later");
    end
    tb_info($sformatf("step inside the lead: planned start %0d, step at %0d, first word at %0d", planned,
                      tul_tb_gate_model_pkg::gm_last_step(), gate_port_of(tag)));
    if (gate_port_of(tag) == planned) tb_error("step inside the lead: the planned start was not cancelled");
    gate_wait_until(gate_now_ps() + GateStepCycleNs * 1000);
  end

  gate_release_all();
  finish_test();
endtask
