// Cancels around the start of the last entry of a cycle that a pending change extends. The list
// opens class 2 for 4 us from 2 us into a 20 us cycle and for the last 1 us. The entry before the
// last closes every gate, also those of the strict classes, so that the last entry is the first
// whose gates stay open to the nominal end and the lock cannot begin before it. The change time
// lies 17 us into the 20 us extension, so the lock from 16,800 ns before the change time comes
// 1.2 us after the last entry starts. A 1,500-byte frame (1,209.6 ns at 10 Gb/s) waits for the last
// entry, where it fits only on the extension.
localparam longint CancelEdgeCycleNs = 20000;
localparam longint CancelEdgeExtNs = 20000;
localparam longint CancelEdgeLastNs = 1000;
localparam longint CancelEdgeChangeNs = 17000;  // change time after the nominal end
localparam longint CancelEdgeReopenNs = 2000;   // first opening of the next cycle

task automatic cancel_edge_program(input longint base_ns);
  gate_list(4, CancelEdgeCycleNs, CancelEdgeExtNs, base_ns);
  gate_entry(0, 8'hFB, CancelEdgeReopenNs);
  gate_entry(1, 8'hFF, 4000);
  gate_entry(2, 8'h00, CancelEdgeCycleNs - CancelEdgeReopenNs - 4000 - CancelEdgeLastNs);
  gate_entry(3, 8'hFF, CancelEdgeLastNs);
endtask

task automatic test_gate_cancel_lock_edge();
  int     edge_first;
  int     edge_last;
  longint oper_base;
  longint nominal_end;
  longint last_start;
  longint change_ns;
  longint entry_cycle;
  longint port;
  int     ticket;
  bit     refused;
  int unsigned tag;
  string  what;

  if (!$value$plusargs("edge_first=%d", edge_first)) edge_first = -4;
  if (!$value$plusargs("edge_last=%d", edge_last)) edge_last = 2;
  tb_set_budget(150000 + (edge_last - edge_first + 1) * 60000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);

  oper_base = gate_round_us(gate_now_ns() + 100000);
  cancel_edge_program(oper_base);
  gate_change_at(oper_base, "running list");
  gate_wait_unlocked("running list");

  for (int offset = edge_first; offset <= edge_last; offset++) begin
    what = $sformatf("cancel %0d cycles from the start of the last entry", offset);

    // CHANGE THAT EXTENDS A CYCLE
    nominal_end = oper_base + ((gate_now_ns() + 90000 - oper_base) / CancelEdgeCycleNs + 1) * CancelEdgeCycleNs;
    last_start = nominal_end - CancelEdgeLastNs;
    change_ns = nominal_end + CancelEdgeChangeNs;
    cancel_edge_program(change_ns);
    gate_change_at(change_ns, what);
    entry_cycle = gate_sample_cycle(last_start);
    u_monitors.set_early_lock(tul_tb_gate_model_pkg::gm_time_at(entry_cycle - 4));

    gate_wait_until((last_start - 3000) * 1000);
    tag = fabric_frame(2, 1500, $urandom);

    // CANCEL
    // ADMIN_GATE_STATES written with the value it holds, so only the cancel can change anything
    apb_wait_idle();
    gate_wait_cycle(entry_cycle + offset - 2);
    ticket = u_apb.post(1'b1, RegAdminGateStates, 32'hFF, 4'hF, 1'b0, 1'b1, 1'b0);
    apb_wait_idle();
    refused = u_apb.result_err[ticket % 256];
    expect_equal({what, ": access cycle"}, u_monitors.last_apb_cycle, entry_cycle + offset);
    tb_info($sformatf("%s: PSLVERR %0d", what, refused));
    $display("MEASURED gate_cancel_lock_edge: write %0d cycles from E, PSLVERR %0d", offset, refused);
    // E - 2 to E go either way, as the lock instant may be read as the executor's or the sample's
    if (offset < -2) expect_equal({what, ": PSLVERR before the lock"}, refused, 0);
    if (offset > 0) expect_equal({what, ": PSLVERR once the lock is set"}, refused, 1);
    expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'd3, 2'b00, refused, refused} | (32'(mac_verified_i) << 2),
                {what, ": STATUS after the write"});

    // OUTCOME
    gate_wait_until((nominal_end + CancelEdgeReopenNs + 2000) * 1000);
    port = gate_port_of(tag);
    if (refused) begin
      if (port < 0 || port >= gate_cycle_of(nominal_end * 1000))
        tb_error($sformatf("%s: refused, but the frame did not start in the extended last entry (cycle %0d)",
                           what, port));
      gate_wait_until((change_ns + 1000) * 1000);
      gate_wait_unlocked(what);
      expect_read(GateRegOperBaseNsec, 32'(change_ns % NsPerSecond), {what, ": OPER_BASE_NSEC after the change"});
      oper_base = change_ns;
    end else begin
      gate_expect_opening(tag, (nominal_end + CancelEdgeReopenNs) * 1000,
                          {what, ": frame after the cancel, first opening of the next cycle"});
      gate_wait_until((change_ns + 1000) * 1000);
      expect_read(GateRegOperBaseNsec, 32'(oper_base % NsPerSecond), {what, ": OPER_BASE_NSEC after the cancel"});
    end
  end

  gate_release_all();
  finish_test();
endtask
