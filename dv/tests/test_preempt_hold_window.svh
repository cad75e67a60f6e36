// One list cycle: hold, then the express window, then release
task automatic hold_window_at(input int rate);
  localparam int unsigned CycleNs = 20000;
  localparam int unsigned WindowNs = 3000;
  logic [31:0] advance;
  int unsigned hold_ns;
  int unsigned express_tag;
  longint      cycle_start;
  longint      window_ns;
  longint      open_cycle;
  longint      port;
  longint      bound_ns;
  int          from;
  int          index;
  int          late;

  mac_set_rate(rate);
  wait_cycles(2 * TxLeadCycles + 8);
  read_register(RegHoldAdvance, advance);
  bound_ns = (longint'(blocking_bound(rate, 0)) * ClockPs + 999) / 1000;
  expect_equal($sformatf("rate %0d HOLD_ADVANCE in ns", rate), longint'(advance), bound_ns);
  expect_read(RegReleaseAdvance, 32'd0, "RELEASE_ADVANCE");
  hold_ns = (advance[15:0] < 32) ? 32 : int'(advance[15:0]);

  // Class 6 is gated and opens in entry 1, class 1 is strict and held by entries 0 and 1
  list_entry(0, OpHold, 8'hBF, hold_ns);
  list_entry(1, OpSetGates, 8'hFF, WindowNs);
  list_entry(2, OpRelease, 8'hBF, CycleNs - hold_ns - WindowNs);
  list_install(CycleNs);

  // The express frame is stored after the previous window has closed, so it waits for the next
  for (int n = 1; n <= 2; n++) begin
    cycle_start = preempt_change_ns + longint'(n) * CycleNs;
    window_ns   = cycle_start + hold_ns;
    backlog_until(PreemptClass, cycle_start - CycleNs + hold_ns + WindowNs + 500, 3);
    from        = frag_total();
    express_tag = fabric_frame(ExpressClass, 200, $urandom);
    backlog_until(PreemptClass, window_ns + WindowNs, 3);
    wait_fate(express_tag, FateLeft, 20000);

    // The express frame is on time
    open_cycle = first_cycle_at(window_ns);
    index      = fragment_index(express_tag, 0, from);
    port       = index >= 0 ? frag_port(index) : -1;
    late       = int'(port - open_cycle);
    tb_info($sformatf("MEASURED preempt_hold_window rate %0d window %0d: express first word %0d cycles after the window opened, requirement 0 to 2 (HOLD_ADVANCE %0d ns, blocking bound %0d ns)",
                      rate, n, late, advance[15:0], bound_ns));
    if (late < 0 || late > 2)
      tb_error($sformatf("rate %0d: express frame %0d cycles after its window opened", rate, late));

    // No preemptable fragment starts in the hold, and none is on the wire when the window opens
    for (int k = from; k < frag_total(); k++) begin
      if (frag_express(k)) continue;
      if (u_preempt_mon.ps_at(frag_port(k)) >= cycle_start * 1000 &&
          u_preempt_mon.ps_at(frag_port(k)) < (window_ns + WindowNs) * 1000)
        tb_error($sformatf("rate %0d: preemptable fragment at %0d starts inside the hold", rate,
                           frag_port(k)));
      if (frag_port(k) < open_cycle &&
          frag_port(k) + frame_wire_cycles(frag_bytes(k), rate) > open_cycle)
        tb_error($sformatf("rate %0d: preemptable fragment at %0d still on the wire at %0d", rate,
                           frag_port(k), open_cycle));
    end
  end

  list_confirm();
  apb_write(RegGateCtrl, 32'd0);
  wait_drain(200000);
endtask

task automatic test_preempt_hold_window();
  tb_set_budget(2000000);
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  set_mode_preemptable(ExpressClass, ModeGated, 1'b0);
  preemption_on(0);
  hold_window_at(3);
  hold_window_at(0);
  if (u_preempt_mon.hold_blocked == 0) tb_error("no preemptable start was judged against a known hold");
  finish_test();
endtask
