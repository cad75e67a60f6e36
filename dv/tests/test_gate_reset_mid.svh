// Reset while a list runs and class 2 frames wait on their gate. Accesses in the first cycle after
// the reset see the list disabled, and a new list works afterwards.
task automatic test_gate_reset_mid();
  localparam longint CycleNs = 20000;
  longint base_ns;
  int unsigned tag;

  tb_set_budget(300000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, CycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 4000);
  gate_entry(1, 8'hFB, CycleNs - 4000);
  gate_change_at(base_ns, "before the reset");

  // RESET IN MID-SCHEDULE
  // Class 2 frames wait in the closed entry, class 0 frames keep the port busy
  gate_wait_until(base_ns * 1000 + CycleNs * 1000 + 6000000);
  for (int i = 0; i < 4; i++) void'(fabric_frame(2, 200 + 100 * i, $urandom));
  for (int i = 0; i < 6; i++) void'(fabric_frame(0, 1000, $urandom));
  gate_wait_until(base_ns * 1000 + CycleNs * 1000 + 9000000);
  reset_assert();
  fabric_flush();
  apb_start_in_reset(1'b1);
  apb_post(1'b0, RegGateCtrl, 32'h0, 4'b0000, 1'b0);
  apb_post(1'b0, GateRegOperListLen, 32'h0, 4'b0000, 1'b0);
  tag = fabric_frame(2, 300, $urandom);
  wait_cycles(5);
  reset_release();
  wait_ready();
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  apb_start_in_reset(1'b0);
  expect_first_cycle("reset in mid-schedule");
  expect_read(RegGateCtrl, 32'h0, "GATE_CTRL after the reset");
  expect_read(GateRegOperListLen, 32'h0, "OPER_LIST_LEN after the reset");
  expect_read(RegOperGateStates, 32'hFF, "OPER_GATE_STATES after the reset");
  expect_read(RegAdminListLen, 32'h1, "ADMIN_LIST_LEN after the reset");
  expect_read(class_register(2, RegClassMode), 32'h0, "CLASS_MODE 2 after the reset");
  expect_equal("class 2 frame in the first cycle after the reset, fate", model_fate(tag), FateLeft);

  // A NEW LIST
  gate_set_mode(2, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, CycleNs, 0, base_ns);
  gate_entry(0, 8'hFB, 4000);
  gate_entry(1, 8'hFF, CycleNs - 4000);
  gate_change_at(base_ns, "after the reset");
  gate_wait_until(base_ns * 1000 + 1000000);
  tag = fabric_frame(2, 300, $urandom);
  gate_wait_until(base_ns * 1000 + 6000000);
  gate_expect_opening(tag, base_ns * 1000 + 4000000, "class 2 opening in the list after the reset");

  gate_release_all();
  finish_test();
endtask
