// A list change lands inside a hold entry, so the old list never reaches its release entry. The
// new list has no hold or release entry, so its entries carry no hold and class 1 sends again
// from the change time on.
task automatic test_preempt_hold_left();
  localparam longint OldCycleNs = 50000;
  localparam longint NewCycleNs = 10000;
  longint      old_change_ns;
  longint      request_ns;
  longint      phase;
  longint      release_cycle;
  int unsigned tags [4];
  int          from;
  int          index;
  int          late;
  tb_set_budget(2000000);
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  preemption_on(0);

  // OLD LIST
  list_entry(0, OpHold, 8'hFF, 40000);
  list_entry(1, OpRelease, 8'hFF, 10000);
  list_install(32'(OldCycleNs));
  old_change_ns = preempt_change_ns;
  wait_until_ns_bounded(old_change_ns + 1000, 100000);

  // NEW LIST, REQUESTED 1 US INTO A HOLD ENTRY
  phase      = (longint'(ptp_ns_now()) - old_change_ns) % OldCycleNs;
  request_ns = longint'(ptp_ns_now()) - phase + OldCycleNs + 1000;
  wait_until_ns_bounded(request_ns, 100000);
  from = frag_total();
  for (int i = 0; i < 4; i++) tags[i] = fabric_frame(PreemptClass, 300, $urandom);
  void'(fabric_frame(ExpressClass, 100, $urandom));
  list_entry(0, OpSetGates, 8'hFF, 32'(NewCycleNs));
  list_install(32'(NewCycleNs));
  phase = (preempt_change_ns - old_change_ns) % OldCycleNs;
  if (phase >= 40000) tb_error($sformatf("test setup: change time %0d ns is %0d ns into the old cycle",
                                         preempt_change_ns, phase));

  // Class 1 waits for the change and then leaves like a frame behind an opening gate
  wait_until_ns_bounded(preempt_change_ns + 20000, 200000);
  for (int i = 0; i < 4; i++) expect_equal($sformatf("held frame %0d fate", i), model_fate(tags[i]),
                                           FateLeft);
  index = fragment_index(tags[0], 0, from);
  if (index >= 0) begin
    release_cycle = first_cycle_at(preempt_change_ns);
    late = int'(frag_port(index) - release_cycle);
    tb_info($sformatf("MEASURED preempt_hold_left: first held frame %0d cycles after the change time, requirement 0 to 2",
                      late));
    if (late < 0 || late > 2) tb_error($sformatf("first held frame %0d cycles after the change time",
                                                 late));
  end
  apb_write(RegGateCtrl, 32'd0);
  finish_test();
endtask
