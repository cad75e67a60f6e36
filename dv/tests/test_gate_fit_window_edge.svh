// Every sample instant lies 0.05 ns off the 0.2 ns grid, so none falls on a whole ns and the exact
// time left never reaches a full window. Class 3 opens for 1,040 ns and class 2 for 1,042 ns. At
// each rate a class 3 frame needs exactly 1,040 ns to its FCS and a class 2 frame of the same
// length 2 ns less than its window, both within 3.3 ns of it, so both are dropped and counted.
// A 60-byte frame behind each leaves at the opening of its class.
localparam longint EdgeWindowNs = 1040;  // 10 x 1,040 divides by every q
localparam longint EdgeSlackNs = 2;
localparam longint EdgeGapNs = 5000;
localparam longint EdgeCycleNs = 20000;
localparam longint EdgeStoreNs = 8000;  // frames stored from here, both classes closed
localparam int unsigned EdgePhaseFrac = 3277;  // 0.05 ns in 2^-16 ns
localparam int     EdgeShortBytes = 60;

task automatic test_gate_fit_window_edge();
  longint base_ns;
  longint cycle_start;
  longint second_opening;
  int     length;
  int     drops;
  int unsigned exact_tag;
  int unsigned exact_short_tag;
  int unsigned slack_tag;
  int unsigned slack_short_tag;

  tb_set_budget(300000);
  mac_ready_always();
  ptp_set(GateStartSec, 0, EdgePhaseFrac);
  wait_cycles(8);
  if (gate_now_ps() % 200 != 50)
    tb_error($sformatf("time of day %0d ps is not 0.05 ns off the 0.2 ns grid", gate_now_ps()));
  gate_set_mode(3, GateModeGated);
  gate_set_mode(2, GateModeGated);

  // class 3 open, a gap, class 2 open, both closed to the end of the cycle
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(4, EdgeCycleNs, 0, base_ns);
  gate_entry(0, 8'hFB, EdgeWindowNs);
  gate_entry(1, 8'hF3, EdgeGapNs);
  gate_entry(2, 8'hF7, EdgeWindowNs + EdgeSlackNs);
  gate_entry(3, 8'hF3, EdgeCycleNs - 2 * EdgeWindowNs - EdgeSlackNs - EdgeGapNs);
  gate_change_at(base_ns, "list");
  gate_wait_unlocked("list");
  second_opening = (EdgeWindowNs + EdgeGapNs) * 1000;

  cycle_start = base_ns * 1000 + ((gate_now_ns() - base_ns) / EdgeCycleNs) * EdgeCycleNs * 1000;
  drops = 0;
  for (int rate = 3; rate >= 0; rate--) begin
    // (D + 12) x q = 10 x W
    length = int'(EdgeWindowNs * 1000 / gate_byte_ps(rate)) - 12;
    mac_set_rate(rate);
    gate_wait_until(cycle_start + EdgeStoreNs * 1000);
    wait_cycles(2 * TxLeadCycles);

    // FRAMES WHILE BOTH CLASSES ARE CLOSED
    exact_tag = fabric_frame(3, length, $urandom);
    exact_short_tag = fabric_frame(3, EdgeShortBytes, $urandom);
    slack_tag = fabric_frame(2, length, $urandom);
    slack_short_tag = fabric_frame(2, EdgeShortBytes, $urandom);
    cycle_start += EdgeCycleNs * 1000;
    if (gate_now_ps() >= cycle_start) tb_error($sformatf("rate %0d: frames stored too late", rate));

    // NEXT CYCLE
    gate_wait_until(cycle_start + second_opening + (EdgeWindowNs + 1000) * 1000);
    drops++;
    expect_equal($sformatf("rate %0d, %0d bytes in %0d ns, fate", rate, length, EdgeWindowNs),
                 model_fate(exact_tag), FateDropUnfit);
    expect_equal($sformatf("rate %0d, %0d bytes in %0d ns, fate", rate, length, EdgeWindowNs + EdgeSlackNs),
                 model_fate(slack_tag), FateDropUnfit);
    if (gate_port_of(exact_tag) >= 0)
      tb_error($sformatf("rate %0d: %0d bytes left in a %0d ns window", rate, length, EdgeWindowNs));
    if (gate_port_of(slack_tag) >= 0)
      tb_error($sformatf("rate %0d: %0d bytes left in a %0d ns window", rate, length,
                         EdgeWindowNs + EdgeSlackNs));
    gate_expect_opening(exact_short_tag, cycle_start, $sformatf("rate %0d, class 3 short frame", rate));
    gate_expect_opening(slack_short_tag, cycle_start + second_opening,
                        $sformatf("rate %0d, class 2 short frame", rate));
    expect_read(class_register(3, RegDropNowindow), 32'(drops),
                $sformatf("rate %0d, DROP_NOWINDOW of class 3", rate));
    expect_read(class_register(2, RegDropNowindow), 32'(drops),
                $sformatf("rate %0d, DROP_NOWINDOW of class 2", rate));
  end

  mac_set_rate(3);
  gate_release_all();
  finish_test();
endtask
