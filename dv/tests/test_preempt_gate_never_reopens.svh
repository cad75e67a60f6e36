// Class 1 is preempted, and before its remainder can go a list change closes its gate for good.
// The remainder has no usable window, so it is discarded and classes 0 and 2 keep sending.
task automatic test_preempt_gate_never_reopens();
  localparam int unsigned CycleNs = 10000;
  int unsigned long_tag;
  int unsigned tags [$];
  int unsigned tag;
  int          abandoned;
  int          from;
  tb_set_budget(2000000);
  mac_set_rate(0);
  for (int c = 0; c < 3; c++) set_mode_preemptable(c, ModeGated, 1'b1);
  preemption_on(0);

  // Every gate open
  list_entry(0, OpSetGates, 8'hFF, CycleNs);
  list_install(CycleNs);
  wait_until_ns_bounded(preempt_change_ns + 1000, 100000);
  list_confirm();

  // Class 1 is cut by a short express frame, and four long ones keep its remainder waiting
  // while the new list, which closes class 1 in every entry, is requested and takes over.
  from      = frag_total();
  abandoned = u_mac.abandoned_count;
  long_tag  = fabric_frame(PreemptClass, 1500, $urandom);
  void'(fabric_frame(ExpressClass, 60, $urandom));
  for (int i = 0; i < 4; i++) void'(fabric_frame(ExpressClass, 1500, $urandom));
  wait_preempted(long_tag, 20000);
  list_entry(0, OpSetGates, 8'hFD, CycleNs);
  list_install(CycleNs);
  wait_until_ns_bounded(preempt_change_ns + 1000, 100000);
  if (!u_mac.preempted_open || u_mac.preempt_tag != long_tag)
    tb_error("test setup: the remainder was no longer pending at the change time");

  // Classes 0 and 2 keep sending
  for (int i = 0; i < 6; i++) tags.push_back(fabric_frame(i % 2 == 0 ? 0 : 2, 300, $urandom));
  wait_fate(long_tag, FateDiscarded, 200000);
  foreach (tags[i]) begin
    tag = tags[i];
    wait_fate(tag, FateLeft, 100000);
  end
  expect_equal("remainders abandoned at the encoder", u_mac.abandoned_count - abandoned, 1);
  list_confirm();
  wait_settled();
  expect_read(class_register(PreemptClass, RegDropRemainder), 32'd1, "DROP_REMAINDER of class 1");
  expect_read(class_register(0, RegDropRemainder), 32'd0, "DROP_REMAINDER of class 0");
  if (fragment_index(long_tag, 0, from) < 0) tb_error("the class 1 frame never started");
  apb_write(RegGateCtrl, 32'd0);
  finish_test();
endtask
