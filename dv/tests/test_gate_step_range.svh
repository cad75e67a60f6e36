// Steps at chosen distances before the planned start of a strict class 0 frame that waits behind a
// 1,500-byte frame. The gate list runs, so the step applies to every class. The start survives a
// step in its own cycle, is cancelled by a step 1 to 26 cycles before it and survives one 27 cycles
// or more before it.
localparam longint StepRangeCycleNs = 10000;
localparam longint StepRangeCancelCycles = 26;

task automatic test_gate_step_range();
  int distances [8] = '{0, 1, 2, 12, 25, 26, 27, 40};
  longint base_ns;
  longint planned;
  longint step_cycle;
  longint expected;
  longint port;
  longint offset;
  longint delta_ns;
  int unsigned first_tag;
  int unsigned tag;

  tb_set_budget(300000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, StepRangeCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 5000);
  gate_entry(1, 8'hFB, 5000);
  gate_change_at(base_ns, "list");
  gate_wait_until(base_ns * 1000 + 2000000);

  foreach (distances[k]) begin
    // the second frame's planned start is the cycle the first one frees the wire
    first_tag = fabric_frame(0, 1500, $urandom);
    tag = fabric_frame(0, 200, $urandom);
    while (gate_port_of(first_tag) < 0 && !(u_monitors.frag_active &&
                                            u_monitors.frame_word0[0] == first_tag)) gate_tick();
    planned = u_monitors.frag_port_time + frame_wire_cycles(1500, 3);
    delta_ns = k % 2 == 0 ? 2000 : -2000;
    offset = longint'(u_monitors.cycle) - longint'(tb_now());
    ptp_step_at(longint'(planned - distances[k] - offset), delta_ns);
    gate_wait_cycle(planned + 4 * CancelRestartCycles + frame_wire_cycles(200, 3));
    step_cycle = tul_tb_gate_model_pkg::gm_last_step();
    port = gate_port_of(tag);
    if (step_cycle != planned - distances[k]) begin
      tb_error($sformatf("step range: step seen at cycle %0d, meant for %0d", step_cycle,
                         planned - distances[k]));
      continue;
    end

    // a cancelled start is retried 16 cycles later, and again while the retry is still in range
    expected = planned;
    while (expected > step_cycle && expected <= step_cycle + StepRangeCancelCycles)
      expected += CancelRestartCycles;
    tb_info($sformatf("step range: step %0d ns %0d cycles before the planned start %0d, first word at %0d",
                      delta_ns, distances[k], planned, port));
    if (port != expected)
      tb_error($sformatf("step range: step %0d cycles before the planned start %0d, first word at %0d, expected %0d",
                         distances[k], planned, port, expected));
    wait_cycles(200);
  end

  gate_release_all();
  finish_test();
endtask
