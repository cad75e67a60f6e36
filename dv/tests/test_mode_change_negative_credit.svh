// MODE AND SLOPE CHANGES WITH CREDIT NEGATIVE
// Class 4 at 0.25 is changed while in debt: to a slope of 0.4, to gated with CBS (the list is
// disabled, so the gate is open and credit and pacing carry on), and to strict, which drops the
// debt so that frames leave back to back.
task automatic test_mode_change_negative_credit();
  int unsigned bound_before;
  int unsigned start_before;
  int unsigned first;
  real bits;
  tb_set_budget(3000000);
  bound_before = u_cbs.bound_checks;
  start_before = u_cbs.start_checks;
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{4};
  set_idle_slope(4, 0.25);
  write_class_mode(4, 1);
  rate_phase(4, 0.25, 3, window_frames(), "mode_change_negative_credit CBS");

  // slope raised in debt
  wait_debt(4, "slope change");
  set_idle_slope(4, 0.4);
  rate_phase(4, 0.4, 3, window_frames(), "mode_change_negative_credit slope 0.4");

  // gated with CBS in debt keeps the credit
  wait_debt(4, "to gated with CBS");
  write_class_mode(4, 4);
  rate_phase(4, 0.4, 3, window_frames(), "mode_change_negative_credit gated with CBS");

  // strict in debt
  wait_debt(4, "to strict");
  read_credit(4, bits);
  if (bits >= 0.0) tb_error($sformatf("credit read %0.1f bits before leaving CBS, expected negative", bits));
  write_class_mode(4, 0);
  feed_until_sent(4, 2);
  expect_credit_zero(4, "leaving CBS in debt");
  first = last_sent_of(4);
  feed_until_sent(4, 6);
  expect_back_to_back(4, first, 4, "strict after CBS in debt");
  feed_stop();
  expect_monitor_active(bound_before, start_before, "mode_change_negative_credit");
  finish_test();
endtask
