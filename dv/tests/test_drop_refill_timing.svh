// At 2.5 Gb/s a change opens classes 1 to 4 for 2,000 ns, too short for a 700-byte frame. Classes
// 4 and 3 hold four such frames and a 100-byte frame each, and classes 2 and 1 twenty 700-byte
// frames each, so four classes drop at once. Class 4 is the highest, so its first drop is at the
// first sample t0 of the change. Its next frame is judged 2 to 12 samples after a drop, and a drop
// of a lower class in the sample before can hold it back by one more, so each later drop comes 2
// to 13 samples after the one before. Its short frame is then eligible from t0 + 8 to t0 + 52,
// and each drop returns its six cells within 12 cycles of its sample and never before it. Class 3
// can send its own short frame first, and class 4 then waits for the wire.
localparam longint TimingClosedNs = 150000;
localparam longint TimingOpenNs = 5000;
localparam longint TimingWindowNs = 2000;
localparam longint TimingCycleNs = 10000;
localparam longint TimingChangeOffsetNs = 130000;
localparam int     TimingLongBytes = 700;
localparam int     TimingShortBytes = 100;
localparam int     TimingTopLong = 4;  // 700-byte frames ahead of the short one, classes 4 and 3
localparam int     TimingLowLong = 20;  // classes 2 and 1
localparam int     TimingReads = 120;
localparam int     TimingReadLead = 24;  // cycles of reads before t0
localparam longint TimingJudgeFirst = 2;  // earliest sample of the next judgement after a drop
localparam longint TimingJudgeLimit = 12;  // latest one
localparam longint TimingCellBound = 12;

function automatic int timing_cells(input int length);
  return (length + 127) / 128;
endfunction

function automatic string timing_offset(input longint cycle, input longint first_sample);
  string text;
  if (cycle < first_sample) text = $sformatf("t0 - %0d", first_sample - cycle);
  else text = $sformatf("t0 + %0d", cycle - first_sample);
  return text;
endfunction

