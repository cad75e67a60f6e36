// REMAINDER WITH POSITIVE CREDIT
// Class 1 is CBS and preemptable at 0.25 of the port rate. A 1,500-byte express frame of class 6
// holds a 1,500-byte frame of class 1 off, so that the class earns credit, and a 60-byte express
// frame cuts it once it has started. Nothing else of class 1 is queued, and the credit is still
// positive when the remainder resumes. A waiting remainder counts as a queued frame, and its start
// is a fragment start, so the credit is never zeroed from the first read to the second, taken
// once the whole frame has been charged. The class is taken to gain the increment also in the two
// cycles between each fragment start and its charge, as the credit monitor does.
localparam int     ZeroingClass = 1;
localparam real    ZeroingSlope = 0.25;
localparam int     ZeroingLength = 1500;
localparam longint ZeroingSettleCycles = 64;
localparam longint ZeroingRateCycles = 1300;  // into the holding frame, where the rate goes up

task automatic zeroing_case(input int rate);
  string       what;
  int unsigned hold_tag;
  longint      hold_start;
  int unsigned cut_tag;
  int          from;
  longint      earlier;
  longint      earlier_cycle;
  longint      waiting;
  longint      waiting_cycle;
  longint      later;
  longint      later_cycle;
  longint      increment;
  longint      expected;
  int          timeout;
  what = $sformatf("cbs_remainder_zeroing rate %0d", rate);
  timeout = 40 * frame_wire_cycles(ZeroingLength, rate);
  increment = rule_increment(slope_q20(ZeroingSlope), rate);


  // The debt of the case before is paid off first
  for (int i = 0; i < 200; i++) begin
    read_credit_at(ZeroingClass, earlier, earlier_cycle);
    if (earlier == 0) break;
    wait_cycles(100);
  end
  if (earlier != 0) tb_error($sformatf("%s: credit %0.1f bits with the class idle, expected 0", what,
                                       credit_to_bits(earlier)));

  // CREDIT EARNED BEHIND AN EXPRESS FRAME
  // The fabric runs at 10 Gb/s, so a frame can only wait long behind another sent at 2.5 Gb/s. For
  // the case at 10 Gb/s the rate goes up while the holding frame is still on the wire, and the
  // first read follows the change.
  mac_set_rate(1);
  wait_cycles(2 * TxLeadCycles + 8);
  from = frag_total();
  hold_tag = fabric_frame(ExpressClass, ZeroingLength, $urandom);
  cut_tag  = fabric_frame(ZeroingClass, ZeroingLength, $urandom);
  wait_on_wire(hold_tag, timeout);
  hold_start = u_monitors.cycle;
  wait_fate(cut_tag, FateQueued, timeout);
  wait_cycles(StoreLatencyMax);
  if (rate != 1) begin
    while (u_monitors.cycle < hold_start + ZeroingRateCycles) wait_cycles(1);
    mac_set_rate(rate);
    wait_cycles(StoreLatencyMax);
  end
  read_credit_at(ZeroingClass, earlier, earlier_cycle);
  if (fragment_count(cut_tag, from) != 0) tb_error({what, ": the frame started before the first read"});
  if (earlier <= 0) tb_error($sformatf("%s: credit %0.1f bits while the frame waits, expected positive",
                                      what, credit_to_bits(earlier)));

  // CUT, AND THE REMAINDER WAITING
  wait_on_wire(cut_tag, timeout);
  void'(fabric_frame(ExpressClass, 60, $urandom));
  wait_preempted(cut_tag, timeout);
  read_credit_at(ZeroingClass, waiting, waiting_cycle);
  if (u_mac.preempted_open && !u_mac.in_fragment) begin
    if (waiting <= 0)
      tb_error($sformatf("%s: credit %0.1f bits while the remainder waits, expected positive", what,
                         credit_to_bits(waiting)));
  end else begin
    tb_info($sformatf("%s: the remainder resumed during the read, credit %0.1f bits", what,
                      credit_to_bits(waiting)));
  end

  // CREDIT AFTER THE WHOLE CHARGE
  wait_fate(cut_tag, FateLeft, timeout);
  wait_cycles(ZeroingSettleCycles);
  read_credit_at(ZeroingClass, later, later_cycle);
  expect_fragments(what, cut_tag, from, 2);
  expected = earlier + increment * (later_cycle - earlier_cycle) -
             8 * longint'(ZeroingLength + WireExtraBytes) * CreditOne;
  if (expected >= 0)
    tb_error($sformatf("%s: the rules predict %0.1f bits after the frame, which must be in debt",
                       what, credit_to_bits(expected)));
  expect_credit($sformatf("%s: credit after the cut frame (fragments %s)", what,
                          fragment_sizes(cut_tag, from)), later, expected, 0);
  wait_drain(10 * timeout);
endtask

task automatic test_cbs_remainder_zeroing();
  tb_set_budget(400000);
  mac_ready_always();
  set_idle_slope(ZeroingClass, ZeroingSlope);
  set_mode_preemptable(ZeroingClass, 1, 1'b1);
  preemption_on(0);
  zeroing_case(3);
  zeroing_case(1);
  mac_set_rate(3);
  apb_write(RegCtrl, 32'h0);
  mac_set_verified(1'b0);
  finish_test();
endtask
