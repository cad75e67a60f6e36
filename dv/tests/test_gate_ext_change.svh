// A change time 3 us after a nominal cycle start of a list with a 5 us extension stretches the
// cycle before it, and a change time 4 us into a cycle of a list with a 1 us extension cuts it.
task automatic test_gate_ext_change();
  longint base_ns;
  longint first_ns;
  longint change;
  longint nominal;
  longint cut_start;
  longint wire_free;
  int unsigned tag_open;
  int unsigned tag_first;
  int unsigned tag_second;
  int unsigned tag_cut;

  tb_set_budget(200000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  gate_set_mode(6, GateModeGated);

  // FIRST LIST
  // 20 us cycle with 5 us extension: class 2 for 10 us, then class 6
  first_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, 20000, 5000, first_ns);
  gate_entry(0, 8'hBF, 10000);
  gate_entry(1, 8'hFB, 10000);
  gate_change_at(first_ns, "first list");
  gate_wait_until(first_ns * 1000 + 12000000);
  gate_wait_unlocked("first list");

  // CHANGE INSIDE THE EXTENSION
  // 3 us after a nominal start, so the cycle before runs 23 us and class 2 stays closed
  base_ns = first_ns + ((gate_now_ns() + 120000 - first_ns) / 20000 + 1) * 20000 + 3000;
  nominal = (base_ns - 3000) * 1000;
  gate_list(2, 10000, 1000, base_ns);
  gate_entry(0, 8'hBF, 5000);
  gate_entry(1, 8'hFB, 5000);
  gate_change_at(base_ns, "second list");
  change = base_ns * 1000;

  // class 2 waits through the stretched entry, two long class 6 frames run into it
  gate_wait_until(nominal - 3000000);
  tag_open = fabric_frame(2, 300, $urandom);
  tag_first = fabric_frame(6, 1500, $urandom);
  tag_second = fabric_frame(6, 1500, $urandom);
  gate_wait_until(change + 3000000);
  gate_expect_opening(tag_open, change, "class 2 after the stretched cycle");
  wire_free = gate_port_of(tag_first) + frame_wire_cycles(1500, 3);
  expect_equal("second class 6 frame starts when the wire is free", gate_port_of(tag_second), wire_free);
  if (gate_port_of(tag_second) >= gate_cycle_of(nominal))
    tb_error("second class 6 frame did not use the extension");
  gate_wait_unlocked("second list");

  // CHANGE THAT CUTS A CYCLE
  // 4 us into a 10 us cycle with 1 us extension: class 2 loses the last microsecond of its entry
  base_ns = base_ns + ((gate_now_ns() + 120000 - base_ns) / 10000 + 1) * 10000 + 4000;
  cut_start = (base_ns - 4000) * 1000;
  gate_list(2, 10000, 0, base_ns);
  gate_entry(0, 8'hFB, 3000);
  gate_entry(1, 8'hBF, 7000);
  gate_change_at(base_ns, "third list");
  change = base_ns * 1000;
  gate_wait_until(cut_start + 1800000);
  tag_cut = fabric_frame(2, 1500, $urandom);
  gate_wait_until(change + 6000000);
  gate_expect_opening(tag_cut, change + 3000000, "class 2 frame that the cut cycle no longer fits");

  gate_release_all();
  finish_test();
endtask
