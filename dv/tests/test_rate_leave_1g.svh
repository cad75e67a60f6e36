// LEAVING 1 GB/S AFTER A FEW CYCLES
// The rate input may change in any cycle. From 10 Gb/s it goes to 1 Gb/s and leaves again for
// 2.5, 5 or 10 Gb/s 1 to 8 cycles later, while CBS classes 6 and 5 and strict class 0 are
// backlogged. The 24 cases run without preemption and again with class 0 preemptable. After that
// the block starts from reset at 1 Gb/s and the rate moves 1 to 8 cycles after rst_ni rises. The
// scoreboard, the credit, gate and preemption monitors and the block's own assertions judge every
// case. The credit monitor compares the credit reads made just after each change where its model
// is exact, and class 6 is measured at the final rate.
localparam int LeaveRateWindow = 10;  // CBS frames in the closing bandwidth window

// Cycles at 1 Gb/s among the last 16 that the monitor saw
function automatic int cycles_at_1g();
  int count = 0;
  for (int k = 0; k < 16; k++) if (u_monitors.rate_history[k] == 2'd0) count++;
  return count;
endfunction

task automatic leave_1g(input int held, input int target, input string what);
  real bits;
  feed_cycles(16 + $urandom_range(0, 300));
  if (int'(mac_link_rate_i) != 3) tb_error($sformatf("%s: not at 10 Gb/s before the case", what));
  mac_set_rate(0);
  feed_cycles(held);
  mac_set_rate(target);
  feed_cycles(4);
  expect_equal({what, ": cycles seen at 1 Gb/s"}, cycles_at_1g(), held);
  read_credit(6, bits);
  read_credit(5, bits);
  feed_cycles(400);
  if (target != 3) begin
    mac_set_rate(3);
    feed_cycles(200);
  end
endtask

task automatic leave_1g_sweep(input string what);
  for (int held = 1; held <= 8; held++)
    for (int target = 1; target <= 3; target++)
      leave_1g(held, target, $sformatf("%s, %0d cycles at 1 Gb/s then rate %0d", what, held, target));
endtask

task automatic cbs_setup();
  set_idle_slope(6, 0.3);
  set_idle_slope(5, 0.2);
  write_class_mode(6, 1);
  write_class_mode(5, 1);
endtask

task automatic test_rate_leave_1g();
  int unsigned bound_before;
  int unsigned start_before;
  int unsigned sent_before;
  int target;
  int frames [3];
  tb_set_budget(3000000);
  mac_ready_always();
  mac_set_rate(3);
  bound_before = u_cbs.bound_checks;
  start_before = u_cbs.start_checks;
  cbs_setup();
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{6, 5, 0};
  feed_until_sent(6, 2);

  // UNDER TRAFFIC
  sent_before = sent_total();
  leave_1g_sweep("strict class 0");
  feed_stop();
  wait_drain(DrainTimeoutCycles);
  set_mode_preemptable(0, 0, 1'b1);
  preemption_on(0);
  feed_classes = '{6, 5, 0};
  feed_until_sent(6, 2);
  leave_1g_sweep("preemptable class 0");
  feed_stop();
  wait_drain(DrainTimeoutCycles);
  expect_monitor_active(bound_before, start_before, "rate_leave_1g under traffic");
  if (sent_total() - sent_before < 100)
    tb_error($sformatf("only %0d frames sent through the rate cases", sent_total() - sent_before));

  // FROM RESET AT 1 GB/S
  // The monitor counts the first clock edge with rst_ni high as release cycle 1. The new rate is
  // first sampled in release cycle held + 1, so it moves 1 to 8 cycles after that edge.
  for (int held = 1; held <= 8; held++) begin
    target = 1 + (held + 1) % 3;
    mac_set_rate(0);
    wait_cycles(20);
    reset_assert();
    wait_cycles(4);
    reset_release();
    while (u_monitors.released_cycles < held) begin
      @(posedge clk_i);
      #1;
    end
    mac_set_rate(target);
    while (int'(mac_link_rate_i) != target) begin
      @(posedge clk_i);
      #1;
    end
    expect_equal($sformatf("reset case %0d, release cycle that first saw rate %0d", held, target),
                 u_monitors.released_cycles, held + 1);
    wait_ready();
    cbs_setup();
    foreach (frames[i]) frames[i] = fabric_frame(i == 0 ? 6 : i == 1 ? 5 : 0, 60 + 300 * i, $urandom);
    wait_drain(DrainTimeoutCycles);
    foreach (frames[i])
      expect_equal($sformatf("reset case %0d, frame %0d fate", held, i), model_fate(frames[i]), FateLeft);
  end

  // BANDWIDTH AT THE FINAL RATE
  feed_classes = '{6};
  rate_phase(6, 0.3, target, window_frames() < LeaveRateWindow ? window_frames() : LeaveRateWindow,
             "rate_leave_1g");
  feed_stop();
  write_class_mode(6, 0);
  write_class_mode(5, 0);
  mac_set_rate(3);
  finish_test();
endtask
