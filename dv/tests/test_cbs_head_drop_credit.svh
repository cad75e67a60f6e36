// HEAD DROP WITH A FRAME BEHIND
// At 5 Gb/s class 5 is gated with CBS at 0.2 of the port rate, and class 7 is strict and kept
// backlogged with 1,500-byte frames, so class 5 earns credit while a 1,500-byte and a 100-byte
// frame wait. List A keeps every gate open. List C opens class 5 for 1,000 ns in every 10,000 ns,
// which no 1,500-byte frame fits at 5 Gb/s (2,438 ns), so that frame is dropped at the head after
// the change. The 100-byte frame behind it keeps the class queued, and the credit gains the
// increment in every cycle from a read before the drop to one after it, while the gate is still
// open. A third read in the closed part of the cycle shows the credit kept there.
localparam int     DropClass = 5;
localparam int     DropStrictClass = 7;
localparam real    DropSlope = 0.2;
localparam longint DropCycleNs = 10000;
localparam longint DropOpenNs = 1000;
localparam longint DropReadLead = 150;  // cycles between each read and the drop sample

// Keeps class 7 three frames deep until the time of day reaches `instant` (ps)
task automatic feed_strict_until(input longint instant);
  while (gate_now_ps() < instant) begin
    if (queue_count[DropStrictClass] < 3 && fabric_pending() == 0)
      void'(fabric_frame(DropStrictClass, 1500, $urandom));
    gate_tick();
  end
endtask

task automatic test_cbs_head_drop_credit();
  longint      base_ns;
  longint      change_ns;
  longint      close_cycle;
  longint      drop_cycle;
  longint      earlier;
  longint      earlier_cycle;
  longint      later;
  longint      later_cycle;
  longint      closed;
  longint      closed_cycle;
  longint      increment;
  logic [31:0] drops;
  int unsigned long_tag;
  int unsigned short_tag;
  tb_set_budget(600000);
  mac_ready_always();
  mac_set_rate(2);
  increment = rule_increment(slope_q20(DropSlope), 2);
  gate_start_clock();
  set_idle_slope(DropClass, DropSlope);
  write_class_mode(DropClass, 4);

  // LIST A
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(1, DropCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, DropCycleNs);
  gate_change_at(base_ns, "list A");
  gate_wait_until(base_ns * 1000 + DropCycleNs * 1000);

  // FRAMES
  feed_strict_until(gate_now_ps() + 10000000);
  long_tag  = fabric_frame(DropClass, 1500, $urandom);
  short_tag = fabric_frame(DropClass, 100, $urandom);

  // LIST C, class 7 fed while the change time is settled
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, DropCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, DropOpenNs);
  gate_entry(1, 8'hDF, DropCycleNs - DropOpenNs);
  apb_write(RegGateCtrl, 32'h3);
  gate_write_ps = gate_now_ps();
  feed_strict_until(gate_write_ps + tul_tb_gate_model_pkg::CompileBoundNs * 1000 + 20000);
  gate_read_change_time(change_ns);
  expect_equal("list C change time", change_ns, base_ns);

  // The first sample whose instant reaches the change time drops the frame
  drop_cycle = gate_sample_cycle(change_ns);
  close_cycle = gate_cycle_of((change_ns + DropOpenNs) * 1000);
  if (u_monitors.cycle >= drop_cycle - DropReadLead - 20)
    tb_error("cbs_head_drop_credit: the change time came before the first read");
  while (u_monitors.cycle < drop_cycle - DropReadLead) begin
    if (queue_count[DropStrictClass] < 3 && fabric_pending() == 0)
      void'(fabric_frame(DropStrictClass, 1500, $urandom));
    gate_tick();
  end

  // BEFORE THE DROP
  read_credit_at(DropClass, earlier, earlier_cycle);
  apb_read(class_register(DropClass, RegDropNowindow), drops);
  expect_equal("DROP_NOWINDOW of class 5 before the change", drops, 0);
  if (model_fate(long_tag) != FateQueued) tb_error("the 1,500-byte frame is no longer queued at the first read");
  if (earlier <= 0) tb_error($sformatf("class 5 credit %0.1f bits while it waits, expected positive",
                                      credit_to_bits(earlier)));

  // AFTER THE DROP, GATE STILL OPEN
  feed_strict_until(gate_now_ps() + 2 * DropReadLead * ClockPs);
  read_credit_at(DropClass, later, later_cycle);
  if (later_cycle + 8 >= close_cycle) tb_error("cbs_head_drop_credit: the second read came after the close");
  apb_read(class_register(DropClass, RegDropNowindow), drops);
  expect_equal("DROP_NOWINDOW of class 5 after the change", drops, 1);
  expect_equal("fate of the 1,500-byte frame", model_fate(long_tag), FateDropUnfit);
  expect_equal("fate of the 100-byte frame", model_fate(short_tag), FateQueued);
  expect_credit("class 5 credit across the head drop", later,
                earlier + increment * (later_cycle - earlier_cycle), 0);

  // GATE CLOSED
  // One increment is allowed, because the time of day is carried to 2^-16 ns and the close can
  // take effect a cycle late.
  feed_strict_until((change_ns + DropOpenNs + 500) * 1000);
  read_credit_at(DropClass, closed, closed_cycle);
  expect_credit("class 5 credit with its gate closed", closed,
                later + increment * (close_cycle - later_cycle), increment);

  // DRAIN
  // The 100-byte frame leaves in a later window once class 7 has stopped.
  gate_wait_until((change_ns + 3 * DropCycleNs) * 1000);
  if (gate_port_of(short_tag) < 0) tb_error("the 100-byte frame of class 5 never left");
  gate_release_all();
  finish_test();
endtask
