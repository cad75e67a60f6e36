// Random lists, changes, cancels, replacements and time steps under random traffic on every class.
// Every list has one entry that opens all classes for longer than the largest frame needs at
// 1 Gb/s, with no hold in force while preemption is active. Preemption is turned on under the list
// of the phase before, whose holds can leave a preemptable class a released window too short for
// its frames, or none, so those heads are dropped until the change.
localparam int     RandomLongest    = 1500;
localparam int     RandomListDepth  = 1024;
localparam longint RandomAheadNs    = 90000;  // compile bound plus change margin, rounded up
localparam longint RandomQueueCycles = 4000;  // queued wire time the traffic stays below
localparam longint RandomLockNs     = 16800;
localparam longint RandomReadNs     = 60000;  // CHANGE_TIME read back, rounded up

// LIST BEING BUILT
int         random_length;
longint     random_cycle_ns;
longint     random_ext_ns;
logic [9:0] random_ctrl     [RandomListDepth];
longint     random_interval [RandomListDepth];

// OPERATIONAL LIST, AS WRITTEN
longint     random_oper_base_ns;
longint     random_oper_cycle_ns;
longint     random_oper_ext_ns;
bit         random_list_running;

longint     random_cycle_cap_ns;

// TRAFFIC
bit         random_traffic_on;
int         random_load_milli;

// WHAT WAS COVERED
int unsigned random_changes;
int unsigned random_past;
int unsigned random_aimed_extension;
int unsigned random_cancels;
int unsigned random_replaced;
int unsigned random_forward;
int unsigned random_backward;
int unsigned random_rate_changes;
int unsigned random_frames;
int unsigned random_runts;
int unsigned random_cut;
int unsigned random_cut_short;
int unsigned random_stretched;
int unsigned random_truncated;
int unsigned random_holds;
int unsigned random_change_errors;
int unsigned random_modes [5];

// WIDER STEPS, GATE_RANDOM_STEPS ONLY
bit          random_wide;
bit          random_preempt;
int unsigned random_pending_early;
int unsigned random_pending_locked;
int unsigned random_over_change;
int unsigned random_before_list;
int unsigned random_preempt_phases;
int unsigned random_preempt_steps;

// TRAFFIC AND TIME
task automatic random_tick();
  int length;
  if (random_traffic_on && $urandom_range(999) < random_load_milli && fabric_pending() < 400 &&
      queued_wire_cycles(mac_rate_now) < RandomQueueCycles) begin
    length = ($urandom_range(49) == 0) ? 59 : 60 + $urandom_range(RandomLongest - 60);
    void'(fabric_frame($urandom_range(ClassCount - 1), length, $urandom));
    if (length < 60) random_runts++;
    else random_frames++;
  end
  gate_tick();
endtask

task automatic random_wait_until(input longint instant);
  while (gate_now_ps() < instant) random_tick();
endtask

task automatic random_wait_cycles(input longint cycles);
  longint stop_cycle = u_monitors.cycle + cycles;
  while (u_monitors.cycle < stop_cycle) random_tick();
endtask

// Half the link rate on average, counted on frames of the mean length
function automatic int random_load(input int rate);
  return 500 / frame_wire_cycles((60 + RandomLongest) / 2, rate) + 1;
endfunction

// LIST GENERATION
function automatic longint random_entry_ns(input int length);
  int pick;
  if (length > 32) return 32 + $urandom_range(68);
  pick = $urandom_range(99);
  if (pick < 40) return 32 + $urandom_range(268);
  if (pick < 75) return 300 + $urandom_range(2700);
  return 3000 + $urandom_range(12000);
endfunction

