task automatic test_preempt_verified_drop();
  int unsigned long_tag;
  int unsigned express_tag;
  int unsigned cutter_tag;
  int unsigned later_tag;
  int from;
  tb_set_budget(600000);
  mac_set_rate(0);
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  preemption_on(0);

  // DROP MID-FRAGMENT
  // Verification is lost 50 cycles into a preemptable frame, before any express frame is stored.
  // Nothing is cut after that, so the frame leaves whole and the express frame waits for it.
  from     = frag_total();
  long_tag = fabric_frame(PreemptClass, 1500, $urandom);
  wait_on_wire(long_tag, 20000);
  wait_cycles(50);
  mac_set_verified(1'b0);
  express_tag = fabric_frame(ExpressClass, 60, $urandom);
  wait_drain(200000);
  expect_sizes("frame on the wire when verification fell", long_tag, from, "1500");
  expect_after("express frame behind the uncut frame", long_tag, express_tag, from);
  if (frame_is_express(long_tag, from))
    tb_error("frame that started preemptable changed its sideband");

  // DROP WITH A REMAINDER PENDING
  // A 60-byte express frame cuts the long frame after 60 bytes, and a 1500-byte express frame
  // keeps the remainder waiting while verification falls. The remainder then goes out whole as
  // a continuation, and the later frame of its class follows it as an express frame.
  mac_set_verified(1'b1);
  wait_cycles(2 * TxLeadCycles + 8);
  from        = frag_total();
  long_tag    = fabric_frame(PreemptClass, 1500, $urandom);
  cutter_tag  = fabric_frame(ExpressClass, 60, $urandom);
  express_tag = fabric_frame(ExpressClass, 1500, $urandom);
  wait_on_wire(express_tag, 40000);
  if (!u_mac.preempted_open) tb_error("no remainder pending while the long express frame is sent");
  mac_set_verified(1'b0);
  later_tag = fabric_frame(PreemptClass, 200, $urandom);
  void'(fabric_frame(ExpressClass, 60, $urandom));
  wait_drain(200000);
  expect_sizes("remainder after verification fell", long_tag, from, "60 1440");
  expect_after("later frame of the class behind the remainder", long_tag, later_tag, from);
  if (!frame_is_express(later_tag, from)) tb_error("frame sent without verification is not express");
  expect_after("long express frame behind the cutter", cutter_tag, express_tag, from);
  finish_test();
endtask
