// CHARGE OF A CUT CBS FRAME
// Class 1 is CBS and preemptable at 0.25 of the port rate, class 6 is express. Three frames of
// class 1 are queued at once. The second is cut by one or two 60-byte express frames and is
// charged between a credit read while it waits and one after its charge has ended. The class
// gains the increment in every cycle between the reads, because it is in debt, waiting or
// charged throughout, so the charge is the gain less the change of the credit.
localparam int     OverheadClass = 1;
localparam real    OverheadSlope = 0.25;
localparam int     OverheadLength = 1500;
localparam longint OverheadSettleCycles = 64;  // past the last word, where every charge has ended

task automatic wait_remainder_on_wire(input int timeout_cycles);
  for (int i = 0; i < timeout_cycles; i++) begin
    if (u_mac.in_fragment && !u_mac.fragment_sideband[6] && !u_mac.fragment_sideband[5]) return;
    wait_cycles(1);
  end
  tb_error($sformatf("no remainder started within %0d cycles", timeout_cycles));
endtask

task automatic overhead_case(input int rate, input int cuts);
  string       what;
  int unsigned first_tag;
  int unsigned cut_tag;
  int unsigned last_tag;
  int          from;
  longint      earlier;
  longint      earlier_cycle;
  longint      later;
  longint      later_cycle;
  longint      gain;
  longint      expected;
  int          timeout;
  what = $sformatf("cbs_preempt_overhead rate %0d, %0d cut(s)", rate, cuts);
  timeout = 40 * frame_wire_cycles(OverheadLength, rate);
  mac_set_rate(rate);
  wait_cycles(2 * TxLeadCycles + 8);
  from = frag_total();

  // THREE FRAMES OF THE CLASS
  first_tag = fabric_frame(OverheadClass, OverheadLength, $urandom);
  cut_tag   = fabric_frame(OverheadClass, OverheadLength, $urandom);
  last_tag  = fabric_frame(OverheadClass, 200, $urandom);

  // CREDIT WHILE THE SECOND FRAME WAITS
  wait_fate(first_tag, FateLeft, timeout);
  wait_cycles(OverheadSettleCycles);
  if (fragment_count(cut_tag, from) != 0) tb_error({what, ": the second frame started before the first read"});
  read_credit_at(OverheadClass, earlier, earlier_cycle);
  if (earlier >= 0) tb_error($sformatf("%s: credit %0.1f bits after the first frame, expected debt", what,
                                      credit_to_bits(earlier)));

  // CUTS
  wait_on_wire(cut_tag, timeout);
  void'(fabric_frame(ExpressClass, 60, $urandom));
  if (cuts > 1) begin
    wait_preempted(cut_tag, timeout);
    wait_remainder_on_wire(timeout);
    void'(fabric_frame(ExpressClass, 60, $urandom));
  end

  // CREDIT AFTER THE CHARGE
  wait_fate(cut_tag, FateLeft, timeout);
  wait_cycles(OverheadSettleCycles);
  if (fragment_count(last_tag, from) != 0) tb_error({what, ": the third frame started before the second read"});
  read_credit_at(OverheadClass, later, later_cycle);
  if (later >= 0) tb_error($sformatf("%s: credit %0.1f bits after the cut frame, expected debt", what,
                                     credit_to_bits(later)));
  expect_fragments(what, cut_tag, from, cuts + 1);

  // Data bytes plus the frame's own 24 bytes, whatever the cuts
  gain = rule_increment(slope_q20(OverheadSlope), rate) * (later_cycle - earlier_cycle);
  expected = 8 * longint'(OverheadLength + WireExtraBytes) * CreditOne;
  expect_credit($sformatf("%s: charge of the cut frame (fragments %s)", what,
                          fragment_sizes(cut_tag, from)), gain - (later - earlier), expected, 0);
  wait_fate(last_tag, FateLeft, 10 * timeout);
endtask

task automatic test_cbs_preempt_overhead();
  tb_set_budget(600000);
  mac_ready_always();
  set_idle_slope(OverheadClass, OverheadSlope);
  set_mode_preemptable(OverheadClass, 1, 1'b1);
  preemption_on(0);
  overhead_case(3, 1);
  overhead_case(3, 2);
  overhead_case(1, 1);
  overhead_case(1, 2);
  mac_set_rate(3);
  apb_write(RegCtrl, 32'h0);
  mac_set_verified(1'b0);
  finish_test();
endtask
