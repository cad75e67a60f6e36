// GATE_ENABLED cleared and set again while the first change is locked, at 5 Gb/s. Until the change
// the gated classes 1, 3 and 4 keep ADMIN_GATE_STATES (0xFF). The list closes class 1 for 1,881 ns
// from 2,170 ns into each cycle, and its time left must count on that close from the first sample
// after enabling again. Each case starts from reset, so that its change is again the first one.
localparam longint ReenableCycleNs = 19258;
localparam longint ReenableCloseNs = 2170;
localparam longint ReenableOpenNs = 4051;
localparam int     ReenableCases = 5;
localparam int     ReenableRate = 2;
localparam int     ReenableFrameBytes = 1500;

int unsigned reenable_tags [$];

task automatic reenable_backlog(input longint until_cycle);
  while (u_monitors.cycle < until_cycle) begin
    if (queue_count[1] < 2 && fabric_pending() == 0)
      reenable_tags.push_back(fabric_frame(1, ReenableFrameBytes, $urandom));
    gate_tick();
  end
endtask

task automatic test_gate_reenable_locked();
  int     after_lock [ReenableCases] = '{900, 1700, 2600, 3500, 3100};
  int     gap [ReenableCases] = '{10, 300, 120, 40, 200};
  longint base_ns;
  longint lock_cycle;
  longint close_cycle;
  longint port;
  logic [31:0] status;
  bit     quick;
  bit     found;
  string  what;

  quick = $test$plusargs("quick");
  tb_set_budget(quick ? 200000 : 500000);
  mac_ready_always();
  mac_set_rate(ReenableRate);
  gate_start_clock();

  for (int n = 0; n < ReenableCases; n++) begin
    if (quick && n != 0 && n != 3) continue;
    what = $sformatf("GATE_CTRL 0 %0d cycles after the lock, 1 %0d cycles later", after_lock[n], gap[n]);
    if (n > 0) begin
      wait_drain(DrainTimeoutCycles);
      reset_assert();
      wait_cycles(5);
      reset_release();
      wait_ready();
      wait_cycles(2 * TxLeadCycles + 8);
    end
    reenable_tags.delete();

    // ENABLED WITH NO LIST
    gate_set_mode(1, GateModeGated);
    gate_set_mode(3, GateModeGated);
    gate_set_mode(4, GateModeGated);
    apb_write(RegGateCtrl, 32'h1);

    // FIRST LIST
    base_ns = gate_round_us(gate_now_ns() + 100000);
    gate_list(3, ReenableCycleNs, 0, base_ns);
    gate_entry(0, 8'hFF, ReenableCloseNs);
    gate_entry(1, 8'h3D, ReenableOpenNs - ReenableCloseNs);
    gate_entry(2, 8'hFF, ReenableCycleNs - ReenableOpenNs);
    gate_change_at(base_ns, what);

    // LOCK, THEN DISABLE AND ENABLE
    reenable_backlog(gate_cycle_of((base_ns - 17500) * 1000));
    lock_cycle = -1;
    for (int k = 0; k < 1000 && lock_cycle < 0; k++) begin
      apb_read(RegStatus, status);
      if (status[1]) lock_cycle = u_monitors.last_apb_cycle;
    end
    if (lock_cycle < 0) begin
      tb_error($sformatf("%s: LIST_LOCKED never rose", what));
      continue;
    end
    reenable_backlog(lock_cycle + after_lock[n] - 40);
    gate_write_at(lock_cycle + after_lock[n], RegGateCtrl, 32'h0, 1'b0);
    gate_write_at(lock_cycle + after_lock[n] + gap[n], RegGateCtrl, 32'h1, 1'b0);
    void'(fabric_frame(3, 300, $urandom));
    void'(fabric_frame(4, 300, $urandom));
    expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'(ReenableRate), 2'b00, 2'b11} | (32'(mac_verified_i) << 2),
                {what, ": STATUS after enabling again"});

    // THE CLOSE OF CLASS 1
    // A 1,500-byte frame needs 2,419 ns at 5 Gb/s, so none starts from 249 ns before the close
    // until the gate opens again, and the head frame then leaves at the opening.
    close_cycle = gate_cycle_of((base_ns + ReenableCloseNs) * 1000);
    reenable_backlog(gate_cycle_of((base_ns + ReenableOpenNs + 3000) * 1000));
    found = 1'b0;
    foreach (reenable_tags[i]) begin
      port = gate_port_of(reenable_tags[i]);
      if (port >= 0 && port < close_cycle) continue;
      gate_expect_opening(reenable_tags[i], (base_ns + ReenableOpenNs) * 1000, {what, ", class 1 after the close"});
      found = 1'b1;
      break;
    end
    if (!found) tb_error($sformatf("%s: no class 1 frame waited at the close", what));
    gate_wait_unlocked(what);
    gate_release_all();
  end

  finish_test();
endtask
