// A change whose CHANGE_TIME is published in the last few cycles of the cycle it extends. Class 2
// is open for 8 us in entry 1 and for the last 400 ns, and class 4 only in entry 0, so a 1,000-byte
// class 2 frame (810 ns at 10 Gb/s) that waits for the last entry fits there only on the extension,
// and a class 4 frame waits through it for entry 0 of the new list at the change time.
localparam longint LateArmCycleNs   = 20000;
localparam longint LateArmExtNs     = 60000;
localparam longint LateArmFirstNs   = 2000;   // entry 0, class 4
localparam longint LateArmWindowNs  = 8000;   // entry 1, class 2
localparam longint LateArmLastNs    = 400;    // last entry, class 2
localparam longint LateArmStretchNs = 50000;  // change time after the nominal end
localparam longint LateArmQueueNs   = 9500;   // frames stored this long before the nominal end
localparam int     LateArmBytes     = 1000;
localparam int     LateArmFinalCycles = 30;   // CHANGE_TIME published to a time left that counts on it

task automatic late_arm_program(input longint base_ns);
  gate_list(4, LateArmCycleNs, LateArmExtNs, base_ns);
  gate_entry(0, 8'h10, LateArmFirstNs);
  gate_entry(1, 8'h04, LateArmWindowNs);
  gate_entry(2, 8'h00, LateArmCycleNs - LateArmFirstNs - LateArmWindowNs - LateArmLastNs);
  gate_entry(3, 8'h04, LateArmLastNs);
endtask

// CONFIG_CHANGE in `write_cycle`, then CHANGE_TIME polled back to back until its low word leaves
// `previous_ns`, the change time published last. The new value was published after cycle `stale`
// and by cycle `seen`.
task automatic late_arm_change(input longint previous_ns, input longint write_cycle, output longint stale,
                               output longint seen);
  logic [31:0] low;
  gate_write_at(write_cycle, RegGateCtrl, 32'h3, 1'b0);
  gate_write_ps = tul_tb_gate_model_pkg::gm_time_at(write_cycle);
  stale = u_monitors.cycle;
  seen = -1;
  for (int k = 0; k < 4000; k++) begin
    apb_read(GateRegChangeTimeLo, low);
    if (low !== 32'(previous_ns)) begin
      seen = u_monitors.last_apb_cycle;
      return;
    end
    stale = u_monitors.last_apb_cycle;
  end
  tb_error("gate_late_arm: CHANGE_TIME never changed after CONFIG_CHANGE");
endtask

// First nominal cycle end of the running list at least `room_ns` ahead
function automatic longint late_arm_nominal_end(input longint running_ns, input longint room_ns);
  return running_ns + ((gate_now_ns() + room_ns - running_ns) / LateArmCycleNs + 1) * LateArmCycleNs;
endfunction

task automatic test_gate_late_arm();
  int     offset_first;
  int     offset_last;
  longint running_ns;
  longint published_ns;
  longint nominal_ns;
  longint change_ns;
  longint read_ns;
  longint write_cycle;
  longint edge_cycle;
  longint stale;
  longint seen;
  longint first_publish;
  longint last_publish;
  longint latency_low;
  longint latency_high;
  longint port;
  int     covered[4];
  bit     judged;
  bit     stretched;
  int unsigned tag_last;
  int unsigned tag_next;
  string  what;

  if (!$value$plusargs("offset_first=%d", offset_first)) offset_first = 5;
  if (!$value$plusargs("offset_last=%d", offset_last)) offset_last = -2;
  tb_set_budget(150000 + (offset_first - offset_last + 1) * 40000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  gate_set_mode(4, GateModeGated);

  running_ns = gate_round_us(gate_now_ns() + 100000);
  late_arm_program(running_ns);
  gate_change_at(running_ns, "running list");
  published_ns = running_ns;
  gate_wait_until((running_ns + 1000) * 1000);
  gate_wait_unlocked("running list");

  // PUBLICATION LATENCY
  // Two changes far ahead, polled from either cycle parity and then cancelled, give the cycles
  // from the CONFIG_CHANGE access phase to CHANGE_TIME.
  latency_low = 0;
  latency_high = 1000000;
  // The second change is aimed one cycle later, because a change time equal to the one published
  // last would never show in CHANGE_TIME.
  for (int parity = 0; parity < 2; parity++) begin
    nominal_ns = late_arm_nominal_end(running_ns, 200000 + parity * LateArmCycleNs);
    late_arm_program(nominal_ns + LateArmStretchNs);
    write_cycle = u_monitors.cycle + 16 + parity;
    late_arm_change(published_ns, write_cycle, stale, seen);
    published_ns = nominal_ns + LateArmStretchNs;
    if (stale - write_cycle + 1 > latency_low) latency_low = stale - write_cycle + 1;
    if (seen - write_cycle < latency_high) latency_high = seen - write_cycle;
    apb_write(RegAdminCycleExt, 32'(LateArmExtNs));
    expect_read(GateRegOperBaseNsec, 32'(running_ns % 64'd1000000000), "calibration: OPER_BASE_NSEC after the cancel");
  end
  $display("MEASURED gate_late_arm: CHANGE_TIME published %0d to %0d cycles after the CONFIG_CHANGE access phase",
           latency_low, latency_high);
  if (latency_low > latency_high) tb_error("gate_late_arm: the publication latency differs between the two calibration changes");

  // CHANGES ARMED AROUND THE NOMINAL END
  foreach (covered[k]) covered[k] = 0;
  for (int offset = offset_first; offset >= offset_last; offset--) begin
    what = $sformatf("change aimed %0d cycles before the nominal end", offset);
    nominal_ns = late_arm_nominal_end(running_ns, 40000);
    // the executor's instant runs two cycles ahead of the sample instant
    edge_cycle = gate_sample_cycle(nominal_ns) - 2;
    change_ns = nominal_ns + LateArmStretchNs;
    late_arm_program(change_ns);

    // both frames stored in the closed entry before the last
    gate_wait_until((nominal_ns - LateArmQueueNs) * 1000);
    tag_last = fabric_frame(2, LateArmBytes, $urandom);
    tag_next = fabric_frame(4, 300, $urandom);

    write_cycle = edge_cycle - offset - latency_low;
    late_arm_change(published_ns, write_cycle, stale, seen);
    published_ns = change_ns;

    // Publication cycle, from the polls and from the latency of the calibration
    first_publish = (write_cycle + latency_low > stale + 1) ? write_cycle + latency_low : stale + 1;
    last_publish = (write_cycle + latency_high < seen) ? write_cycle + latency_high : seen;
    $display("MEASURED gate_late_arm: %s, CHANGE_TIME published %0d to %0d cycles before the executor reaches it",
             what, edge_cycle - last_publish, edge_cycle - first_publish);
    for (int k = 0; k < 4; k++)
      if (edge_cycle - last_publish <= k && k <= edge_cycle - first_publish) covered[k]++;

    // The cycle is extended when the change is published at least one cycle before the executor
    // reaches the nominal end, and ends there when it is published later.
    stretched = last_publish <= edge_cycle - 1;
    judged = stretched || first_publish >= edge_cycle;
    if (!judged)
      $display("MEASURED gate_late_arm: %s, publication cycle not known closely enough, not judged", what);
    else if (!stretched)
      $display("MEASURED gate_late_arm: %s, published too late to extend the cycle", what);

    // The class 2 frame fits only once the extension is final. That is at most 30 cycles after
    // CHANGE_TIME is published, because the lock is overdue by then.
    gate_wait_until((nominal_ns + 4000) * 1000);
    port = gate_port_of(tag_last);
    if (judged && !stretched) begin
      gate_expect_opening(tag_next, nominal_ns * 1000, {what, ": class 4 frame at entry 0 of the cycle after the nominal end"});
      gate_expect_opening(tag_last, (nominal_ns + LateArmFirstNs) * 1000, {what, ": class 2 frame at entry 1 of the cycle after the nominal end"});
    end else if (judged) begin
      if (port < 0 || port >= gate_cycle_of(change_ns * 1000))
        tb_error($sformatf("%s: the class 2 frame did not start in the extended last entry (cycle %0d)", what, port));
      else if (port <= stale + TxLeadCycles)
        tb_error($sformatf("%s: the class 2 frame started at cycle %0d, before the change was published (after %0d)",
                           what, port, stale));
      else if (port > seen + LateArmFinalCycles + TxLeadCycles)
        tb_error($sformatf("%s: the class 2 frame started at cycle %0d, %0d cycles after CHANGE_TIME was read back (at most %0d)",
                           what, port, port - seen, LateArmFinalCycles + TxLeadCycles));
      else
        $display("MEASURED gate_late_arm: %s, class 2 frame %0d cycles after CHANGE_TIME was read back, %0d cycles after the nominal end",
                 what, port - seen, port - gate_cycle_of(nominal_ns * 1000));
    end

    // new list from the change time
    gate_read_change_time(read_ns);
    expect_equal({what, ": change time"}, read_ns, change_ns);
    gate_wait_until((change_ns + 3000) * 1000);
    if (judged && stretched) gate_expect_opening(tag_next, change_ns * 1000, {what, ": class 4 frame at entry 0 of the new list"});
    gate_wait_unlocked(what);
    expect_read(GateRegOperBaseNsec, 32'(change_ns % 64'd1000000000), {what, ": OPER_BASE_NSEC after the change"});
    running_ns = change_ns;
  end

  for (int k = 0; k < 4; k++)
    if (offset_first >= 3 && offset_last <= 0 && covered[k] == 0)
      tb_error($sformatf("gate_late_arm: no change was published %0d cycles before the nominal end", k));

  gate_release_all();
  finish_test();
endtask
