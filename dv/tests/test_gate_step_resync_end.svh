// A second step swept over the cycles around the end of the resync of a first one, with class 2
// frames waiting. The list is that of gate_time_step: class 2 open for the first 5 us of 10 us.
localparam longint ResyncEndFirstNs = -4000;   // from 7 us into the cycle back to 3 us
localparam longint ResyncEndSecondNs = -2000;
localparam longint ResyncEndStepAtNs = 7000;
localparam int     ResyncEndFrames = 3;
localparam int     ResyncEndFrameBytes = 200;
localparam int     ResyncEndBefore = 36;       // cycles swept before the calibrated end
localparam int     ResyncEndAfter = 4;

int unsigned resync_end_tags [ResyncEndFrames];

// Steps at `first_cycle` and, unless `gap` is 0, `gap` cycles later. Returns the cycle of the
// last step.
task automatic resync_end_steps(input longint base_ns, input int gap, output longint last_cycle);
  longint start;
  longint first_cycle;
  longint offset;

  start = gate_step_cycle_start(base_ns, gate_now_ps()) + GateStepCycleNs * 1000;
  gate_wait_until(start + 5500000);
  foreach (resync_end_tags[i]) resync_end_tags[i] = fabric_frame(2, ResyncEndFrameBytes, $urandom);
  first_cycle = gate_cycle_of(start + ResyncEndStepAtNs * 1000);
  gate_wait_cycle(first_cycle - 20);
  offset = longint'(u_monitors.cycle) - longint'(tb_now());
  ptp_step_at(longint'(first_cycle - offset), ResyncEndFirstNs);
  if (gap > 0) ptp_step_at(longint'(first_cycle + gap - offset), ResyncEndSecondNs);
  last_cycle = first_cycle + gap;
  gate_wait_cycle(last_cycle + 2);
  if (tul_tb_gate_model_pkg::gm_last_step() != last_cycle)
    tb_error($sformatf("step seen at cycle %0d, meant for %0d", tul_tb_gate_model_pkg::gm_last_step(),
                       last_cycle));
endtask

// The first frame still waiting at the last step leaves at most 1.5 us after it, because the
// window stays open well past that.
task automatic resync_end_check(input longint last_cycle, input string what, output longint first_port);
  longint due;
  longint port;
  due = last_cycle + GateStepResyncCycles + GateAccuracyCycles;
  gate_wait_cycle(due + 4);
  first_port = -1;
  foreach (resync_end_tags[i]) begin
    port = gate_port_of(resync_end_tags[i]);
    if (port >= 0 && port <= last_cycle) continue;
    first_port = port;
    if (port < 0 || port > due)
      tb_error($sformatf("%s: class 2 frame %0d left at cycle %0d, due by %0d (%0d cycles after the last step)",
                         what, i, port, due, due - last_cycle));
    break;
  end
endtask

task automatic test_gate_step_resync_end();
  longint base_ns;
  longint last_cycle;
  longint first_port;
  longint opening;
  longint calibrated;
  int     gap;
  int unsigned tag;
  bit     quick;
  string  what;

  quick = $test$plusargs("quick");
  tb_set_budget(quick ? 150000 : 500000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, GateStepCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 5000);
  gate_entry(1, 8'hFB, 5000);
  gate_change_at(base_ns, "list");
  gate_wait_until(base_ns * 1000 + 15000000);

  // CALIBRATION
  // The first step alone. Its resync ends some cycles before the first frame is released.
  resync_end_steps(base_ns, 0, last_cycle);
  resync_end_check(last_cycle, "first step alone", first_port);
  calibrated = first_port - last_cycle - TxLeadCycles;
  $display("MEASURED gate_step_resync_end: first class 2 frame %0d cycles after a lone step",
           first_port - last_cycle);
  if (first_port < 0) calibrated = GateStepResyncCycles;

  // SWEEP
  for (int k = -ResyncEndBefore; k <= ResyncEndAfter; k++) begin
    if (quick && k % 6 != 0) continue;
    gap = int'(calibrated) + k;
    if (gap < 1) continue;
    what = $sformatf("second step %0d cycles after the first", gap);
    resync_end_steps(base_ns, gap, last_cycle);
    resync_end_check(last_cycle, what, first_port);

    // NEXT OPENING
    opening = tul_tb_gate_model_pkg::gm_open_after(2,
        tul_tb_gate_model_pkg::gm_close_after(2, gate_now_ps()));
    gate_wait_until(opening - 2000000);
    tag = fabric_frame(2, ResyncEndFrameBytes, $urandom);
    gate_wait_until(opening + 1000000);
    gate_expect_opening(tag, opening, {what, ", next opening"});
  end

  gate_release_all();
  finish_test();
endtask
