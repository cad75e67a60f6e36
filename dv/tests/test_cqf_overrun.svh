// CQF OVERRUN
// With 2 us CQF cycles at 10 Gb/s exactly 29 frames of 60 bytes fit a cycle (21 cycles each on the
// wire, the last one needing 57.6 ns before the close). Thirty such frames of the even class
// arrive in one cycle, so one is still queued when the even gate closes. That frame is counted in
// CQF_OVERRUN and leaves when the even gate opens again.
task automatic test_cqf_overrun();
  int unsigned checked_before;
  int unsigned tag;
  tb_set_budget(2000000);
  checked_before = u_cbs.cqf_checked;
  u_cbs.cqf_late_allowed = 1'b1;
  cqf_enable_pair();
  cqf_load_list(2000);

  // cycle 2 has the even gate closed, cycle 3 sends its frames
  wait_for_ns(cqf_boundary(2) + 100);
  for (int i = 0; i < 30; i++) void'(fabric_frame(CqfEven, 60, $urandom));
  fabric_wait_idle();
  if (longint'(ptp_ns_now()) >= cqf_boundary(3)) tb_error("the thirty frames did not all arrive in one CQF cycle");
  wait_for_ns(cqf_boundary(6));
  wait_cycles(QuietWaitCycles);

  read_counters();
  expect_equal("CQF_OVERRUN of the even member", cnt_cqf_overrun[CqfEven], 1);
  expect_equal("CQF_OVERRUN of the odd member", cnt_cqf_overrun[CqfOdd], 0);
  expect_equal("CQF_OVERRUN predicted by the monitor", u_cbs.cqf_overrun_expected[CqfEven], 1);
  expect_equal("CQF frames in the cycle after arrival", u_cbs.cqf_checked - checked_before, 29);
  expect_equal("CQF frames a cycle late", u_cbs.cqf_late, 1);
  expect_equal("TX_FRAMES of the even member", cnt_tx_frames[CqfEven], 30);

  // a single frame afterwards is on time again
  tag = fabric_frame(CqfOdd, 100, $urandom);
  wait_for_ns(cqf_boundary(9));
  wait_cycles(QuietWaitCycles);
  expect_equal("frame after the overrun, fate", model_fate(tag), FateLeft);
  expect_equal("CQF frames a cycle late after the overrun", u_cbs.cqf_late, 1);
  u_cbs.cqf_late_allowed = 1'b0;
  cqf_disable();
  finish_test();
endtask
