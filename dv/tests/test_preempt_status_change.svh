task automatic test_preempt_status_change();
  int unsigned long_tag;
  int unsigned express_tag;
  int unsigned later_tag;
  int unsigned cutter_tag;
  int from;
  tb_set_budget(600000);
  mac_set_rate(0);
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  preemption_on(0);

  // PREEMPTABLE TO EXPRESS WITH A REMAINDER PENDING
  // The class turns express while its frame waits for its remainder. The remainder still goes out
  // as a preemptable continuation, and the next frame of the class is express and follows it.
  from        = frag_total();
  long_tag    = fabric_frame(PreemptClass, 1500, $urandom);
  cutter_tag  = fabric_frame(ExpressClass, 60, $urandom);
  express_tag = fabric_frame(ExpressClass, 1500, $urandom);
  wait_on_wire(express_tag, 40000);
  if (!u_mac.preempted_open) tb_error("no remainder pending while the long express frame is sent");
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b0);
  later_tag = fabric_frame(PreemptClass, 300, $urandom);
  wait_drain(200000);
  expect_sizes("remainder across the status change", long_tag, from, "60 1440");
  expect_after("next frame of the class behind its remainder", long_tag, later_tag, from);
  if (!frame_is_express(later_tag, from)) tb_error("frame after the change to express is preemptable");
  expect_after("long express frame behind the cutter", cutter_tag, express_tag, from);

  // EXPRESS TO PREEMPTABLE WITH A FRAME ON THE WIRE
  // The frame on the wire stays express and whole. The next frame of the class is preemptable
  // and is cut by an express frame stored behind it.
  from     = frag_total();
  long_tag = fabric_frame(3, 1500, $urandom);
  wait_on_wire(long_tag, 20000);
  set_mode_preemptable(3, ModeStrict, 1'b1);
  later_tag  = fabric_frame(3, 400, $urandom);
  wait_fate(long_tag, FateLeft, 40000);
  wait_on_wire(later_tag, 20000);
  cutter_tag = fabric_frame(ExpressClass, 60, $urandom);
  wait_drain(200000);
  expect_sizes("express frame on the wire at the change", long_tag, from, "1500");
  if (!frame_is_express(long_tag, from)) tb_error("frame on the wire changed to preemptable");
  expect_sizes("next frame of the class after the change", later_tag, from, "60 340");
  finish_test();
endtask
