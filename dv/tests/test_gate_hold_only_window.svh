// Preemptable gated class 1 has one long window, 10 us under Set-And-Hold-MAC, and one released
// window of 1 us. While preemption is active a 1,500-byte head frame (1,209.6 ns at 10 Gb/s) fits
// only the held window and must be dropped, and a short frame behind it leaves in the released one.
localparam longint HoldOnlyCycleNs = 20000;
localparam longint HoldOnlyReleasedNs = 12000;  // released window, from the cycle start

task automatic test_gate_hold_only_window();
  longint base_ns;
  longint cycle_start;
  int unsigned long_tag;
  int unsigned short_tag;
  int unsigned late_tag;

  tb_set_budget(400000);
  mac_ready_always();
  mac_set_rate(3);
  gate_start_clock();
  preemption_on(0);
  set_mode_preemptable(PreemptClass, ModeGated, 1'b1);

  // held window, closed, released window, closed
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(4, HoldOnlyCycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 10000, OpHold);
  gate_entry(1, 8'hFD, 2000, OpRelease);
  gate_entry(2, 8'hFF, 1000, OpSetGates);
  gate_entry(3, 8'hFD, 7000, OpSetGates);
  gate_change_at(base_ns, "list");
  gate_wait_unlocked("list");

  // HEAD FRAME FITS ONLY THE HELD WINDOW
  // Both frames are stored while class 1 is closed, before a held window
  cycle_start = base_ns * 1000 + ((gate_now_ns() - base_ns) / HoldOnlyCycleNs + 1) * HoldOnlyCycleNs * 1000;
  gate_wait_until(cycle_start + 14000000);
  long_tag = fabric_frame(PreemptClass, 1500, $urandom);
  short_tag = fabric_frame(PreemptClass, 100, $urandom);
  cycle_start += HoldOnlyCycleNs * 1000;
  gate_wait_until(cycle_start + (HoldOnlyReleasedNs + 2000) * 1000);
  gate_expect_opening(short_tag, cycle_start + HoldOnlyReleasedNs * 1000,
                      "short frame behind the dropped head, released window");
  if (gate_port_of(long_tag) >= 0)
    tb_error($sformatf("1,500-byte head frame that fits only the held window left at cycle %0d",
                       gate_port_of(long_tag)));
  wait_cycles(QuietWaitCycles);
  expect_read(class_register(PreemptClass, RegDropNowindow), 32'd1,
              "DROP_NOWINDOW of class 1 after the head that fits only a held window");
  expect_read(class_register(PreemptClass, RegTxFrames), 32'd1, "TX_FRAMES of class 1");

  // PREEMPTION INACTIVE
  // The hold no longer applies, so the same frame fits the long window and leaves as it opens
  mac_set_verified(1'b0);
  cycle_start += HoldOnlyCycleNs * 1000;
  gate_wait_until(cycle_start + 14000000);
  late_tag = fabric_frame(PreemptClass, 1500, $urandom);
  gate_wait_until(cycle_start + (HoldOnlyCycleNs + 2000) * 1000);
  gate_expect_opening(late_tag, cycle_start + HoldOnlyCycleNs * 1000,
                      "1,500-byte frame with preemption inactive, long window");
  wait_cycles(QuietWaitCycles);
  expect_read(class_register(PreemptClass, RegDropNowindow), 32'd1,
              "DROP_NOWINDOW of class 1 with preemption inactive");

  gate_release_all();
  finish_test();
endtask
