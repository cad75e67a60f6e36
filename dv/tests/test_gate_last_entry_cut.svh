// The last entry of a 10 us cycle is cut by the cycle time to 3, 6 and 10 ns. Class 2 is open in
// the cut entry and in entry 0, so its window runs across the cycle start. Class 3 opens at the
// cycle start. Then a list of one entry, whose gate never closes.
task automatic test_gate_last_entry_cut();
  localparam longint CycleNs = 10000;
  longint cut_ns [3] = '{3, 6, 10};
  longint base_ns;
  longint cycle_start;
  int unsigned tag;
  int unsigned closed_tag;

  tb_set_budget(400000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  gate_set_mode(3, GateModeGated);

  foreach (cut_ns[k]) begin
    base_ns = gate_round_us(gate_now_ns() + 100000);
    gate_list(3, CycleNs, 0, base_ns);
    gate_entry(0, 8'hFF, 4000);
    gate_entry(1, 8'hF3, CycleNs - 4000 - cut_ns[k]);
    gate_entry(2, 8'hF7, 5000);
    gate_change_at(base_ns, $sformatf("last entry cut to %0d ns", cut_ns[k]));
    cycle_start = base_ns * 1000 + CycleNs * 1000;

    // class 2 opens in the cut entry and its frame fits only with entry 0 behind it
    gate_wait_until(cycle_start + 5000000);
    tag = fabric_frame(2, 1200, $urandom);
    gate_wait_until(cycle_start + 2 * CycleNs * 1000 + 2000000);
    gate_expect_opening(tag, cycle_start + (CycleNs - cut_ns[k]) * 1000,
                        $sformatf("class 2 opening in a last entry of %0d ns", cut_ns[k]));

    // class 3 opens at the cycle start after the cut entry
    gate_wait_until(cycle_start + 2 * CycleNs * 1000 + 5000000);
    tag = fabric_frame(3, 1200, $urandom);
    gate_wait_until(cycle_start + 3 * CycleNs * 1000 + 2000000);
    gate_expect_opening(tag, cycle_start + 3 * CycleNs * 1000,
                        $sformatf("class 3 opening at the cycle start after a last entry of %0d ns", cut_ns[k]));
    gate_wait_unlocked("cut entry");
  end

  // LIST OF ONE ENTRY
  // A 1 us cycle that keeps class 2 open: a frame longer than the cycle still leaves. Class 3 is
  // closed in the only entry, so its frame fits no window and is dropped.
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(1, 1000, 0, base_ns);
  gate_entry(0, 8'hF7, 1000);
  gate_change_at(base_ns, "one entry");
  gate_wait_until(base_ns * 1000 + 3000000);
  tag = fabric_frame(2, 1500, $urandom);
  void'(fabric_frame(2, 60, $urandom));
  closed_tag = fabric_frame(3, 100, $urandom);
  gate_wait_until(base_ns * 1000 + 8000000);
  if (gate_port_of(tag) < 0) tb_error("one entry: a frame longer than the cycle did not leave");
  expect_equal("one entry: class 3 frame under a gate that never opens, fate", model_fate(closed_tag),
               FateDropUnfit);
  if (gate_port_of(closed_tag) >= 0) tb_error("one entry: the class 3 frame left under a closed gate");
  expect_read(class_register(3, RegDropNowindow), 32'd1, "one entry: DROP_NOWINDOW of class 3");

  gate_release_all();
  finish_test();
endtask
