// Writes refused during the copy-back of a 1,024-entry list, the list read back after LIST_DONE,
// and an admin register write and an admin entry write in the cycle before the lock is released
// and in the cycle it is released.
function automatic logic [9:0] gate_copyback_ctrl(input int index);
  if (index == 0) return 10'h000;
  return {2'(index % 3), 8'(index) | 8'h04};
endfunction

function automatic longint gate_copyback_interval(input int index);
  return index == 0 ? 32 : 150 + index % 5;
endfunction

task automatic gate_copyback_wait_done(input longint change, output longint done_cycle);
  int waited = 0;
  gate_wait_until(change);
  while (irq_o !== 1'b1 && waited < 20000) begin
    gate_tick();
    waited++;
  end
  done_cycle = u_monitors.cycle;
  if (waited >= 20000) tb_error("LIST_DONE never raised irq_o");
endtask

// Release cycle R = S + 4 x L + 64, S being the first cycle whose sample instant is at or after the
// change time
function automatic longint gate_release_cycle(input longint change, input int length);
  return gate_sample_cycle(change / 1000) + 4 * length + 64;
endfunction

// An admin write whose access phase begins in `first_access`: ADMIN_CYCLE_EXT, or the interval of
// admin entry 1, which is read back afterwards
task automatic gate_copyback_write_at(input longint first_access, input bit entry, input bit refuse);
  logic [31:0] rdata;
  bit refused;
  int waits;
  logic [15:0] addr;
  logic [31:0] old_value;
  logic [31:0] new_value;
  addr = entry ? AdminWindowBase + 16'd12 : RegAdminCycleExt;
  old_value = entry ? 32'(gate_copyback_interval(1)) : 32'd0;
  new_value = entry ? 32'd400 : 32'd0;
  apb_wait_idle();
  gate_wait_cycle(first_access - 2);
  apb_access(1'b1, addr, new_value, 4'hF, rdata, refused, waits);
  expect_equal($sformatf("first access cycle of the write to 0x%04h", addr),
               u_monitors.last_apb_cycle - waits, first_access);
  expect_equal($sformatf("PSLVERR of a write to 0x%04h beginning its access phase in %s", addr,
                         refuse ? "R - 1" : "R"), refused, refuse);
  if (entry) expect_read(addr, refuse ? old_value : new_value, "ADMIN_ENTRY_INTERVAL 1 after the write");
  if (entry && !refuse) apb_write(addr, old_value);
endtask

// With short_after above 0, a list of four entries follows after that many repeats instead.
task automatic test_gate_copyback(input int short_after = 0);
  localparam longint CycleNs = 200000;
  longint base_ns;
  longint change;
  longint done_cycle;
  longint release_delay;
  longint release_cycle;
  int last_attempt;
  longint first_base;
  longint index;
  int unsigned tag;
  int probe [5] = '{0, 1, 511, 1022, 1023};

  tb_set_budget(500000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  apb_write(RegIrqEnable, 32'h1);

  // class 2 open only in the first microsecond of each cycle until the long list takes over
  base_ns = gate_round_us(gate_now_ns() + 100000);
  first_base = base_ns;
  gate_list(2, CycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 1000);
  gate_entry(1, 8'hFB, CycleNs - 1000);
  gate_change_at(base_ns, "class 2 closed");
  gate_wait_until(base_ns * 1000 + 1000000);
  gate_wait_unlocked("class 2 closed");
  apb_write(RegIrqStatus, 32'h3);

  for (int i = 0; i < 1024; i++) begin
    apb_write(AdminWindowBase + 16'(8 * i), 32'(gate_copyback_ctrl(i)));
    apb_write(AdminWindowBase + 16'(8 * i + 4), 32'(gate_copyback_interval(i)));
  end

  // WRITES DURING THE COPY-BACK
  // halfway through a cycle of the first list, where class 2 is closed
  base_ns = first_base + ((gate_now_ns() + 100000 - first_base) / CycleNs + 1) * CycleNs + CycleNs / 2;
  gate_list(1024, CycleNs, 0, base_ns);
  gate_change_at(base_ns, "1,024 entries");
  change = base_ns * 1000;
  gate_wait_until(change - 3000000);
  tag = fabric_frame(2, 100, $urandom);
  gate_wait_until(change + 1000000);
  apb_write(RegAdminCycleTime, 32'd300000, 1'b1);
  apb_write(AdminWindowBase + 16'd8, 32'h0FF, 1'b1);
  apb_write(RegGateCtrl, 32'h3, 1'b1);
  gate_copyback_wait_done(change, done_cycle);
  release_delay = done_cycle - gate_release_cycle(change, 1024);
  $display("MEASURED gate_copyback: irq_o rose %0d cycles after the release cycle S + 4 x 1024 + 64", release_delay);
  if (release_delay < 0 || release_delay > 1)
    tb_error($sformatf("LIST_DONE raised irq_o %0d cycles from the release cycle", release_delay));
  gate_expect_opening(tag, change + 32000, "class 2 after an entry 0 of 32 ns");

  // READ BACK
  expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'd3, 4'h0} | (32'(mac_verified_i) << 2), "STATUS after the copy-back");
  expect_read(RegIrqStatus, 32'h3, "IRQ_STATUS after the copy-back and three refused writes");
  expect_read(GateRegOperListLen, 32'd1024, "OPER_LIST_LEN");
  expect_read(GateRegOperCycleTime, 32'(CycleNs), "OPER_CYCLE_TIME");
  expect_read(GateRegOperCycleExt, 32'd0, "OPER_CYCLE_EXT");
  expect_read(GateRegOperBaseNsec, 32'(base_ns % 64'd1000000000), "OPER_BASE_NSEC");
  expect_read(GateRegOperBaseSecLo, 32'(base_ns / 64'd1000000000), "OPER_BASE_SEC_LO");
  expect_read(GateRegOperBaseSecHi, 32'd0, "OPER_BASE_SEC_HI");
  expect_read(GateRegChangeTimeLo, 32'(base_ns), "CHANGE_TIME_LO");
  expect_read(GateRegChangeTimeHi, 32'(base_ns >> 32), "CHANGE_TIME_HI");
  expect_read(RegAdminCycleTime, 32'(CycleNs), "ADMIN_CYCLE_TIME after a refused write");
  foreach (probe[k]) begin
    index = probe[k];
    expect_read(OperWindowBase + 16'(8 * index), 32'(gate_copyback_ctrl(index)), $sformatf("OPER_ENTRY_CTRL %0d", index));
    expect_read(OperWindowBase + 16'(8 * index + 4), 32'(gate_copyback_interval(index)),
                $sformatf("OPER_ENTRY_INTERVAL %0d", index));
    expect_read(AdminWindowBase + 16'(8 * index), 32'(gate_copyback_ctrl(index)), $sformatf("ADMIN_ENTRY_CTRL %0d", index));
    expect_read(AdminWindowBase + 16'(8 * index + 4), 32'(gate_copyback_interval(index)),
                $sformatf("ADMIN_ENTRY_INTERVAL %0d", index));
  end
  apb_write(RegIrqStatus, 32'h3);

  // THE CYCLE BEFORE AND THE CYCLE OF THE RELEASE
  // The same list four more times (short_after times when a short list follows), with an admin
  // register write and then an admin entry write whose access phase is in cycle R - 1 (refused)
  // and in R (accepted). +no_repeats leaves them out.
  last_attempt = $test$plusargs("no_repeats") ? 0 : (short_after > 0 ? short_after : 4);
  for (int attempt = 0; attempt < last_attempt; attempt++) begin
    base_ns = base_ns + ((gate_now_ns() + 110000 - base_ns) / CycleNs + 1) * CycleNs;
    apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
    apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
    gate_change_at(base_ns, $sformatf("repeat %0d", attempt));
    change = base_ns * 1000;
    release_cycle = gate_release_cycle(change, 1024);
    gate_copyback_write_at(release_cycle - 1 + attempt % 2, attempt >= 2, attempt % 2 == 0);
    gate_copyback_wait_done(change, done_cycle);
    tb_info($sformatf("repeat %0d: irq_o rose %0d cycles after R", attempt, done_cycle - release_cycle));
    apb_write(RegIrqStatus, 32'h3);
  end

  // SHORT LIST AFTER THE LONG ONE
  // The first four entries as a list of their own, with the entry write in R - 1 and in R
  if (short_after > 0) begin
    apb_write(RegAdminListLen, 32'd4);
    for (int attempt = 0; attempt < 2; attempt++) begin
      base_ns = gate_round_us(gate_now_ns() + 110000);
      apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
      apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
      gate_change_at(base_ns, $sformatf("four entries, repeat %0d", attempt));
      change = base_ns * 1000;
      release_cycle = gate_release_cycle(change, 4);
      gate_copyback_write_at(release_cycle - 1 + attempt, 1'b1, attempt == 0);
      gate_copyback_wait_done(change, done_cycle);
      tb_info($sformatf("four entries, repeat %0d: irq_o rose %0d cycles after R", attempt,
                        done_cycle - release_cycle));
      apb_write(RegIrqStatus, 32'h3);
    end
  end

  apb_write(RegIrqEnable, 32'h0);
  gate_release_all();
  finish_test();
endtask

// A list of four entries after the register writes around the release
task automatic test_gate_copyback_short_early();
  test_gate_copyback(2);
endtask

// A list of four entries after the register and entry writes around the release
task automatic test_gate_copyback_short_late();
  test_gate_copyback(4);
endtask

// Four changes to a list of four entries with no long list before them. The change times lie half
// a clock period off the grid of the time of day and then on it, where the sample instant of one
// cycle reaches the change time in ps but not at the ports. Each pair places the admin entry write
// in R - 1 and in R.
task automatic test_gate_copyback_short_alone();
  localparam longint CycleNs = 200000;
  longint base_ns;
  longint change;
  longint done_cycle;
  longint release_cycle;
  longint release_delay;
  longint start_ps;
  logic [31:0] status;
  bit on_grid;
  string grid;
  bit refuse;
  bit refused;
  int waits;
  int waited;
  int status_ticket;
  int write_ticket;
  longint worst_delay = 0;

  tb_set_budget(600000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  apb_write(RegIrqEnable, 32'h1);
  start_ps = gate_now_ps() - gate_now_ps() % 16000;

  apb_write(RegAdminListLen, 32'd4);
  apb_write(RegAdminCycleTime, 32'(CycleNs));
  apb_write(RegAdminCycleExt, 32'd0);
  apb_write(RegAdminBaseSecHi, 32'd0);
  for (int i = 0; i < 4; i++) begin
    apb_write(AdminWindowBase + 16'(8 * i), 32'(gate_copyback_ctrl(i)));
    apb_write(AdminWindowBase + 16'(8 * i + 4), 32'(gate_copyback_interval(i)));
  end
  apb_write(RegGateCtrl, 32'h1);

  for (int attempt = 0; attempt < 4; attempt++) begin
    // Multiples of 16 ns from the start lie on the 3.2 ns grid, and 8 ns past them half a period off
    on_grid = attempt >= 2;
    refuse = attempt % 2 == 0;
    base_ns = (gate_now_ps() - start_ps + 110000000) / 16000000 * 16000 + start_ps / 1000 + (on_grid ? 0 : 8);
    apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
    apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
    gate_change_at(base_ns, $sformatf("four entries alone, attempt %0d", attempt));
    change = base_ns * 1000;
    release_cycle = gate_release_cycle(change, 4);
    grid = on_grid ? "on" : "half a period off";
    tb_info($sformatf("attempt %0d: change time %s the grid, S %0d (%0d from the instant in ps), R %0d",
                      attempt, grid, release_cycle - 80,
                      gate_cycle_of(change - tul_tb_gate_model_pkg::LeadPs), release_cycle));

    // The entry write in R - 1, or STATUS in R - 2 and the entry write in R, posted together and
    // followed cycle by cycle so that no access delays the look at irq_o
    apb_wait_idle();
    gate_wait_cycle(release_cycle - 4);
    if (refuse) gate_tick();
    else status_ticket = u_apb.post(1'b0, RegStatus, 32'h0, 4'h0, 1'b0, 1'b1);
    write_ticket = u_apb.post(1'b1, AdminWindowBase + 16'd12, 32'd400, 4'hF, refuse, 1'b1, 1'b0);
    waited = 0;
    while (irq_o !== 1'b1 && waited < 20000) begin
      gate_tick();
      waited++;
    end
    done_cycle = u_monitors.cycle;
    apb_wait_idle();
    refused = u_apb.result_err[write_ticket % 256];
    waits = u_apb.result_waits[write_ticket % 256];
    if (!refuse) begin
      status = u_apb.result_data[status_ticket % 256];
      expect_equal($sformatf("attempt %0d: LIST_LOCKED in R - 2", attempt), status[1], 1);
    end
    expect_equal($sformatf("attempt %0d: first access cycle of the entry write", attempt),
                 u_monitors.last_apb_cycle - waits, release_cycle - (refuse ? 1 : 0));
    expect_equal($sformatf("attempt %0d: PSLVERR of an entry write beginning its access phase in %s",
                           attempt, refuse ? "R - 1" : "R"), refused, refuse);

    release_delay = done_cycle - release_cycle;
    if (release_delay > worst_delay) worst_delay = release_delay;
    tb_info($sformatf("attempt %0d: irq_o rose %0d cycles after R", attempt, release_delay));
    if (waited >= 20000) tb_error($sformatf("attempt %0d: LIST_DONE never raised irq_o", attempt));
    else if (release_delay < 0 || release_delay > 1)
      tb_error($sformatf("attempt %0d: LIST_DONE raised irq_o %0d cycles from the release cycle", attempt,
                         release_delay));
    expect_read(AdminWindowBase + 16'd12, refuse ? 32'(gate_copyback_interval(1)) : 32'd400,
                "ADMIN_ENTRY_INTERVAL 1 after the write");
    if (!refuse) apb_write(AdminWindowBase + 16'd12, 32'(gate_copyback_interval(1)));
    apb_write(RegIrqStatus, 32'h3);
    expect_read(GateRegOperListLen, 32'd4, "OPER_LIST_LEN of the four-entry list");
  end
  $display("MEASURED gate_copyback_short_alone: irq_o rose at most %0d cycles after the release cycle S + 4 x 4 + 64",
           worst_delay);

  apb_write(RegIrqEnable, 32'h0);
  gate_release_all();
  finish_test();
endtask
