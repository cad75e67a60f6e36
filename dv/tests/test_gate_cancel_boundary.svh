// A pending change that would cut the cycle starting at a boundary is cancelled 1 to 8 cycles
// before that boundary. Class 2 opens at the boundary for 62 ns, and the first selection instant
// lies 1.2 ns later, from where a 64-byte fabric frame (60.8 ns at 10 Gb/s) fits exactly. The
// waiting frame must leave in that very cycle. The change time lies 17,008 ns into the 20 us cycle,
// so its swap begins 208 ns after the boundary and the cancels before the boundary are allowed.
task automatic test_gate_cancel_boundary();
  localparam longint CycleNs = 20000;
  localparam longint CutNs = 17008;
  localparam longint LockNs = 16800;  // swap lead before the change time
  int stride;
  longint base_ns;
  longint boundary;
  longint boundary_cycle;
  logic [31:0] rdata;
  bit refused;
  int waits;
  int unsigned tag;
  longint change_ns;

  if (!$value$plusargs("cancel_stride=%d", stride)) stride = 1;
  tb_set_budget(120000 + 8 / stride * 50000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);

  // Multiples of 16 ns lie on the 3.2 ns grid of the time of day, so the boundaries at 2 ns past
  // them have their first instant 1.2 ns in
  base_ns = (gate_now_ns() + 100000) / 16000 * 16000 + 2;
  // The second window of class 2, 5 us into the cycle, is its longest, so the head drop keeps a
  // frame that fits the 62 ns window exactly
  gate_list(4, CycleNs, 0, base_ns);
  gate_entry(0, 8'hFF, 62);
  gate_entry(1, 8'hFB, 5000 - 62);
  gate_entry(2, 8'hFF, 200);
  gate_entry(3, 8'hFB, CycleNs - 5200);
  gate_change_at(base_ns, "running list");
  gate_wait_unlocked("running list");

  // the pending list would close class 2 for good
  apb_write(RegAdminListLen, 32'd1);
  apb_write(AdminWindowBase, 32'h0FB);
  apb_write(AdminWindowBase + 16'd4, 32'(CycleNs));

  for (int n = 1; n <= 8; n += stride) begin
    boundary = base_ns * 1000 + ((gate_now_ns() + 90000 - base_ns) / CycleNs + 1) * CycleNs * 1000;
    apb_write(RegAdminBaseNsec, 32'((boundary / 1000 + CutNs) % 64'd1000000000));
    apb_write(RegAdminBaseSecLo, 32'((boundary / 1000 + CutNs) / 64'd1000000000));
    apb_write(RegGateCtrl, 32'h3);
    gate_write_ps = gate_now_ps();
    gate_read_change_time(change_ns);
    expect_equal($sformatf("cancel %0d cycles before: change time", n), change_ns, boundary / 1000 + CutNs);
    gate_wait_until(boundary - 4000000);
    tag = fabric_frame(2, 64, $urandom);

    // cancel by an admin write that completes n cycles before the boundary
    boundary_cycle = gate_cycle_of(boundary);
    apb_wait_idle();
    gate_wait_cycle(boundary_cycle - n - 2);
    apb_access(1'b1, RegAdminGateStates, n % 2 == 0 ? 32'hFF : 32'hFE, 4'hF, rdata, refused, waits);
    expect_equal($sformatf("cancel %0d cycles before: write cycle", n), u_monitors.last_apb_cycle, boundary_cycle - n);
    expect_equal($sformatf("cancel %0d cycles before: PSLVERR", n), refused, 0);
    gate_wait_until(boundary + CutNs * 1000 + 1000000);
    gate_expect_exact(tag, boundary + 1200, $sformatf("frame that fits exactly after a cancel %0d cycles before the boundary", n));
    expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'd3, 2'b00, 2'b00} | (32'(mac_verified_i) << 2),
                $sformatf("STATUS after a cancel %0d cycles before", n));
  end

  // lock timing of a change that is left to run
  boundary = base_ns * 1000 + ((gate_now_ns() + 90000 - base_ns) / CycleNs + 1) * CycleNs * 1000;
  apb_write(RegAdminBaseNsec, 32'((boundary / 1000 + CutNs) % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'((boundary / 1000 + CutNs) / 64'd1000000000));
  apb_write(RegGateCtrl, 32'h3);
  gate_write_ps = gate_now_ps();
  gate_read_change_time(change_ns);
  expect_equal("uncancelled change: change time", change_ns, boundary / 1000 + CutNs);
  gate_wait_until((change_ns - LockNs - 200) * 1000);
  expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'd3, 2'b00, 2'b01} | (32'(mac_verified_i) << 2),
              "STATUS 200 ns before the swap begins");
  gate_wait_until((change_ns - LockNs + 200) * 1000);
  expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'd3, 2'b00, 2'b11} | (32'(mac_verified_i) << 2),
              "STATUS 200 ns after the swap begins");
  apb_access(1'b1, RegAdminGateStates, 32'hFE, 4'hF, rdata, refused, waits);
  expect_equal("admin write after the swap began: PSLVERR", refused, 1);
  gate_wait_unlocked("uncancelled change");

  gate_release_all();
  finish_test();
endtask
