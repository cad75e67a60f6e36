// CONFIGURATION ERRORS WITH STATE UNCHANGED
// Every refused write named by the register rules, each checked by expect_refused for PSLVERR,
// CONFIG_ERROR, ERROR_ADDR, irq_o and an unchanged read-back. Where a refused write would change
// behaviour, the behaviour is checked as well: a CBS class keeps its pacing, admission keeps its
// limits, frame checks keep MAX_FRAME and the CQF pair stays off.
task automatic test_config_errors();
  int unsigned tag;
  real bits;
  tb_set_budget(3000000);
  refused_cases = 0;

  // CLASS_MODE of a CBS class while it sends
  set_idle_slope(5, 0.2);
  write_class_mode(5, 1);
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{5};
  feed_until_sent(5, 3);
  for (int mode = 5; mode <= 7; mode++)
    expect_refused(1'b1, class_register(5, RegClassMode), 32'(mode), 4'b1111, 1'b1);
  expect_refused(1'b1, class_register(5, RegClassMode), 32'h0, 4'b0001, 1'b1);
  expect_refused(1'b1, class_register(5, RegIdleSlope), 32'h8_0000, 4'b0111, 1'b1);
  rate_phase(5, 0.2, 3, window_frames(), "config_errors CBS after refused writes");
  feed_stop();
  wait_drain(DrainTimeoutCycles);

  // read-only class registers, including the credit and the drop counters
  for (int offset = 'h0C; offset <= 'h38; offset += 4)
    expect_refused(1'b1, class_register(5, 16'(offset)), 32'hFFFF_FFFF, 4'b1111,
                   offset != 'h10 && offset != 'h14);
  expect_refused(1'b0, class_register(5, 16'h3C), 32'h0, 4'b0000, 1'b0);
  expect_refused(1'b1, class_register(7, 16'h3C), 32'h1, 4'b1111, 1'b0);
  read_credit(5, bits);

  // CELL_LIMITS: reserved above max, max above 512, reservations summing above 512
  set_cell_limits(2, 100, 200);
  expect_refused(1'b1, class_register(2, RegCellLimits), {6'h0, 10'd50, 6'h0, 10'd60}, 4'b1111, 1'b1);
  expect_refused(1'b1, class_register(2, RegCellLimits), {6'h0, 10'd513, 6'h0, 10'd10}, 4'b1111, 1'b1);
  set_cell_limits(1, 400, 512);
  expect_refused(1'b1, class_register(2, RegCellLimits), {6'h0, 10'd512, 6'h0, 10'd113}, 4'b1111, 1'b1);

  // admission still follows R[1] = 400 and R[2] = 100: class 0 may take 12 cells at most
  mac_ready_random(100);
  void'(fabric_frame(0, 1518, $urandom));
  tag = fabric_frame(0, 1518, $urandom);
  wait_settled();
  for (int c = 0; c < ClassCount; c++) held_expected[c] = 0;
  held_expected[0] = 12;
  check_cells(500, "after refused CELL_LIMITS");
  expect_equal("second class 0 frame against the kept reservations", model_fate(tag), FateDropNocell);
  mac_ready_always();
  wait_drain(DrainTimeoutCycles);
  set_cell_limits(1, 0, 512);
  set_cell_limits(2, 0, 512);

  // MAX_FRAME out of range keeps 1522
  expect_refused(1'b1, RegMaxFrame, 32'd63, 4'b1111, 1'b1);
  expect_refused(1'b1, RegMaxFrame, 32'd2049, 4'b1111, 1'b1);
  tag = fabric_frame(1, 1518, $urandom);
  wait_drain(DrainTimeoutCycles);
  expect_equal("1518-byte frame after refused MAX_FRAME", model_fate(tag), FateLeft);
  tag = fabric_frame(1, 1519, $urandom);
  wait_drain(DrainTimeoutCycles);
  expect_equal("1519-byte frame after refused MAX_FRAME", model_fate(tag), FateDropLong);

  // CQF_PAIR with one class twice leaves the pair off, so both classes stay strict queues
  expect_refused(1'b1, RegCqfPair, 32'h0000_0661, 4'b1111, 1'b1);
  expect_refused(1'b1, RegCqfPair, 32'h0000_0001, 4'b1111, 1'b1);
  expect_refused(1'b1, RegCqfPair, 32'h0000_0231, 4'b0011, 1'b1);
  void'(fabric_frame(6, 100, $urandom));
  void'(fabric_frame(3, 100, $urandom));
  void'(fabric_frame(2, 100, $urandom));
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  read_counters();
  expect_equal("TX_FRAMES[2] after refused CQF_PAIR", cnt_tx_frames[2], 1);
  expect_equal("TX_FRAMES[3] after refused CQF_PAIR", cnt_tx_frames[3], 1);
  expect_equal("TX_FRAMES[6] after refused CQF_PAIR", cnt_tx_frames[6], 1);

  // gate list parameters and entries
  expect_refused(1'b1, RegAdminListLen, 32'd0, 4'b1111, 1'b1);
  expect_refused(1'b1, RegAdminListLen, 32'd1025, 4'b1111, 1'b1);
  expect_refused(1'b1, RegAdminCycleTime, 32'd0, 4'b1111, 1'b1);
  expect_refused(1'b1, RegAdminBaseNsec, 32'd1000000000, 4'b1111, 1'b1);
  apb_write(AdminWindowBase + 16'h10, 32'h0000_0012);
  apb_write(AdminWindowBase + 16'h14, 32'd5000);
  expect_refused(1'b1, AdminWindowBase + 16'h10, 32'h0000_0300, 4'b1111, 1'b1);
  expect_refused(1'b1, AdminWindowBase + 16'h14, 32'd31, 4'b1111, 1'b1);
  expect_refused(1'b1, AdminWindowBase + 16'h14, 32'd64, 4'b1100, 1'b1);
  expect_refused(1'b1, OperWindowBase + 16'h10, 32'h0, 4'b1111, 1'b1);

  // global read-only and unmapped
  expect_refused(1'b1, RegFreeCells, 32'd0, 4'b1111, 1'b1);
  expect_refused(1'b1, RegStatus, 32'hFF, 4'b1111, 1'b1);
  expect_refused(1'b1, RegErrorAddr, 32'h0, 4'b1111, 1'b1);
  expect_refused(1'b0, 16'h0034, 32'h0, 4'b0000, 1'b0);
  expect_refused(1'b0, 16'h8000, 32'h0, 4'b0000, 1'b0);
  expect_equal("configuration error cases run", refused_cases, 40);
  write_class_mode(5, 0);
  apb_write(RegIrqEnable, 32'h0);
  finish_test();
endtask
