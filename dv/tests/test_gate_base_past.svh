// Change times for a base time ten seconds in the past, and for base times just outside and just
// inside the compile bound of a 1,024-entry list
task automatic test_gate_base_past();
  localparam longint CycleNs = 12345;
  longint base_ns;
  longint change_ns;
  longint cycles_past;
  longint open;
  int unsigned tag;

  tb_set_budget(400000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);

  // BASE TIME IN THE PAST
  base_ns = gate_now_ns() - 64'd10000000000 + 777;
  gate_list(2, CycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 6000);
  gate_entry(1, 8'hFB, CycleNs - 6000);
  gate_change(change_ns);
  cycles_past = (change_ns - base_ns) / CycleNs;
  if ((change_ns - base_ns) % CycleNs != 0)
    tb_error($sformatf("change time %0d ns is not a whole number of cycles after the base time", change_ns));
  $display("MEASURED gate_base_past: change time %0d cycles after a base time 10 s in the past, %0d ns after CONFIG_CHANGE",
           cycles_past, change_ns - gate_write_ps / 1000);
  open = (change_ns + 3 * CycleNs) * 1000;
  gate_wait_until(open - 5000000);
  tag = fabric_frame(2, 400, $urandom);
  gate_wait_until(open + 2000000);
  gate_expect_opening(tag, open, "past base time, third cycle");
  gate_wait_unlocked("past base time");

  // FULL LIST
  // 1,024 entries of 100 ns, class 2 open in every other one
  for (int i = 0; i < 1024; i++) gate_entry(i, i % 2 == 0 ? 8'hFF : 8'hFB, 100);

  // JUST OUTSIDE THE COMPILE BOUND
  // The base time lies 1 us past the bound and the change margin, so it is the change time itself
  base_ns = gate_now_ns() + tul_tb_gate_model_pkg::CompileBoundNs + tul_tb_gate_model_pkg::ChangeMarginNs + 1000;
  gate_list(1024, 102400, 0, base_ns);
  gate_change(change_ns);
  expect_equal("change time of a base time just outside the compile bound", change_ns, base_ns);
  gate_wait_until(change_ns * 1000 + 2000000);
  for (int i = 0; i < 6; i++) void'(fabric_frame(2, 60, $urandom));
  gate_wait_unlocked("just outside");

  // JUST INSIDE THE COMPILE BOUND
  // 6 us inside the bound: the change time is the base time or whole cycles later, and the
  // monitors check that no earlier cycle was possible
  base_ns = gate_now_ns() + tul_tb_gate_model_pkg::CompileBoundNs + tul_tb_gate_model_pkg::ChangeMarginNs - 6000;
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  gate_change(change_ns);
  if (change_ns < base_ns || (change_ns - base_ns) % 102400 != 0)
    tb_error($sformatf("change time %0d ns for a base time %0d ns just inside the bound", change_ns, base_ns));
  $display("MEASURED gate_base_past: base time 6 us inside the compile bound, change time %0d cycles after it",
           (change_ns - base_ns) / 102400);
  gate_wait_until(change_ns * 1000 + 2000000);
  for (int i = 0; i < 6; i++) void'(fabric_frame(2, 60, $urandom));
  gate_wait_until(change_ns * 1000 + 4000000);
  gate_wait_unlocked("just inside");

  // INSIDE THE CHANGE MARGIN
  // 1 us short of the margin after CONFIG_CHANGE, so the change time must be a later cycle
  base_ns = gate_now_ns() + tul_tb_gate_model_pkg::ChangeMarginNs - 1000;
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  gate_change(change_ns);
  if (change_ns <= base_ns || (change_ns - base_ns) % 102400 != 0)
    tb_error($sformatf("change time %0d ns for a base time %0d ns inside the change margin", change_ns, base_ns));
  $display("MEASURED gate_base_past: base time 1 us inside the change margin, change time %0d cycles after it",
           (change_ns - base_ns) / 102400);
  gate_wait_until(change_ns * 1000 + 2000000);

  gate_release_all();
  finish_test();
endtask
