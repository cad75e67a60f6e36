task automatic test_preempt_reset();
  int unsigned long_tag;
  int unsigned express_tag;
  int unsigned first_tag;
  int from;
  tb_set_budget(600000);
  mac_set_rate(0);
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  preemption_on(0);

  // RESET WITH A FRAME PREEMPTED
  // The reset comes while the long express frame is on the wire and the preempted frame waits.
  long_tag    = fabric_frame(PreemptClass, 1500, $urandom);
  void'(fabric_frame(ExpressClass, 60, $urandom));
  express_tag = fabric_frame(ExpressClass, 1500, $urandom);
  wait_on_wire(express_tag, 40000);
  if (!u_mac.preempted_open) tb_error("no remainder pending at the reset");
  wait_cycles(100);
  reset_assert();

  // First cycle after reset: a write of CTRL and the start word of a class 1 frame, which is
  // express again because CLASS_MODE is back at its reset value.
  apb_start_in_reset(1'b1);
  apb_post(1'b1, RegCtrl, 32'd1, 4'b1111, 1'b0);
  first_tag = fabric_frame(PreemptClass, 200, $urandom);
  wait_cycles(5);
  reset_release();
  wait_ready();
  apb_wait_idle();
  apb_start_in_reset(1'b0);
  from = frag_total();
  wait_drain(100000);
  wait_cycles(QuietWaitCycles);
  expect_first_cycle("preempted frame");
  expect_equal("preempted frame fate after reset", model_fate(long_tag), FateFlushed);
  expect_equal("express frame fate after reset", model_fate(express_tag), FateFlushed);
  expect_equal("frame started in the first cycle, fate", model_fate(first_tag), FateLeft);
  expect_sizes("frame started in the first cycle", first_tag, 0, "200");
  if (!frame_is_express(first_tag, 0)) tb_error("first frame after reset is not express");
  expect_read(RegCtrl, 32'd1, "CTRL written in the first cycle");
  expect_read(RegAddFragSize, 32'd0, "ADD_FRAG_SIZE after reset");
  expect_read(class_register(PreemptClass, RegClassMode), 32'd0, "CLASS_MODE after reset");

  // Preemption works again, with no trace of the old remainder
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  wait_cycles(2 * TxLeadCycles + 8);
  from     = frag_total();
  long_tag = fabric_frame(PreemptClass, 600, $urandom);
  void'(fabric_frame(ExpressClass, 60, $urandom));
  wait_drain(100000);
  expect_sizes("frame cut after reset", long_tag, from, "60 540");
  finish_test();
endtask
