// LINK-RATE CHANGE WITH A LARGE IDLE SLOPE
// Class 6 at 0.95 of the port rate. A slope in bits per second would exceed the port after a drop
// to 1 Gb/s, and the credit of a backlogged class would grow without bound. As a fraction it
// stays 0.95 of whichever rate is in force.
task automatic test_cbs_rate_large_slope();
  int unsigned bound_before;
  int unsigned start_before;
  real bits;
  int unsigned reads_before;
  tb_set_budget(3000000);
  bound_before = u_cbs.bound_checks;
  start_before = u_cbs.start_checks;
  set_idle_slope(6, 0.95);
  write_class_mode(6, 1);
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{6};
  rate_phase(6, 0.95, 3, window_frames(), "cbs_rate_large_slope");
  change_rate_in_debt(6, 0, "cbs_rate_large_slope");
  rate_phase(6, 0.95, 0, window_frames(), "cbs_rate_large_slope");
  change_rate_in_debt(6, 3, "cbs_rate_large_slope");
  rate_phase(6, 0.95, 3, window_frames(), "cbs_rate_large_slope");

  // credit reads at every rate, compared with the model by the credit monitor
  reads_before = u_cbs.credit_reads_checked;
  for (int rate = 0; rate < 4; rate++) begin
    change_rate_in_debt(6, rate, "cbs_rate_large_slope");
    feed_until_sent(6, 3);
    read_credit(6, bits);
  end
  if (u_cbs.credit_reads_checked - reads_before < 8) tb_error("cbs_rate_large_slope: credit reads were not compared");
  feed_stop();
  expect_monitor_active(bound_before, start_before, "cbs_rate_large_slope");
  finish_test();
endtask
