// Rate changes, by the first monitor cycle that sees the new value
longint rate_change_cycle [$];
int rate_change_value [$];
int rate_cancelled_starts;
localparam int CancelDelayCycles = 16;

task automatic change_rate(input int rate);
  longint from;
  from = u_monitors.cycle;
  mac_set_rate(rate);
  wait_cycles(3);
  #1;
  for (longint k = from; k <= u_monitors.cycle; k++) begin
    if (u_monitors.rate_history[k & 15] == 2'(rate) && u_monitors.rate_history[(k - 1) & 15] != 2'(rate)) begin
      rate_change_cycle.push_back(k);
      rate_change_value.push_back(rate);
    end
  end
endtask

// Rate in force at a cycle, -1 before the first recorded change
function automatic int rate_at(input longint at_cycle);
  int rate = -1;
  for (int i = 0; i < rate_change_value.size(); i++)
    if (at_cycle >= rate_change_cycle[i]) rate = rate_change_value[i];
  return rate;
endfunction

// 1 when a change lands after the sample of a planned start and by the start itself, 0 when
// none does, -1 when a change sits on either edge and the reading is open.
function automatic int cancelled_by_rate(input longint planned);
  int result = 0;
  for (int i = 0; i < rate_change_cycle.size(); i++) begin
    if (rate_change_cycle[i] >= planned - TxLeadCycles - 1 && rate_change_cycle[i] <= planned - TxLeadCycles + 1)
      return -1;
    if (rate_change_cycle[i] >= planned - 1 && rate_change_cycle[i] <= planned + 1) return -1;
    if (rate_change_cycle[i] > planned - TxLeadCycles && rate_change_cycle[i] <= planned) result = 1;
  end
  return result;
endfunction

task automatic check_paced(input int unsigned first, input int unsigned count, input string phase);
  int checked [4];
  int rate;
  int cancelled;
  int delayed;
  longint planned;
  longint gap;
  for (int r = 0; r < 4; r++) checked[r] = 0;
  delayed = 0;
  for (int unsigned i = first; i < first + count; i++) begin
    rate = rate_at(sent_port_time(i));
    expect_equal($sformatf("%s frame %0d slot period at rate %0d", phase, i - first, rate),
                 sent_period(i), rate_period(rate));
    checked[rate]++;

    // a start never follows a rate change within its own lead
    for (int k = 0; k < rate_change_cycle.size(); k++)
      if (sent_port_time(i) > rate_change_cycle[k] + 1 && sent_port_time(i) < rate_change_cycle[k] + TxLeadCycles - 1)
        tb_error($sformatf("%s frame %0d started at %0d, %0d cycles after a rate change", phase, i - first,
                           sent_port_time(i), sent_port_time(i) - rate_change_cycle[k]));
    if (i + 1 == first + count) continue;

    // The next frame was waiting, so it starts the cycle the wire is free, or 16 cycles later when
    // a rate change cancelled that start.
    planned = sent_port_time(i) + frame_wire_cycles(sent_length(i), rate);
    if (sent_tlast(i + 1) + StoreLatencyMax + TxLeadCycles > planned) continue;
    cancelled = cancelled_by_rate(planned);
    if (cancelled < 0) continue;
    if (cancelled > 0) delayed++;
    gap = sent_port_time(i + 1) - sent_port_time(i);
    expect_equal($sformatf("%s frame %0d gap at rate %0d, length %0d%s", phase, i - first, rate,
                           sent_length(i), cancelled > 0 ? ", start cancelled" : ""),
                 gap, planned - sent_port_time(i) + (cancelled > 0 ? CancelDelayCycles : 0));
  end
  for (int r = 0; r < 4; r++)
    if (checked[r] < 3) tb_error($sformatf("%s: only %0d frames checked at rate %0d", phase, checked[r], r));
  rate_cancelled_starts = delayed;
  tb_info($sformatf("%s: %0d starts cancelled by a rate change", phase, delayed));
endtask

task automatic test_rate_change();
  int unsigned first;
  int rates [4] = '{0, 2, 1, 3};
  tb_set_budget(600000);
  rate_change_cycle.delete();
  rate_change_value.delete();
  mac_ready_always();
  change_rate(3);
  rate_change_cycle.push_front(0);
  rate_change_value.push_front(3);
  wait_cycles(2 * TxLeadCycles);

  // CHANGES WHILE FRAMES WAIT
  first = sent_total();
  for (int i = 0; i < 40; i++) void'(fabric_frame(4, i % 2 == 0 ? 100 : 61, tb_seed + i));
  for (int step = 0; step < 4; step++) begin
    while (sent_total() < first + 6 * (step + 1)) wait_cycles(1);
    change_rate(rates[step]);
  end
  wait_drain(DrainTimeoutCycles);
  expect_equal("frames sent across rate changes", sent_total() - first, 40);
  check_paced(first, 40, "waiting");
  if (rate_cancelled_starts == 0) tb_error("no start was cancelled by a rate change");

  // CHANGES BETWEEN FRAMES
  // Each rate is set with the port idle, then a short burst follows.
  first = sent_total();
  for (int step = 0; step < 4; step++) begin
    wait_cycles(4000);
    change_rate(step);
    wait_cycles(2 * TxLeadCycles);
    for (int i = 0; i < 4; i++) void'(fabric_frame(6, 61 + 39 * i, tb_seed + 100 + i));
    wait_drain(DrainTimeoutCycles);
  end
  expect_equal("frames sent after idle rate changes", sent_total() - first, 16);
  check_paced(first, 16, "idle");
  change_rate(3);
  finish_test();
endtask
