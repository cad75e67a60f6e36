// Steps of exactly one cycle time in the last cycles before a planned start. The gate state at the
// stepped time equals the old one, so only the step itself can move the frame.
localparam longint StepLeadCycleNs = 10000;
localparam int     StepLeadLastCycles = 6;

task automatic test_gate_step_lead();
  longint base_ns;
  longint start;
  longint planned;
  longint step_cycle;
  longint port;
  longint window_end;
  longint offset;
  longint delta_ns;
  int unsigned tag;
  int cancelled;

  tb_set_budget(400000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, StepLeadCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 5000);
  gate_entry(1, 8'hFB, 5000);
  gate_change_at(base_ns, "list");
  gate_wait_until(base_ns * 1000 + 15000000);

  // ONE CASE PER DISTANCE AND DIRECTION
  // A forward step and a backward step alternate, so the time of day does not drift.
  cancelled = 0;
  for (int distance = 0; distance <= StepLeadLastCycles; distance++) begin
    for (int direction = 0; direction < 2; direction++) begin
      delta_ns = direction == 0 ? StepLeadCycleNs : -StepLeadCycleNs;
      start = gate_step_cycle_start(base_ns, gate_now_ps()) + 2 * StepLeadCycleNs * 1000;
      gate_wait_until(start - 3000000);
      tag = fabric_frame(2, 200, $urandom);
      planned = gate_cycle_of(start);
      gate_wait_cycle(planned - 20);
      offset = longint'(u_monitors.cycle) - longint'(tb_now());
      ptp_step_at(longint'(planned - distance - offset), delta_ns);
      gate_wait_cycle(planned + 2);
      step_cycle = tul_tb_gate_model_pkg::gm_last_step();
      if (step_cycle != planned - distance) begin
        tb_error($sformatf("step lead: step seen at cycle %0d, meant for %0d", step_cycle,
                           planned - distance));
        continue;
      end

      // the class 2 window of the stepped time that contains the planned start
      window_end = start + delta_ns * 1000 + 5000000;
      gate_wait_until(window_end);
      port = gate_port_of(tag);
      tb_info($sformatf("step lead: step %0d ns %0d cycles before the planned start %0d, first word at %0d",
                        delta_ns, distance, planned, port));
      if (distance == 0) begin
        if (port != planned)
          tb_error($sformatf("step lead: a step %0d ns in the planned start cycle moved the frame from %0d to %0d",
                             delta_ns, planned, port));
      end else if (port == planned) begin
        tb_error($sformatf("step lead: a step %0d ns %0d cycles before the planned start did not cancel it",
                           delta_ns, distance));
      end else if (port < planned || port >= gate_cycle_of(window_end)) begin
        tb_error($sformatf("step lead: cancelled frame left at cycle %0d, outside its window from %0d to %0d",
                           port, planned, gate_cycle_of(window_end)));
      end else begin
        cancelled++;
      end
    end
  end
  expect_equal("planned starts cancelled by a step", cancelled, 2 * StepLeadLastCycles);

  gate_release_all();
  finish_test();
endtask
