// Class 4 is backlogged through windows of 100 us, 1 ms and 250 us. In every window frames leave
// until the next one no longer fits, and none runs past the close (the monitors check every byte).
longint gate_long_open  [3];
longint gate_long_close [3];

task automatic gate_feed(input int class_index, input int words, input int longest);
  while (fabric_pending() < words) void'(fabric_frame(class_index, 60 + $urandom_range(longest - 60), $urandom));
endtask

// Frames of `class_index` sent with a port instant in [open, close), and the tail left unused
task automatic gate_check_window(input int class_index, input longint open, input longint close,
                                 input int rate, input string what);
  int unsigned total = sent_total();
  int unsigned last = 0;
  int count = 0;
  bit found = 1'b0;
  longint port;
  longint wire_free;
  longint start;
  longint tail;
  for (int unsigned k = (total > 4000) ? total - 4000 : 0; k < total; k++) begin
    if (sent_class(k) != class_index) continue;
    port = tul_tb_gate_model_pkg::gm_time_at(sent_port_time(k));
    if (port >= open && port < close) begin
      last = k;
      found = 1'b1;
      count++;
    end
  end
  if (!found) begin
    tb_error($sformatf("%s: no frame left in the window", what));
    return;
  end

  // the next frame of the class was waiting, so it must not have fitted
  port = tul_tb_gate_model_pkg::gm_time_at(sent_port_time(last));
  tail = close - port - gate_need_ps(sent_length(last), rate);
  wire_free = sent_port_time(last) + frame_wire_cycles(sent_length(last), rate);
  start = tul_tb_gate_model_pkg::gm_time_at(wire_free);
  for (int unsigned k = last + 1; k < total; k++) begin
    if (sent_class(k) != class_index) continue;
    if (sent_tlast(k) + StoreLatencyMax + TxLeadCycles <= wire_free &&
        start + gate_need_ps(sent_length(k), rate) <= close - 1000)
      tb_error($sformatf("%s: a frame of %0d bytes waited although it fitted after the last one (%0d ps left at %0d)",
                         what, sent_length(k), close - start, wire_free));
    $display("MEASURED gate_long_entries: %s, %0d frames, %0d ns unused before the close, next frame of %0d bytes needs %0d ns",
             what, count, tail / 1000, sent_length(k), gate_need_ps(sent_length(k), rate) / 1000);
    return;
  end
  tb_error($sformatf("%s: no frame of the class followed the window", what));
endtask

task automatic test_gate_long_entries();
  longint lengths_ns [6] = '{100000, 50000, 1000000, 100000, 250000, 100000};
  int rates [2] = '{3, 0};
  int scale;
  longint cycle_ns;
  longint base_ns;
  longint change_ns;
  longint window_start;
  longint next_start;
  longint offset;
  int longest;

  if (!$value$plusargs("scale=%d", scale)) scale = 1;
  cycle_ns = 0;
  foreach (lengths_ns[i]) begin
    lengths_ns[i] = lengths_ns[i] / scale;
    cycle_ns += lengths_ns[i];
  end

  // Every frame must fit the shortest window at 1 Gb/s from a selection instant up to two cycles
  // after its opening, or a long head frame skips that window and the check that a frame leaves
  // in it fails. Scaled windows of 10 us hold 1,237 bytes.
  longest = 1500;
  if (gate_need_ps(longest, 0) > lengths_ns[0] * 1000 - 2 * ClockPs)
    longest = int'((lengths_ns[0] * 1000 - 2 * ClockPs) / gate_byte_ps(0)) - 12;
  tb_set_budget(200000 + 3 * cycle_ns * 1000 / ClockPs);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(4, GateModeGated);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(6, cycle_ns, 0, base_ns);
  foreach (lengths_ns[i]) gate_entry(i, i % 2 == 0 ? 8'hFF : 8'hEF, lengths_ns[i]);
  gate_change(change_ns);
  expect_equal("change time", change_ns, base_ns);

  // window edges inside a cycle
  offset = 0;
  for (int i = 0; i < 6; i++) begin
    if (i % 2 == 0) gate_long_open[i / 2] = offset * 1000;
    else gate_long_close[i / 2] = offset * 1000;
    offset += lengths_ns[i];
  end

  // Each window is judged once the next one has opened, because the frame that did not fit
  // leaves there. The rate changes in the closed entry at the end of the first cycle.
  for (int w = 0; w < 6; w++) begin
    window_start = change_ns * 1000 + longint'(w / 3) * cycle_ns * 1000;
    next_start = change_ns * 1000 + longint'((w + 1) / 3) * cycle_ns * 1000 + gate_long_open[(w + 1) % 3];
    while (gate_now_ps() < next_start + 20000000) begin
      if (w < 5 || gate_now_ps() < window_start + gate_long_close[w % 3]) gate_feed(4, 1200, longest);
      if (w == 2 && gate_now_ps() >= window_start + gate_long_close[2] + lengths_ns[5] * 500 &&
          mac_rate_now != 2'(rates[1]))
        mac_set_rate(rates[1]);
      gate_tick();
    end
    gate_check_window(4, window_start + gate_long_open[w % 3], window_start + gate_long_close[w % 3],
                      rates[w / 3], $sformatf("rate %0d window of %0d us", rates[w / 3],
                                              (gate_long_close[w % 3] - gate_long_open[w % 3]) / 1000000));
  end

  fabric_wait_idle();
  mac_set_rate(3);
  gate_release_all();
  finish_test();
endtask
