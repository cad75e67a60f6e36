task automatic test_gate_accuracy();
  localparam longint CycleNs = 40000;
  localparam longint HalfNs = CycleNs / 2;
  int openings;
  longint base_ns;
  longint change_ns;
  longint change;
  longint open_first;
  longint open_second;
  longint worst_rate;
  int unsigned first_tag;
  int unsigned second_tag;
  int rates [4] = '{3, 2, 1, 0};

  if (!$value$plusargs("openings=%d", openings)) openings = 5;
  tb_set_budget(200000 + 4 * openings * CycleNs * 1000 / ClockPs);
  mac_ready_always();
  gate_start_clock();
  gate_worst_offset = 0;
  gate_openings_measured = 0;

  // Class 1 and class 5 take turns, 20 us each
  gate_set_mode(1, GateModeGated);
  gate_set_mode(5, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, CycleNs, 0, base_ns);
  gate_entry(0, 8'hDF, HalfNs);
  gate_entry(1, 8'hFD, HalfNs);
  gate_change(change_ns);
  expect_equal("change time of a base time in the future", change_ns, base_ns);
  change = change_ns * 1000;

  // Per opening: class 5 waits for its half, class 1 for the next cycle. Class 1 frames are
  // written into the buffer while class 5 fetches its first word.
  foreach (rates[r]) begin
    worst_rate = gate_worst_offset;
    gate_worst_offset = 0;
    for (int k = 0; k < openings; k++) begin
      open_first = change + longint'(r * openings + k) * CycleNs * 1000 + HalfNs * 1000;
      open_second = open_first + HalfNs * 1000;
      gate_wait_until(open_first - 8000000);
      if (k == 0) mac_set_rate(rates[r]);
      gate_wait_until(open_first - 4000000);
      first_tag = fabric_frame(5, 60 + $urandom_range(240), $urandom);
      void'(fabric_frame(5, 60 + $urandom_range(240), $urandom));
      gate_wait_until(open_first - longint'(40 + $urandom_range(40)) * ClockPs);
      second_tag = fabric_frame(1, 600, $urandom);
      void'(fabric_frame(1, 600, $urandom));
      gate_wait_until(open_first + 4000000);
      gate_expect_opening(first_tag, open_first, $sformatf("rate %0d class 5 opening %0d", rates[r], k));
      gate_wait_until(open_second + 8000000);
      gate_expect_opening(second_tag, open_second, $sformatf("rate %0d class 1 opening %0d", rates[r], k));
    end
    $display("MEASURED gate_accuracy: rate %0d, worst first word %0d cycles after the opening over %0d openings (requirement %0d)",
             rates[r], gate_worst_offset, 2 * openings, GateAccuracyCycles);
    if (worst_rate > gate_worst_offset) gate_worst_offset = worst_rate;
  end
  $display("MEASURED gate_accuracy: worst %0d cycles over %0d openings at four rates (requirement %0d)",
           gate_worst_offset, gate_openings_measured, GateAccuracyCycles);
  if (gate_openings_measured != 8 * openings)
    tb_error($sformatf("gate_accuracy: %0d openings measured, %0d planned", gate_openings_measured, 8 * openings));

  mac_set_rate(3);
  gate_release_all();
  finish_test();
endtask
