task automatic expect_counters_after_reset(input int tx_class, input int orphans, input string phase);
  read_counters();
  for (int c = 0; c < ClassCount; c++) begin
    expect_equal($sformatf("%s TX_FRAMES[%0d]", phase, c), cnt_tx_frames[c], c == tx_class ? 1 : 0);
    expect_equal($sformatf("%s DROP_SHORT[%0d]", phase, c), cnt_drop_short[c], 0);
    expect_equal($sformatf("%s DROP_LONG[%0d]", phase, c), cnt_drop_long[c], 0);
    expect_equal($sformatf("%s DROP_KEEP[%0d]", phase, c), cnt_drop_keep[c], 0);
    expect_equal($sformatf("%s DROP_NOCELL[%0d]", phase, c), cnt_drop_nocell[c], 0);
    expect_equal($sformatf("%s DROP_ABORTED[%0d]", phase, c), cnt_drop_aborted[c], 0);
  end
  expect_equal({phase, " ORPHAN_WORDS"}, cnt_orphan_words, orphans);
endtask

task automatic expect_first_cycle(input string phase);
  if (u_monitors.ready_rise < 0 || u_monitors.ready_rise > ReadyRiseCycles + 1)
    tb_error($sformatf("%s: s_axis_tready_o rose %0d cycles after reset", phase, u_monitors.ready_rise));
  expect_equal({phase, " first fabric transfer, cycles after reset"}, u_monitors.fabric_first,
               u_monitors.ready_rise);
  expect_equal({phase, " first APB access, cycles after reset"}, u_monitors.apb_first,
               u_monitors.pready_rise);
endtask

task automatic test_reset_mid_traffic();
  int unsigned tag;
  int remaining;
  tb_set_budget(400000);

  // TRAFFIC CUT BY RESET
  // Every frame has 300 words. The reset comes while the last one is in reception and an earlier
  // one is on the transmit port, so the words still queued are exactly the tail.
  mac_ready_random(20);
  for (int i = 0; i < 12; i++) void'(fabric_frame(i % ClassCount, 1200, $urandom));
  forever begin
    @(posedge u_monitors.clk_i);
    #1;
    if (u_monitors.frag_active && u_monitors.rx_active && u_monitors.rx_words >= 4 &&
        u_monitors.rx_words <= 290 && fabric_pending() == 300 - u_monitors.rx_words)
      break;
  end
  remaining = fabric_pending();
  reset_assert();
  mac_ready_always();

  // Queued during reset, these complete in the first cycle the ports are ready: the write first,
  // then the tail of the cut frame as orphans, then a frame that needs the new MAX_FRAME.
  apb_start_in_reset(1'b1);
  apb_post(1'b1, RegMaxFrame, 32'd1600, 4'b1111, 1'b0);
  tag = fabric_frame(5, 1580, $urandom);
  wait_cycles(5);
  reset_release();
  wait_ready();
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  expect_first_cycle("cut traffic");
  expect_equal("frame after the orphan tail, fate", model_fate(tag), FateLeft);
  if (stat_tag_port_time(tag) < 0) tb_error("frame after the orphan tail did not leave");
  expect_read(RegMaxFrame, 32'd1600, "MAX_FRAME written in the first cycle");
  expect_counters_after_reset(5, remaining, "cut traffic");

  // RESET WHILE IDLE
  // A start word and an APB read in the first cycle after reset.
  reset_assert();
  apb_post(1'b0, RegId, 32'h0, 4'b0000, 1'b0);
  tag = fabric_frame(2, 60, $urandom);
  wait_cycles(3);
  reset_release();
  wait_ready();
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  apb_start_in_reset(1'b0);
  expect_first_cycle("idle");
  expect_equal("start word in the first cycle, fate", model_fate(tag), FateLeft);
  expect_read(RegId, IdValue, "ID");
  expect_read(RegMaxFrame, 32'd1522, "MAX_FRAME after reset");
  expect_counters_after_reset(2, 0, "idle");
  finish_test();
endtask
