// RATE CHANGE HELPERS
// The class is fed alone, so every start comes as soon as its credit is back to zero and the
// window error stays far below the limit.
localparam int RatePhaseDefault = 40;

// Frames in a window, +window=N for a shorter run
function automatic int window_frames();
  int frames;
  if (!$value$plusargs("window=%d", frames)) frames = RatePhaseDefault;
  return frames;
endfunction

// Waits until the class is in debt by what a 500-byte frame leaves behind at its slope.
task automatic wait_debt(input int class_index, input string what);
  real threshold;
  int waited;
  threshold = -(1.0 - real'(u_cbs.slope[class_index]) / 1048576.0) * 4000.0;
  waited = 0;
  while (u_cbs.credit_bits(class_index) > threshold && waited < 200000) begin
    @(posedge clk_i);
    feed_step();
    waited++;
  end
  if (u_cbs.credit_bits(class_index) > threshold)
    tb_error($sformatf("%s: class %0d credit never fell below %0.1f bits", what, class_index, threshold));
endtask

// The credit monitor compares the read after the change with its model.
task automatic change_rate_in_debt(input int class_index, input int rate, input string what);
  real bits;
  wait_debt(class_index, what);
  $display("INFO %s: rate %0d set with class %0d credit at %0.1f bits", what, rate, class_index,
           u_cbs.credit_bits(class_index));
  mac_set_rate(rate);
  feed_cycles(2);
  read_credit(class_index, bits);
endtask

// The window opens once the class is stored FeedBytes deep and back in debt. A class that earned
// credit at the new rate while a frame of the old rate was charged spends it first.
task automatic rate_phase(input int class_index, input real fraction, input int rate, input int frames,
                          input string what);
  int waited;
  feed_until_sent(class_index, 2);
  waited = 0;
  while ((stored_bytes(class_index) < FeedBytes || u_cbs.credit_bits(class_index) >= 0.0) &&
         waited < 400000) begin
    @(posedge clk_i);
    feed_step();
    waited++;
  end
  if (waited >= 400000) tb_error($sformatf("%s: class %0d never backlogged and in debt", what, class_index));
  u_cbs.measure_begin(class_index);
  feed_until_sent(class_index, frames + 2);
  u_cbs.measure_end(class_index);
  bandwidth_result(class_index, fraction, BandwidthLimitPercent, frames,
                   $sformatf("%s at rate %0d", what, rate));
endtask

// LINK-RATE CHANGE WITH NEGATIVE CREDIT
// Class 5 at 0.3 of the port rate through all four rates, each change made while the class is in
// debt. The bandwidth after each change is 0.3 of the new rate.
task automatic test_cbs_rate_negative_credit();
  int unsigned bound_before;
  int unsigned start_before;
  tb_set_budget(3000000);
  bound_before = u_cbs.bound_checks;
  start_before = u_cbs.start_checks;
  set_idle_slope(5, 0.3);
  write_class_mode(5, 1);
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{5};
  rate_phase(5, 0.3, 3, window_frames(), "cbs_rate_negative_credit");
  for (int rate = 0; rate < 4; rate++) begin
    change_rate_in_debt(5, rate, "cbs_rate_negative_credit");
    rate_phase(5, 0.3, rate, window_frames(), "cbs_rate_negative_credit");
  end
  feed_stop();
  expect_monitor_active(bound_before, start_before, "cbs_rate_negative_credit");
  finish_test();
endtask
