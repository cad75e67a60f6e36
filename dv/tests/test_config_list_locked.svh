// WRITES REFUSED WHILE THE LIST IS LOCKED
// A list of 1,024 entries keeps LIST_LOCKED set for its whole copy-back, about 3,200 cycles. In
// that time an admin register, an admin entry and CONFIG_CHANGE are refused and change nothing.
// After LIST_DONE the same writes are taken.
task automatic test_config_list_locked();
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] status;
  logic [31:0] data;
  longint base_ns;
  longint change_ns;
  int polls;
  tb_set_budget(400000);
  refused_cases = 0;
  for (int i = 0; i < 1024; i++) begin
    apb_write(AdminWindowBase + 16'(8 * i), 32'h0000_00FF);
    apb_write(AdminWindowBase + 16'(8 * i + 4), 32'd1000);
  end
  apb_write(RegAdminListLen, 32'd1024);
  apb_write(RegAdminCycleTime, 32'd1024000);
  apb_write(RegAdminCycleExt, 32'd0);
  base_ns = (longint'(ptp_ns_now()) / 1000 + 300) * 1000;
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  apb_write(RegAdminBaseSecHi, 32'd0);
  apb_write(RegGateCtrl, 32'h3);

  // change time once the compile is done, then the lock from the swap on
  wait_cycles(CqfListWait);
  apb_read(16'h007C, low);
  apb_read(16'h0080, high);
  change_ns = longint'({high, low});
  expect_equal("CHANGE_TIME of the 1,024-entry list", change_ns, base_ns);
  wait_for_ns(change_ns);
  polls = 0;
  do begin
    apb_read(RegStatus, status);
    polls++;
  end while (!status[1] && polls < 1000);
  if (!status[1]) tb_error("LIST_LOCKED never set after the change time");

  expect_refused(1'b1, RegAdminGateStates, 32'h0000_000F, 4'b1111, 1'b1);
  expect_refused(1'b1, RegAdminCycleTime, 32'd5000, 4'b1111, 1'b1);
  expect_refused(1'b1, AdminWindowBase + 16'h28, 32'h0000_000F, 4'b1111, 1'b0);
  expect_refused(1'b1, RegGateCtrl, 32'h3, 4'b1111, 1'b1);
  apb_read(RegStatus, status);
  if (!status[1]) tb_error("the refused writes were not all made while LIST_LOCKED was set");

  // released
  polls = 0;
  do begin
    apb_read(RegStatus, status);
    polls++;
  end while (status[1] && polls < 10000);
  if (status[1]) tb_error("LIST_LOCKED never cleared");
  apb_read(RegIrqStatus, data);
  if (!data[0]) tb_error("IRQ_STATUS.LIST_DONE not set after the copy-back");
  expect_read(AdminWindowBase + 16'h28, 32'h0000_00FF, "admin entry 5 after a refused write");
  expect_read(RegAdminCycleTime, 32'd1024000, "ADMIN_CYCLE_TIME after a refused write");
  apb_write(RegIrqStatus, 32'h1);
  apb_write(RegAdminGateStates, 32'h0000_00FE);
  expect_read(RegAdminGateStates, 32'h0000_00FE, "ADMIN_GATE_STATES after the lock");
  expect_equal("refused cases run", refused_cases, 4);
  apb_write(RegGateCtrl, 32'h0);
  finish_test();
endtask
