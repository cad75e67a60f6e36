// Steps of 38,414 ns forward and back that reach the block at each point of the change time
// calculation, for a one-entry list whose base time lies 10 to 60 cycle times in the past.
localparam longint CalcCycleNs = 3472;
localparam longint CalcStepNs = 38414;
localparam longint CalcMarginPs = tul_tb_gate_model_pkg::ChangeMarginNs * 1000;
localparam longint CalcReachCycles = 11;  // 1588 ports to the change flow
localparam longint CalcSampleLeadPs = 27 * ClockPs;  // sample instant after the ports
localparam longint CalcFirstOffset = -12;

// CONFIG_CHANGE completes in `write_cycle`, then CHANGE_TIME_LO is read back to back until it no
// longer shows `last_ns`. The cycle of that read is returned with the change time.
task automatic calc_request(input longint write_cycle, input longint last_ns,
                            output longint change_ns, output longint seen_cycle);
  logic [31:0] low;
  logic [31:0] high;
  int reads;

  gate_write_at(write_cycle, RegGateCtrl, 32'h3, 1'b0);
  gate_write_ps = tul_tb_gate_model_pkg::pending_write_ps;
  for (reads = 0; reads < 20000; reads++) begin
    apb_read(GateRegChangeTimeLo, low);
    if (low != last_ns[31:0]) break;
  end
  seen_cycle = u_monitors.last_apb_cycle;
  if (reads == 20000) tb_error("CHANGE_TIME never changed after CONFIG_CHANGE");
  apb_read(GateRegChangeTimeHi, high);
  change_ns = longint'({high, low});
endtask

// One change with a step of `delta_ns` at the ports `offset` cycles after CONFIG_CHANGE. A step
// with no delta is left out.
task automatic calc_case(input longint offset, input longint delta_ns, input int cycles_past,
                         inout longint last_ns, output longint seen_offset);
  longint base_ns;
  longint write_cycle;
  longint step_cycle;
  longint change_ns;
  longint seen_cycle;
  longint reach_cycle;
  longint after_ps;
  longint sample_ps;
  longint read_ns;
  string what;

  what = $sformatf("step of %0d ns %0d cycles after CONFIG_CHANGE", delta_ns, offset);
  base_ns = gate_now_ns() - cycles_past * CalcCycleNs - 123;
  gate_list(1, CalcCycleNs, 0, base_ns);
  gate_entry(0, 8'hF5, CalcCycleNs);
  apb_wait_idle();

  // request and step
  write_cycle = u_monitors.cycle + 32;
  step_cycle = write_cycle + offset;
  if (delta_ns != 0)
    ptp_step_at(longint'(step_cycle - (longint'(u_monitors.cycle) - longint'(tb_now()))), delta_ns);
  calc_request(write_cycle, last_ns, change_ns, seen_cycle);
  seen_offset = seen_cycle - write_cycle;
  if (delta_ns != 0) begin
    gate_wait_cycle(step_cycle + 16);
    if (tul_tb_gate_model_pkg::gm_last_step() != step_cycle)
      tb_error($sformatf("%s: step seen at cycle %0d, meant for %0d", what,
                         tul_tb_gate_model_pkg::gm_last_step(), step_cycle));
  end

  // CHANGE TIME RULES
  // A read two cycles or more after the step reached the change flow must show a change time on
  // the time after the step. A read before the step reached it shows one on the time before. In
  // between, either is allowed and only the cycle grid is checked.
  reach_cycle = step_cycle + CalcReachCycles;
  if (change_ns < base_ns || (change_ns - base_ns) % CalcCycleNs != 0)
    tb_error($sformatf("%s: change time %0d ns is not the base time %0d ns plus whole cycles", what,
                       change_ns, base_ns));
  if (delta_ns == 0 || seen_cycle >= reach_cycle + 2) begin
    after_ps = tul_tb_gate_model_pkg::gm_time_at(delta_ns == 0 ? write_cycle : step_cycle)
             + CalcSampleLeadPs;
    sample_ps = tul_tb_gate_model_pkg::gm_time_at(seen_cycle) + CalcSampleLeadPs;
  end else if (seen_cycle < reach_cycle) begin
    after_ps = tul_tb_gate_model_pkg::gm_time_at(write_cycle) + CalcSampleLeadPs;
    sample_ps = tul_tb_gate_model_pkg::gm_time_at(seen_cycle < step_cycle ? seen_cycle : step_cycle - 1)
              + CalcSampleLeadPs;
  end else begin
    after_ps = -1;
    sample_ps = -1;
  end
  if (after_ps >= 0 && change_ns * 1000 < after_ps + CalcMarginPs)
    tb_error($sformatf("%s: change time %0d ns is %0d ns after the sample instant %0d ns, less than the margin",
                       what, change_ns, change_ns - after_ps / 1000, after_ps / 1000));
  if (sample_ps >= 0 && change_ns > base_ns
      && (change_ns - CalcCycleNs) * 1000 >= sample_ps + CalcMarginPs + 4 * ClockPs)
    tb_error($sformatf("%s: change time %0d ns is a cycle later than the margin after the read at %0d ns needs",
                       what, change_ns, sample_ps / 1000));
  $display("MEASURED gate_step_in_calculation: %s, read %0d cycles after it, %0d ns ahead of that read",
           what, seen_cycle - step_cycle, change_ns - tul_tb_gate_model_pkg::gm_time_at(seen_cycle) / 1000);

  // The model takes the change time only after the compile bound.
  gate_read_change_time(read_ns);
  expect_equal({what, ": CHANGE_TIME read again"}, read_ns, change_ns);
  gate_wait_unlocked(what);
  last_ns = change_ns;
endtask

task automatic test_gate_step_in_calculation();
  longint base_ns;
  longint last_ns;
  longint seen_offset;
  longint last_offset;
  longint stride;
  bit quick;

  quick = $test$plusargs("quick");
  tb_set_budget(quick ? 600000 : 4000000);
  mac_ready_always();
  gate_start_clock();
  for (int c = 0; c < 4; c++) gate_set_mode(c, GateModeGated);

  // RUNNING LIST
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, 10000, 0, base_ns);
  gate_entry(0, 8'hFC, 5000);
  gate_entry(1, 8'hF3, 5000);
  gate_change_at(base_ns, "running list");
  gate_wait_unlocked("running list");
  last_ns = base_ns;

  // CALIBRATION
  // Without a step the read that shows the new change time marks the end of the calculation.
  calc_case(0, 0, 10, last_ns, seen_offset);
  last_offset = seen_offset + 2;

  // STEPS
  // From before CONFIG_CHANGE to past the end of the calculation, alternately forward and back
  stride = quick ? (last_offset - CalcFirstOffset) / 3 : 3;
  for (longint offset = CalcFirstOffset; offset <= last_offset; offset += stride) begin
    calc_case(offset, CalcStepNs, 10 + int'((offset - CalcFirstOffset) % 51), last_ns, seen_offset);
    calc_case(offset, -CalcStepNs, 60 - int'((offset - CalcFirstOffset) % 51), last_ns, seen_offset);
  end

  gate_release_all();
  finish_test();
endtask
