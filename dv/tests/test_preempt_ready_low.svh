task automatic test_preempt_ready_low();
  int unsigned long_tag;
  int unsigned express_tag;
  int from;
  int refused;
  int cuts;
  tb_set_budget(1500000);
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  set_mode_preemptable(2, ModeStrict, 1'b1);

  // REFUSED STARTS AFTER A CUT
  // The express frame's first attempt after the cut and the remainder's first attempt are both
  // refused. The express frame still goes first and the frame is put together whole.
  for (int rate = 0; rate < 4; rate++) begin
    mac_set_rate(rate);
    preemption_on(1);
    from    = frag_total();
    refused = mac_refused_starts();
    u_mac.refuse_after_cut    = 1;
    u_mac.refuse_continuation = 1;
    long_tag    = fabric_frame(PreemptClass, 1000, $urandom);
    express_tag = fabric_frame(ExpressClass, 60, $urandom);
    wait_drain(200000);
    expect_sizes($sformatf("rate %0d express frame", rate), express_tag, from, "60");
    if (fragment_index(long_tag, 1, from) < 0)
      tb_error($sformatf("rate %0d: the frame was not cut", rate));
    if (fragment_index(express_tag, 0, from) != fragment_index(long_tag, 0, from) + 1 ||
        fragment_index(long_tag, 1, from) != fragment_index(express_tag, 0, from) + 1)
      tb_error($sformatf("rate %0d: fragments are not first fragment, express frame, remainder",
                         rate));
    expect_equal($sformatf("rate %0d refused starts", rate), mac_refused_starts() - refused, 2);
    u_mac.refuse_after_cut    = 0;
    u_mac.refuse_continuation = 0;
  end

  // RANDOM READY BETWEEN FRAGMENTS
  // Ready is low in 30 percent of the cycles outside fragments while two preemptable classes and
  // two express classes send.
  mac_set_rate(3);
  preemption_on(0);
  cuts = u_mac.cut_count;
  refused = mac_refused_starts();
  mac_ready_random(30);
  for (int i = 0; i < 200; i++) begin
    case ($urandom % 4)
      0: void'(fabric_frame(PreemptClass, 120 + $urandom % 1399, $urandom));
      1: void'(fabric_frame(2, 200 + $urandom % 1300, $urandom));
      2: void'(fabric_frame(ExpressClass, 60 + $urandom % 200, $urandom));
      default: void'(fabric_frame(7, 60 + $urandom % 100, $urandom));
    endcase
    if (i % 20 == 19) fabric_wait_idle();
  end
  wait_drain(400000);
  mac_ready_always();
  tb_info($sformatf("random ready: %0d cuts, %0d refused starts", u_mac.cut_count - cuts,
                    mac_refused_starts() - refused));
  if (u_mac.cut_count == cuts) tb_error("no frame was cut under random ready");
  if (mac_refused_starts() == refused) tb_error("no start was refused under random ready");
  finish_test();
endtask