task automatic random_make_list(input int length);
  longint wide_ns;
  longint wide_end;
  longint sum;
  longint last;
  int     wide;
  int     pick;

  // the wide entry is never the last one, so no cut of the cycle reaches it
  wide_ns = gate_need_ps(RandomLongest, 0) / 1000 + 1000 + $urandom_range(4000);
  wide = length == 1 ? 0 : $urandom_range(length - 2);
  random_length = length;
  sum = 0;
  wide_end = 0;
  for (int i = 0; i < length; i++) begin
    pick = $urandom_range(9);
    random_ctrl[i] = {pick < 6 ? 2'd0 : pick < 8 ? 2'd1 : 2'd2, 8'($urandom)};
    if (random_ctrl[i][9:8] != 2'd0) random_holds++;
    if (i == wide) begin
      random_ctrl[i][7:0] = 8'hFF;
      // With preemption active a preemptable frame needs a window with no hold in force
      if (random_preempt) random_ctrl[i][9:8] = 2'd2;
      random_interval[i] = wide_ns;
      wide_end = sum + wide_ns;
    end else begin
      random_interval[i] = random_entry_ns(length);
      if (length <= 32 && sum + random_interval[i] > random_cycle_cap_ns)
        random_interval[i] = 32 + $urandom_range(268);
    end
    sum += random_interval[i];
  end

  // cycle time: the last entry cut, stretched, or the list truncated after the wide entry
  last = random_interval[length - 1];
  pick = $urandom_range(9);
  if (length == 1) begin
    random_cycle_ns = wide_ns + $urandom_range(int'(wide_ns));
    if (random_cycle_ns > wide_ns) random_stretched++;
  end else if (pick < 6) begin
    if ($urandom_range(3) == 0 && last > 10) begin
      random_cycle_ns = sum - last + 1 + $urandom_range(9);
      random_cut_short++;
    end else random_cycle_ns = sum - $urandom_range(int'(last) - 1);
    random_cut++;
  end else if (pick < 8) begin
    random_cycle_ns = sum + 1 + $urandom_range(5000);
    random_stretched++;
  end else begin
    random_cycle_ns = wide_end + 1 + $urandom_range(int'(sum - wide_end) - 1);
    random_truncated++;
  end
  random_ext_ns = $urandom_range(1) == 0 ? 0 : 1 + $urandom_range(int'(random_cycle_ns / 2));
endtask

task automatic random_write_entries();
  for (int i = 0; i < random_length; i++) begin
    gate_entry(i, random_ctrl[i][7:0], random_interval[i], int'(random_ctrl[i][9:8]));
    if (i < 40) tb_note($sformatf("gate_random: entry %0d gates %02h operation %0d, %0d ns", i,
                                  random_ctrl[i][7:0], random_ctrl[i][9:8], random_interval[i]));
  end
endtask

// CHANGE FLOW
// CHANGE_TIME is polled whenever the bus is free until the gate model has seen it change, because
// the model grants the cut reading of a late extension only from that read on. It is read once
// more after the compile bound for the value.
task automatic random_read_change_time(output longint change_ns);
  logic [31:0] low;
  logic [31:0] high;
  longint bound;
  bound = gate_write_ps + tul_tb_gate_model_pkg::CompileBoundNs * 1000 + 10000;
  while (gate_now_ps() < bound) begin
    if (u_apb.idle() && !tul_tb_gate_model_pkg::gm_publish_seen()) begin
      apb_post(1'b0, GateRegChangeTimeLo, 32'h0, 4'h0, 1'b0);
      apb_post(1'b0, GateRegChangeTimeHi, 32'h0, 4'h0, 1'b0);
    end
    random_tick();
  end
  apb_wait_idle();
  apb_read(GateRegChangeTimeLo, low);
  apb_read(GateRegChangeTimeHi, high);
  change_ns = longint'({high, low});
endtask

task automatic random_config_change(output longint change_ns);
  apb_write(RegGateCtrl, 32'h3);
  gate_write_ps = gate_now_ps();
  random_read_change_time(change_ns);
endtask

// The first future base time that lies within the extension of a cycle of the running list
function automatic longint random_base_in_extension(input longint earliest_ns);
  longint boundary;
  boundary = random_oper_base_ns +
             ((earliest_ns - random_oper_base_ns) / random_oper_cycle_ns + 1) * random_oper_cycle_ns;
  return boundary + 1 + $urandom_range(int'(random_oper_ext_ns) - 1);
endfunction

// STATUS until the change has swapped and the copy-back has ended
task automatic random_wait_unlocked(input string what);
  logic [31:0] status;
  for (int k = 0; k < 4000; k++) begin
    apb_read(RegStatus, status);
    if (status[1:0] == 2'b00) return;
    random_wait_cycles(32);
  end
  tb_error($sformatf("%s: STATUS still shows the change pending or locked", what));
endtask

// TIME STEPS
// A backward step stays after the change time of the running list, because the list before it is
// gone from the block. Only gate_random_steps also lands before that change time. A direction of
// 1 or -1 forces a forward or a backward step.
task automatic random_step(input longint list_start_ns, input int direction);
  longint delta_ns;
  longint room_ns;
  longint reach_ns;
  int     pick;
  bit     behind;
  if (direction < 0 && gate_now_ns() < list_start_ns + 1100)
    random_wait_until((list_start_ns + 1100) * 1000);
  pick = $urandom_range(2);
  delta_ns = pick == 0 ? 9 + $urandom_range(91) : pick == 1 ? 100 + $urandom_range(4900) :
             5000 + $urandom_range(25000);
  room_ns = gate_now_ns() - list_start_ns - 1000;
  behind = 1'b0;
  if (random_wide && direction == 0) behind = $urandom_range(2) == 0;
  if (behind) begin
    // lands 1 ns to two cycles, at most 40 us, before the change time of the running list
    reach_ns = 2 * random_oper_cycle_ns;
    if (reach_ns > 40000) reach_ns = 40000;
    delta_ns = -(gate_now_ns() - list_start_ns + 1 + $urandom_range(int'(reach_ns)));
    random_before_list++;
    random_backward++;
  end else if (direction < 0 || (direction == 0 && $urandom_range(1) == 0 && room_ns > 9)) begin
    if (delta_ns > room_ns) delta_ns = room_ns;
    delta_ns = -delta_ns;
    random_backward++;
  end else random_forward++;
  if (random_preempt) random_preempt_steps++;
  ptp_step_at(tb_now() + 2, delta_ns);
  random_wait_cycles(4);
endtask

// One step while a change is pending and CHANGE_TIME is known, either before its swap begins or
// after, forward to before or past the change time, or backward by up to 30 us. A kind of 1 asks
// for a step before the swap where there is room for one, and 2 for a step after it began. With
// `past` set the step lands past the change time.
task automatic random_pending_step(input longint change_ns, input int kind, input bit past);
  longint swap_ns;
  longint now_ns;
  longint from_ns;
  longint delta_ns;
  int     pick;
  bit     locked;
  swap_ns = change_ns - RandomLockNs;
  now_ns  = gate_now_ns();
  if (now_ns + 3000 < swap_ns && kind != 2 && (kind == 1 || $urandom_range(1) == 0)) begin
    random_wait_until((now_ns + $urandom_range(int'(swap_ns - now_ns - 3000))) * 1000);
    locked = 1'b0;
  end else if (now_ns + 3000 < change_ns) begin
    from_ns = now_ns > swap_ns + 500 ? now_ns : swap_ns + 500;
    if (from_ns + 1000 >= change_ns) return;
    random_wait_until((from_ns + $urandom_range(int'(change_ns - 1000 - from_ns))) * 1000);
    locked = 1'b1;
  end else return;

  now_ns = gate_now_ns();
  pick = $urandom_range(3);
  if (past) pick = 3;
  if (pick == 0) begin
    delta_ns = -(9 + $urandom_range(29991));
    random_backward++;
  end else if (pick == 1 && change_ns - now_ns > 200) begin
    delta_ns = 9 + $urandom_range(int'(change_ns - now_ns - 100 < 30000 ? change_ns - now_ns - 100 : 30000));
    random_forward++;
  end else begin
    delta_ns = change_ns - now_ns + $urandom_range(5000);
    random_over_change++;
    random_forward++;
  end
  if (locked) random_pending_locked++;
  else random_pending_early++;
  if (random_preempt) random_preempt_steps++;
  tb_note($sformatf("gate_random: step of %0d ns at %0d ns, change at %0d ns, swap %s", delta_ns,
                    now_ns, change_ns, locked ? "begun" : "not begun"));
  ptp_step_at(tb_now() + 2, delta_ns);
  random_wait_cycles(4);
endtask

// CLASS MODES
task automatic random_modes_set(input logic [7:0] preemptable);
  int mode;
  int pick;
  for (int c = 0; c < ClassCount; c++) begin
    pick = $urandom_range(19);
    mode = pick < 4 ? 0 : pick < 8 ? 1 : pick < 15 ? 3 : 4;
    if (mode == 1 || mode == 4)
      apb_write(class_register(c, RegIdleSlope), 32'(20'd52429 + 20'($urandom_range(471859))));
    apb_write(class_register(c, RegClassMode), 32'(mode) | 32'(preemptable[c]) << 4);
    random_modes[mode]++;
    tb_note($sformatf("gate_random: class %0d mode %0d%s", c, mode, preemptable[c] ? ", preemptable" : ""));
  end
endtask

// What each class still holds after a drain timeout, and how its gate stands under the model
function automatic void random_report_stuck(input int phase);
  longint now;
  int     head;
  now = gate_now_ps();
  for (int c = 0; c < ClassCount; c++) begin
    if (queue_count[c] == 0) continue;
    head = queue_at(c, 0);
    tb_info($sformatf("phase %0d left: class %0d mode %0d, %0d frames, head %s (tlast %0d), gate %0d, next opening %0d ns, longest window %0d ns, released window %0d ns",
                      phase, c, class_mode[c], queue_count[c], frame_name(head), fr_tlast_cycle[head],
                      tul_tb_gate_model_pkg::gm_open(c, now),
                      tul_tb_gate_model_pkg::gm_open_after(c, now) / 1000,
                      tul_tb_gate_model_pkg::gm_longest_window(c, tul_tb_gate_model_pkg::SlotOper) / 1000,
                      tul_tb_gate_model_pkg::gm_released_window(c, tul_tb_gate_model_pkg::SlotOper) / 1000));
  end
endfunction

task automatic test_gate_random();
  int     phases;
  int     long_phase;
  int     rate;
  int     pick;
  int     action;
  longint base_ns;
  longint change_ns;
  longint change;
  longint deadline;
  longint start;
  longint steady_end;
  longint count;
  longint idle;
  int unsigned progress;
  logic [31:0] data;
  bit     future;
  bit     stepping;
  bit     replaced;
  bit     quick;
  bit     force_steps;
  int     force_action;
  int     force_pending;
  bit     force_past;
  logic [7:0] preemptable;

  if (!$value$plusargs("phases=%d", phases)) phases = 12;
  long_phase = phases / 2;
  random_cycle_cap_ns = 60000;

  // a shorter load for Icarus: no 1,024-entry list, cycles of 20 us at most, one steady cycle
  quick = $test$plusargs("quick");
  if (quick) begin
    long_phase = -1;
    random_cycle_cap_ns = 20000;
  end
  tb_set_budget(300000 + longint'(phases) * 400000);
  mac_ready_always();
  if (random_wide) mac_set_verified(1'b1);
  gate_start_clock();
  random_list_running = 1'b0;
  random_traffic_on = 1'b0;

  for (int phase = 0; phase < phases; phase++) begin
    // RATE AND MODES
    // set with the port empty, as the specification asks of a change into a gated mode
    rate = $urandom_range(3);
    mac_set_rate(rate);
    random_load_milli = random_load(rate);
    future = phase == 0 || $urandom_range(4) >= 2;
    stepping = !future || $urandom_range(1) == 0;

    // the last three phases make up a cancel, a replacement, a past base time and a step in
    // either direction that the seed has left out
    force_action = -1;
    force_steps = 1'b0;
    if (phases >= 8 && phase == phases - 3 && random_cancels == 0) force_action = 2;
    if (phases >= 8 && phase == phases - 2 && random_replaced == 0) force_action = 1;
    if (force_action >= 0) future = 1'b1;

    // gate_random_steps also makes up a pending step before or after the swap began
    force_pending = 0;
    force_past = 1'b0;
    if (random_wide && phases >= 8 && (phase == phases - 3 || phase == phases - 2)) begin
      if (random_pending_locked == 0) force_pending = 2;
      else if (random_pending_early == 0) force_pending = 1;
      force_past = random_over_change == 0;
      if (force_pending > 0 || force_past) future = 1'b1;
    end
    if (phases >= 8 && phase == phases - 1) begin
      if (random_past == 0) future = 1'b0;
      force_steps = random_forward == 0 || random_backward == 0;
      stepping = stepping || force_steps || !future;
    end
    preemptable = 8'h00;
    if (random_wide) begin
      stepping = 1'b1;
      random_preempt = $urandom_range(1) == 0;
      if (random_preempt) preemptable = 8'($urandom_range(254, 1));
    end
    random_modes_set(preemptable);
    if (random_preempt) begin
      apb_write(RegAddFragSize, 32'($urandom_range(3)));
      apb_write(RegCtrl, 32'd1);
      random_preempt_phases++;
    end
    random_traffic_on = 1'b1;

    // NEW LIST
    random_make_list(phase == long_phase ? RandomListDepth : 1 + $urandom_range(31));
    random_write_entries();
    action = $urandom_range(3);
    if (force_action >= 0) action = force_action;
    if (future) begin
      base_ns = gate_now_ns() + RandomAheadNs + $urandom_range(30000);

      // Room for a cancel or a replacement after CHANGE_TIME is read back. A second CONFIG_CHANGE
      // for the same base time also needs the compile bound and change margin after the read.
      if (action < 3) base_ns += 25000 + (random_list_running ? random_oper_cycle_ns + random_oper_ext_ns : 0);
      if (action < 2) base_ns += RandomReadNs;
      if (random_list_running && random_oper_ext_ns > 1 && $urandom_range(2) == 0) begin
        base_ns = random_base_in_extension(base_ns);
        random_aimed_extension++;
      end
    end else begin
      base_ns = gate_now_ns() - longint'(1 + $urandom_range(50)) * random_cycle_ns -
                $urandom_range(int'(random_cycle_ns));
      if ($urandom_range(4) == 0) base_ns -= 64'd10000000000;
      random_past++;
      if (random_list_running) random_change_errors++;
    end
    gate_list(random_length, random_cycle_ns, random_ext_ns, base_ns);
    random_config_change(change_ns);
    if (future) expect_equal($sformatf("phase %0d change time of a base time %0d ns ahead", phase,
                                       base_ns - gate_write_ps / 1000), change_ns, base_ns);

    // CANCEL OR REPLACE
    // Only well before the swap, and before the last cycle of the running list ahead of the
    // change, where an extension would lock the list earlier.
    replaced = 1'b0;
    deadline = change_ns - RandomLockNs - 2000;
    if (random_list_running && change_ns - random_oper_cycle_ns - random_oper_ext_ns - 2000 < deadline)
      deadline = change_ns - random_oper_cycle_ns - random_oper_ext_ns - 2000;
    pick = action;
    // a second CONFIG_CHANGE for the same base time needs the full compile bound ahead of it
    if (pick < 2 && base_ns - RandomAheadNs - 2000 < deadline) deadline = base_ns - RandomAheadNs - 2000;
    if (future && pick < 3 && gate_now_ns() + 1000 < deadline) begin
      random_wait_until((gate_now_ns() + $urandom_range(int'(deadline - gate_now_ns() - 1000))) * 1000);
      if (pick == 0) begin
        apb_write(RegAdminCycleExt, 32'(random_ext_ns));
        random_cancels++;
        expect_read(RegStatus, 32'(mac_rate_now) << 4 | 32'h80 | (32'(mac_verified_i) << 2) |
                               (32'(random_preempt && mac_verified_i) << 6),
                    $sformatf("phase %0d STATUS after a cancel", phase));
        random_wait_cycles($urandom_range(300));
      end else if (pick == 1) begin
        random_replaced++;
      end else begin
        base_ns = gate_now_ns() + RandomAheadNs + $urandom_range(30000);
        apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
        apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
        random_cancels++;
      end
      random_config_change(change_ns);
      expect_equal($sformatf("phase %0d change time after a cancel or replacement", phase), change_ns, base_ns);
      replaced = 1'b1;
    end
    change = change_ns * 1000;
    random_changes++;
    if (random_wide && future) random_pending_step(change_ns, force_pending, force_past);

    // SWAP AND COPY-BACK
    random_wait_until(change);
    random_wait_unlocked($sformatf("phase %0d", phase));
    random_list_running = 1'b1;
    random_oper_base_ns = base_ns;
    random_oper_cycle_ns = random_cycle_ns;
    random_oper_ext_ns = random_ext_ns;
    expect_read(GateRegOperListLen, 32'(random_length), $sformatf("phase %0d OPER_LIST_LEN", phase));
    expect_read(GateRegOperCycleTime, 32'(random_cycle_ns), $sformatf("phase %0d OPER_CYCLE_TIME", phase));
    expect_read(GateRegOperCycleExt, 32'(random_ext_ns), $sformatf("phase %0d OPER_CYCLE_EXT", phase));
    pick = $urandom_range(random_length - 1);
    expect_read(OperWindowBase + 16'(8 * pick), 32'(random_ctrl[pick]),
                $sformatf("phase %0d OPER_ENTRY_CTRL %0d", phase, pick));
    expect_read(OperWindowBase + 16'(8 * pick + 4), 32'(random_interval[pick]),
                $sformatf("phase %0d OPER_ENTRY_INTERVAL %0d", phase, pick));

    // STEADY RUN WITH STEPS AND A RATE CHANGE
    start = gate_now_ps();
    steady_end = start + longint'(1 + (quick ? 0 : $urandom_range(2))) * random_cycle_ns * 1000;
    if (steady_end > start + 150000000) steady_end = start + 150000000;
    count = stepping ? 1 + $urandom_range(1) : 0;
    if (force_steps) count = 2;
    for (int k = 0; k < count; k++) begin
      random_wait_cycles($urandom_range(int'((steady_end - start) / ClockPs / (count + 1))));
      random_step(change_ns, force_steps ? (k == 0 ? 1 : -1) : 0);
    end
    if ($urandom_range(3) == 0) begin
      random_wait_cycles(500 + $urandom_range(2000));
      rate = $urandom_range(3);
      if (2'(rate) != mac_rate_now) random_rate_changes++;
      mac_set_rate(rate);
      random_load_milli = random_load(rate);
    end
    random_wait_cycles((steady_end - start) / ClockPs / 2);

    // DRAIN
    // A gated class with CBS at a low idle slope and 1 Gb/s can need several drain timeouts for
    // what it holds, so the drain goes on for as long as frames still leave.
    random_traffic_on = 1'b0;
    progress = sent_total();
    idle = 0;
    while (!drained() && idle < DrainTimeoutCycles) begin
      gate_tick();
      idle++;
      if (sent_total() != progress) begin
        progress = sent_total();
        idle = 0;
      end
    end
    if (drained()) begin
      wait_drain(DrainTimeoutCycles);
    end else begin
      random_report_stuck(phase);
      tb_error($sformatf("phase %0d: no frame left in the last %0d cycles of the drain, %0d frames left",
                         phase, DrainTimeoutCycles, queued_total()));
    end
    if (random_preempt) begin
      apb_write(RegCtrl, 32'd0);
      random_preempt = 1'b0;
    end
    tb_info($sformatf("phase %0d: rate %0d, %0d entries, cycle %0d ns, extension %0d ns, base %s, %s, change at %0d ns",
                      phase, rate, random_length, random_cycle_ns, random_ext_ns,
                      future ? "ahead" : "past", replaced ? "cancelled or replaced once" : "taken as written",
                      change_ns));
  end

  // RESULTS
  // heads dropped only where the model found no window, and a change counts as an error only for a
  // past base time under a running list
  for (int c = 0; c < ClassCount; c++)
    expect_read(class_register(c, RegDropNowindow), nowindow_drops[c],
                $sformatf("DROP_NOWINDOW of class %0d", c));
  expect_read(RegChangeErrors, 32'(random_change_errors), "CHANGE_ERRORS");
  $display("MEASURED gate_random: %0d phases, %0d entries run, %0d changes (%0d with a past base time, %0d aimed into an extension), %0d cancels, %0d replacements",
           phases, tul_tb_gate_model_pkg::entries_run, random_changes, random_past,
           random_aimed_extension, random_cancels, random_replaced);
  $display("MEASURED gate_random: lists with the last entry cut %0d (to 10 ns or less %0d), stretched %0d, truncated %0d, %0d hold or release entries",
           random_cut, random_cut_short, random_stretched, random_truncated, random_holds);
  $display("MEASURED gate_random: %0d forward and %0d backward steps, %0d rate changes under traffic, %0d frames and %0d runts offered, %0d frames sent",
           random_forward, random_backward, random_rate_changes, random_frames, random_runts,
           sent_total());
  $display("MEASURED gate_random: modes strict %0d, CBS %0d, gated %0d, gated with CBS %0d",
           random_modes[0], random_modes[1], random_modes[3], random_modes[4]);
  if (random_wide) begin
    $display("MEASURED gate_random_steps: %0d steps while a change was pending before its swap and %0d after it began, %0d past the change time, %0d backward to before the change time of the running list",
             random_pending_early, random_pending_locked, random_over_change, random_before_list);
    $display("MEASURED gate_random_steps: %0d phases with preemption active, %0d steps in them, %0d cuts",
             random_preempt_phases, random_preempt_steps, u_mac.cut_count);
    if (phases >= 8 && (random_pending_early == 0 || random_pending_locked == 0 ||
                        random_over_change == 0 ||
                        random_before_list == 0 || random_preempt_steps == 0))
      tb_error("gate_random_steps: the seed left out a kind of step");
  end
  if (random_changes != phases) tb_error("gate_random: a phase ended without its change");
  if (tul_tb_gate_model_pkg::fragments_checked == 0) tb_error("gate_random: no fragment was checked against the list");
  if (phases >= 8 && (random_forward == 0 || random_backward == 0 || random_cancels == 0 ||
                      random_replaced == 0 || random_past == 0))
    tb_error("gate_random: the seed left out a step direction, a cancel, a replacement or a past base time");

  mac_set_rate(3);
  gate_release_all();
  finish_test();
endtask
