// Class 3 opens for exactly the time a 64-byte frame needs from the first selection instant in
// the window. That frame leaves in the first cycle of the window, and a frame one byte longer
// waits for the wider window later in the cycle.
task automatic test_gate_fit_64();
  localparam longint CycleNs = 20000;
  localparam longint ClosedNs = 5000;
  int rates [4] = '{3, 2, 1, 0};
  longint grid;
  longint base_ns;
  longint change_ns;
  longint change;
  longint first_ns;
  longint open;
  longint instant;
  longint need;
  longint exact_ns;
  longint wide_open;
  int unsigned tag;

  tb_set_budget(4 * 60000 + 200000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(3, GateModeGated);

  foreach (rates[r]) begin
    mac_set_rate(rates[r]);
    wait_cycles(64);
    need = gate_need_ps(60, rates[r]);
    grid = gate_now_ps();
    base_ns = gate_round_us(gate_now_ns() + 100000);

    // First entry long enough that the window starts on a selection instant which makes its
    // close a whole nanosecond
    first_ns = ClosedNs;
    forever begin
      open = base_ns * 1000 + first_ns * 1000;
      instant = open + ((grid - open) % ClockPs + ClockPs) % ClockPs;
      if ((instant + need) % 1000 == 0) break;
      first_ns++;
    end
    exact_ns = (instant + need - open) / 1000;
    wide_open = (first_ns + exact_ns + ClosedNs) * 1000;

    gate_list(5, CycleNs, 0, base_ns);
    gate_entry(0, 8'hF7, first_ns);
    gate_entry(1, 8'hFF, exact_ns);
    gate_entry(2, 8'hF7, ClosedNs);
    gate_entry(3, 8'hFF, ClosedNs);
    gate_entry(4, 8'hF7, CycleNs - first_ns - exact_ns - 2 * ClosedNs);
    gate_change(change_ns);
    expect_equal($sformatf("rate %0d change time", rates[r]), change_ns, base_ns);
    change = change_ns * 1000;
    tb_info($sformatf("rate %0d: window of %0d ns from %0d ps after its opening, frame needs %0d ps",
                      rates[r], exact_ns, instant - open, need));

    // 60 bytes fit exactly
    gate_wait_until(change + 1000000);
    tag = fabric_frame(3, 60, $urandom);
    gate_wait_until(change + wide_open + 2000000);
    gate_expect_exact(tag, instant, $sformatf("rate %0d, 60 bytes in the exact window", rates[r]));

    // 61 bytes wait for the wide window
    gate_wait_until(change + CycleNs * 1000 + 1000000);
    tag = fabric_frame(3, 61, $urandom);
    gate_wait_until(change + CycleNs * 1000 + wide_open + 2000000);
    gate_expect_opening(tag, change + CycleNs * 1000 + wide_open,
                        $sformatf("rate %0d, 61 bytes after the exact window", rates[r]));
  end

  mac_set_rate(3);
  gate_release_all();
  finish_test();
endtask
