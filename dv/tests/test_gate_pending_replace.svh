// The time of day starts a day ahead and a change is set for one second later. The time then steps
// back a day, so the change lies a day away. A new CONFIG_CHANGE replaces it, and later pending
// changes are cancelled by an admin write of a new value and by a rewrite of the same value.
task automatic test_gate_pending_replace();
  localparam longint CycleNs = 10000;
  longint base_ns;
  longint change_ns;
  longint open;
  int unsigned tag;

  tb_set_budget(400000);
  mac_ready_always();
  ptp_set(GateStartSec + 86400, 0, 0);
  wait_cycles(8);
  gate_set_mode(2, GateModeGated);

  // A CHANGE A DAY AWAY
  // class 2 would open 2 us into each cycle
  base_ns = gate_now_ns() + 64'd1000000000;
  gate_list(2, CycleNs, 0, base_ns);
  gate_entry(0, 8'hFB, 2000);
  gate_entry(1, 8'hFF, CycleNs - 2000);
  gate_change_at(base_ns, "one second ahead");
  ptp_set(GateStartSec, 0, 0);
  wait_cycles(16);
  expect_read(RegStatus, 32'hB1 | (32'(mac_verified_i) << 2), "STATUS with the change a day away");

  // REPLACED
  // the second list opens class 2 4 us into each cycle
  base_ns = gate_round_us(gate_now_ns() + 120000);
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  gate_entry(0, 8'hFB, 4000);
  gate_entry(1, 8'hFF, CycleNs - 4000);
  gate_change_at(base_ns, "replacing change");
  gate_wait_until(base_ns * 1000 + CycleNs * 1000);
  tag = fabric_frame(2, 300, $urandom);
  gate_wait_until(base_ns * 1000 + CycleNs * 1000 + 6000000);
  gate_expect_opening(tag, base_ns * 1000 + CycleNs * 1000 + 4000000, "class 2 under the replacing list");
  gate_wait_unlocked("replacing change");

  // CANCELLED BY A NEW VALUE, THEN BY THE SAME VALUE
  // the cancelled lists would open class 2 at 6 us, the running one stays at 4 us
  for (int same = 0; same < 2; same++) begin
    base_ns = base_ns + ((gate_now_ns() + 120000 - base_ns) / CycleNs + 1) * CycleNs;
    apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
    apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
    gate_entry(0, 8'hFB, 6000);
    gate_entry(1, 8'hFF, CycleNs - 6000);
    gate_change_at(base_ns, same ? "change cancelled by the same value" : "change cancelled by a new value");
    apb_write(RegAdminCycleExt, same ? 32'd0 : 32'd100);
    expect_read(RegStatus, 32'hB0 | (32'(mac_verified_i) << 2), "STATUS after the cancelling write");
    open = base_ns * 1000 + CycleNs * 1000 + 4000000;
    gate_wait_until(open - 3000000);
    tag = fabric_frame(2, 300, $urandom);
    gate_wait_until(open + 2000000);
    gate_expect_opening(tag, open, same ? "running list after a same-value cancel" : "running list after a cancel");
    apb_write(RegAdminCycleExt, 32'd0);
  end

  gate_release_all();
  finish_test();
endtask
