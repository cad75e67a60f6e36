// RESET IN CBS TRAFFIC
// Classes 6 and 5 are CBS over a strict class 0, all backlogged. Reset comes while a class 6 frame
// is on the wire and class 5 is in debt. An IDLE_SLOPE write and a start word wait through the
// reset and complete in the first cycle the ports are ready. Reset restores strict mode and a zero
// slope and credit everywhere, and the shaper paces correctly once set up again.
task automatic test_reset_cbs_traffic();
  int unsigned tag;
  int waited;
  logic [31:0] data;
  tb_set_budget(2000000);
  set_idle_slope(6, 0.3);
  set_idle_slope(5, 0.2);
  write_class_mode(6, 1);
  write_class_mode(5, 1);
  feed_min_length = 60;
  feed_max_length = 1518;
  feed_classes = '{6, 5, 0};
  feed_until_sent(6, 10);
  waited = 0;
  while (!(u_cbs.frag_active && u_cbs.frag_class == 6 && u_cbs.credit_bits(5) < 0.0) && waited < 100000) begin
    @(posedge clk_i);
    feed_step();
    waited++;
  end
  if (waited >= 100000) tb_error("reset_cbs_traffic: never saw class 6 on the wire with class 5 in debt");
  feed_stop();
  reset_assert();

  apb_start_in_reset(1'b1);
  apb_post(1'b1, class_register(6, RegIdleSlope), {12'h0, slope_q20(0.4)}, 4'b1111, 1'b0);
  fabric_flush();
  tag = fabric_frame(6, 200, $urandom);
  wait_cycles(4);
  reset_release();
  wait_ready();
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  apb_start_in_reset(1'b0);
  expect_first_cycle("CBS traffic");
  expect_equal("start word in the first cycle, fate", model_fate(tag), FateLeft);

  // reset values of the shaper registers
  for (int c = 0; c < ClassCount; c++) begin
    expect_read(class_register(c, RegClassMode), 32'h0, $sformatf("CLASS_MODE[%0d] after reset", c));
    expect_read(class_register(c, RegIdleSlope), c == 6 ? {12'h0, slope_q20(0.4)} : 32'h0,
                $sformatf("IDLE_SLOPE[%0d] after reset", c));
    expect_credit_zero(c, "after reset");
  end
  read_counters();
  expect_equal("TX_FRAMES[6] after reset", cnt_tx_frames[6], 1);
  expect_equal("TX_FRAMES[5] after reset", cnt_tx_frames[5], 0);

  // the slope written in the first cycle paces class 6
  write_class_mode(6, 1);
  feed_classes = '{6};
  rate_phase(6, 0.4, 3, window_frames(), "reset_cbs_traffic");
  feed_stop();
  write_class_mode(6, 0);
  finish_test();
endtask