task automatic test_drop_refill_timing();
  longint base_ns;
  longint change_ns;
  longint change;
  longint first_sample;
  longint port;
  longint short_low;
  longint short_high;
  longint due;
  longint latest;
  int     returnable;
  int     first_ticket;
  int     seen_tickets;
  int     full;
  int     expected_left;
  int     found;
  longint read_cycle [TimingReads];
  int     read_held [TimingReads];
  int unsigned short_tags [5];
  int unsigned long_tags [5][TimingLowLong];
  int     long_count [5];

  tb_set_budget(300000);
  mac_ready_always();
  mac_set_rate(1);
  gate_start_clock();
  for (int c = 1; c <= 4; c++) gate_set_mode(c, GateModeGated);

  // LIST WITH A LONG WINDOW
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, TimingClosedNs + TimingOpenNs, 0, base_ns);
  gate_entry(0, 8'hE1, TimingClosedNs);
  gate_entry(1, 8'hFF, TimingOpenNs);
  gate_change_at(base_ns, "list with a 5 us window");
  gate_wait_unlocked("list with a 5 us window");
  if (gate_now_ns() >= base_ns + 10000) tb_error("first list installed too late to store the frames");

  // FRAMES WHILE CLOSED
  for (int c = 0; c < 5; c++) long_count[c] = 0;
  for (int i = 0; i < TimingLowLong; i++) begin
    for (int c = 4; c >= 1; c--) begin
      if (c >= 3 && i > TimingTopLong) continue;
      if (c >= 3 && i == TimingTopLong) short_tags[c] = fabric_frame(c, TimingShortBytes, $urandom);
      else begin
        long_tags[c][long_count[c]] = fabric_frame(c, TimingLongBytes, $urandom);
        long_count[c]++;
      end
    end
  end
  full = TimingTopLong * timing_cells(TimingLongBytes) + timing_cells(TimingShortBytes);

  // LIST WITH A 2,000 NS WINDOW
  change_ns = base_ns + TimingChangeOffsetNs;
  change = change_ns * 1000;
  gate_list(2, TimingCycleNs, 0, change_ns);
  gate_entry(0, 8'hFF, TimingWindowNs);
  gate_entry(1, 8'hE1, TimingCycleNs - TimingWindowNs);
  gate_change_at(change_ns, "list with a 2,000 ns window");
  if (fabric_pending() > 0) tb_error("frames still arriving after the second change");
  first_sample = gate_sample_cycle(change_ns);

  // CELLS_HELD OF CLASS 4, EVERY OTHER CYCLE
  apb_wait_idle();
  gate_wait_cycle(first_sample - TimingReadLead);
  first_ticket = u_apb.post(1'b0, class_register(4, RegCellsHeld), '0, 4'h0, 1'b0, 1'b1);
  for (int k = 1; k < TimingReads; k++)
    void'(u_apb.post(1'b0, class_register(4, RegCellsHeld), '0, 4'h0, 1'b0, 1'b1));
  seen_tickets = 0;
  while (seen_tickets < TimingReads) begin
    gate_tick();
    if (u_apb.completed >= first_ticket + seen_tickets) begin
      read_cycle[seen_tickets] = u_monitors.last_apb_cycle;
      read_held[seen_tickets] = int'(u_apb.result_data[(first_ticket + seen_tickets) % 256][9:0]);
      seen_tickets++;
    end
  end
  for (int k = 1; k < TimingReads; k++)
    if (read_cycle[k] != read_cycle[k - 1] + 2)
      tb_error($sformatf("CELLS_HELD reads %0d and %0d in cycles %0d and %0d, not two apart", k - 1,
                         k, read_cycle[k - 1], read_cycle[k]));

  // CELLS BACK WITHIN THE BOUND
  // Drop k has its sample from t0 + 2k to t0 + 13k. A read in access cycle a counts every cell
  // returned before a - 3 and none from a on. The cell of the short frame can return from its
  // earliest start on.
  for (int k = 0; k < TimingReads; k++) begin
    if (read_cycle[k] <= first_sample && read_held[k] != full)
      tb_error($sformatf("CELLS_HELD of class 4 read %0d in cycle %s, before any drop", read_held[k],
                         timing_offset(read_cycle[k], first_sample)));
    returnable = 0;
    for (int drop = 0; drop < TimingTopLong; drop++)
      if (first_sample + TimingJudgeFirst * drop < read_cycle[k]) returnable += timing_cells(TimingLongBytes);
    if (read_cycle[k] > first_sample + TimingJudgeFirst * TimingTopLong + TxLeadCycles)
      returnable += timing_cells(TimingShortBytes);
    if (read_held[k] < full - returnable)
      tb_error($sformatf("CELLS_HELD of class 4 read %0d in cycle %s, at least %0d allowed", read_held[k],
                         timing_offset(read_cycle[k], first_sample), full - returnable));
  end
  for (int drop = 0; drop < TimingTopLong; drop++) begin
    due = first_sample + (TimingJudgeLimit + 1) * drop + TimingCellBound + 4;
    expected_left = full - (drop + 1) * timing_cells(TimingLongBytes);
    found = -1;
    for (int k = 0; k < TimingReads && found < 0; k++) if (read_cycle[k] >= due) found = k;
    if (found < 0) tb_error($sformatf("no CELLS_HELD read at or after %s", timing_offset(due, first_sample)));
    else if (read_held[found] > expected_left)
      tb_error($sformatf("CELLS_HELD of class 4 is %0d in cycle %s, the cells of drop %0d not back (at most %0d)",
                         read_held[found], timing_offset(read_cycle[found], first_sample), drop,
                         expected_left));
  end
  for (int k = 1; k < TimingReads; k++)
    if (read_held[k] != read_held[k - 1])
      $display("MEASURED drop_refill_timing: CELLS_HELD of class 4 %0d from cycle %s", read_held[k],
               timing_offset(read_cycle[k], first_sample));

  // SHORT FRAMES
  gate_wait_until(change + (TimingWindowNs + 1000) * 1000);
  short_high = gate_port_of(short_tags[4]);
  short_low = gate_port_of(short_tags[3]);
  latest = first_sample + (TimingJudgeLimit + 1) * TimingTopLong + TxLeadCycles;
  if (short_low >= 0 && short_low < short_high &&
      short_low + frame_wire_cycles(TimingShortBytes, 1) > latest)
    latest = short_low + frame_wire_cycles(TimingShortBytes, 1);
  if (short_high < 0) tb_error("the 100-byte frame of class 4 never left");
  else if (short_high < first_sample + TimingJudgeFirst * TimingTopLong + TxLeadCycles ||
           short_high > latest)
    tb_error($sformatf("the 100-byte frame of class 4 left in cycle %s, expected t0 + %0d to %s",
                       timing_offset(short_high, first_sample), TimingJudgeFirst * TimingTopLong + TxLeadCycles,
                       timing_offset(latest, first_sample)));
  if (short_low < 0) tb_error("the 100-byte frame of class 3 never left");
  $display("MEASURED drop_refill_timing: short frames of classes 4 and 3 left in cycles %s and %s",
           timing_offset(short_high, first_sample), timing_offset(short_low, first_sample));

  // DROP COUNTS
  for (int c = 1; c <= 4; c++) begin
    for (int i = 0; i < long_count[c]; i++)
      expect_equal($sformatf("class %0d 700-byte frame %0d fate", c, i), model_fate(long_tags[c][i]),
                   FateDropUnfit);
    expect_read(class_register(c, RegDropNowindow), 32'(long_count[c]),
                $sformatf("DROP_NOWINDOW of class %0d", c));
  end

  gate_release_all();
  finish_test();
endtask
