// Class 5 opens for 1 us in every 10 us. A 1,500-byte frame can never fit and is dropped from the
// head of the class, and the short frames behind it leave. After a drop to 1 Gb/s a 1,000-byte
// frame that fitted before is dropped the same way.
task automatic test_gate_head_drop();
  localparam longint CycleNs = 10000;
  longint base_ns;
  longint start;
  int unsigned long_tag;
  int unsigned tags [3];

  tb_set_budget(300000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(5, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, CycleNs, 0, base_ns);
  gate_entry(0, 8'hDF, CycleNs - 1000);
  gate_entry(1, 8'hFF, 1000);
  gate_change_at(base_ns, "1 us window");

  // LONGER THAN THE WINDOW
  start = base_ns * 1000 + 2 * CycleNs * 1000;
  gate_wait_until(start + 1000000);
  long_tag = fabric_frame(5, 1500, $urandom);
  foreach (tags[i]) tags[i] = fabric_frame(5, 100, $urandom);
  gate_wait_until(start + 2 * CycleNs * 1000);
  expect_equal("1,500-byte frame in a 1 us window, fate", model_fate(long_tag), FateDropUnfit);
  if (gate_port_of(long_tag) >= 0) tb_error("the 1,500-byte frame left");
  gate_expect_opening(tags[0], start + (CycleNs - 1000) * 1000, "first short frame behind the dropped one");
  foreach (tags[i]) if (gate_port_of(tags[i]) < 0) tb_error($sformatf("short frame %0d never left", i));

  // RATE DROP
  start = start + 3 * CycleNs * 1000;
  gate_wait_until(start + 1000000);
  long_tag = fabric_frame(5, 1000, $urandom);
  tags[0] = fabric_frame(5, 60, $urandom);
  gate_wait_until(start + 5000000);
  mac_set_rate(0);
  gate_wait_until(start + CycleNs * 1000 + 1000000);
  expect_equal("1,000-byte frame after the rate drop, fate", model_fate(long_tag), FateDropUnfit);
  gate_expect_opening(tags[0], start + (CycleNs - 1000) * 1000, "60-byte frame after the rate drop");

  mac_set_rate(3);
  gate_release_all();
  finish_test();
endtask
