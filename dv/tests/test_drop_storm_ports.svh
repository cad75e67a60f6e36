// HEAD DROP STORM, SEEN AT THE PORTS
// Six or seven gated classes store one-cell frames of 110 to 128 bytes behind a closed gate. A list
// change then gives them an 80 ns window, which none of them fits at 10 Gb/s, so every head is
// dropped from the first sample t0 of the change on. A strict class sends 60-byte frames through
// the storm, one start every 21 cycles and one commit every 15, at a phase that moves from round
// to round. The fifth round drops heads in all eight classes with no sender. +rounds=N runs the
// first N rounds.
//
// A drop at sample t blocks the sample of t + 1, so drop n of all classes comes no earlier than
// t0 + 2n. The frame behind a drop is judged by t + 12, and a drop of a lower class in the sample
// before can hold it back by one more, so the highest dropping class has its k-th drop by t0 + 13k.
// An unblocked sample s without a drop needs every class that still holds frames to have dropped
// in the ten samples from s - 11 to s - 2, and those hold at most five drops. While j classes hold
// frames a drop therefore follows the one before by at most 14 - 2j cycles, and by exactly 2 while
// six or more hold frames. Before drop n there are also at most ten such samples per earlier drop
// of the class with the fewest drops. Drop n of all classes comes by the smaller of the two bounds.
// The cells of a drop are free 12 cycles after its sample and never before it, and a read in access
// cycle a counts every cell returned before a - 3 and none from a on. Each read is checked against
// both the latest and the earliest drops.
localparam longint StormClosedNs = 150000;
localparam longint StormOpenNs = 5000;
localparam longint StormWindowNs = 80;
localparam longint StormCycleNs = 10000;
localparam longint StormChangeOffsetNs = 130000;
localparam int     StormShortest = 110;
localparam int     StormLongest = 128;
localparam int     StormSenderBytes = 60;
localparam int     StormSenderLead = 240;  // cycles of sender traffic before t0
localparam int     StormSenderFrames = 130;
localparam int     StormReadLead = 24;
localparam longint StormJudgeLimit = 12;
localparam longint StormDropSpacing = 2;
localparam longint StormCellBound = 12;
localparam int     StormHistory = 64;
localparam int     StormRounds = 5;
localparam int     StormOrphanPeriod = 8;

int storm_nowindow [ClassCount];
longint storm_top_latest [$];
longint storm_all_latest [$];

// ROUNDS
// Sender class (-1 for none), dropping classes, frames per dropping class and the sender's phase
// in cycles
function automatic int storm_sender(input int round);
  return round == 0 ? 7 : round == 1 ? 3 : round == 2 ? 0 : round == 3 ? 5 : -1;
endfunction

function automatic logic [7:0] storm_droppers(input int round);
  return round == 0 ? 8'h7F : round == 1 ? 8'hF7 : round == 2 ? 8'h7E : round == 3 ? 8'hDE : 8'hFF;
endfunction

function automatic int storm_frames(input int round);
  return round < 2 ? 50 : 56;
endfunction

function automatic int storm_offset(input int round);
  return round == 0 ? 0 : round == 1 ? 7 : round == 2 ? 13 : round == 3 ? 18 : 0;
endfunction

// Latest sample of each drop after t0, for the highest dropping class and for all classes
function automatic void storm_latest(input int classes, input int frames);
  int     holding;
  int     fewest;
  int     share;
  longint step;
  longint spread;
  storm_top_latest.delete();
  storm_all_latest.delete();
  for (int n = 0; n < frames; n++) storm_top_latest.push_back((StormJudgeLimit + 1) * n);
  storm_all_latest.push_back(0);
  for (int n = 1; n < classes * frames; n++) begin
    holding = classes - n / frames;
    if (holding < 1) holding = 1;
    step = StormJudgeLimit + StormDropSpacing - StormDropSpacing * holding;
    if (step < StormDropSpacing) step = StormDropSpacing;
    storm_all_latest.push_back(storm_all_latest[n - 1] + step);

    // Fewest drops of a holding class, with f classes emptied
    fewest = 0;
    for (int f = 0; f <= n / frames && f < classes; f++) begin
      share = (n - f * frames) / (classes - f);
      if (share > frames - 1) share = frames - 1;
      if (share > fewest) fewest = share;
    end
    spread = StormDropSpacing * n + (StormJudgeLimit - StormDropSpacing) * fewest;
    if (spread < storm_all_latest[n]) storm_all_latest[n] = spread;
  end
endfunction

// Drops whose cells are free before cycle a - 3 at the latest sample the rules allow
function automatic int storm_certain(input longint access, input longint first_sample, input bit all);
  int certain = 0;
  if (all)
    while (certain < storm_all_latest.size() &&
           first_sample + storm_all_latest[certain] + StormCellBound + 4 <= access) certain++;
  else
    while (certain < storm_top_latest.size() &&
           first_sample + storm_top_latest[certain] + StormCellBound + 4 <= access) certain++;
  return certain;
endfunction

// Drops with a sample before cycle a, at two cycles apart from t0 on
function automatic int storm_possible(input longint access, input longint first_sample, input int drops);
  longint possible = 0;
  if (access > first_sample) possible = (access - first_sample - 1) / StormDropSpacing + 1;
  if (possible > drops) possible = drops;
  return int'(possible);
endfunction

task automatic storm_round(input int sender, input logic [7:0] droppers, input int frames,
                           input int offset, input string what);
  longint base_ns;
  longint change_ns;
  longint first_sample;
  longint last_read;
  longint access;
  longint previous_port;
  longint planned;
  longint held_cleared;
  longint pool_cleared;
  int     top;
  int     total;
  int     kind_posted [$];
  int     kind;
  int     seen;
  int     data;
  int     sender_low;
  int     sender_high;
  int     paced;
  int     held_late;
  int     pool_late;
  int     held_early;
  int     pool_early;
  string  held_first;
  string  pool_first;
  string  held_early_first;
  string  pool_early_first;
  int     first_log;
  int     held_last;
  longint held_last_access;
  longint held_fall;
  longint first_fall_low;
  longint first_fall_high;
  longint widest_fall_gap;
  int     sender_held [StormHistory];
  int unsigned drop_tags [$];
  int unsigned send_tags [$];

  mac_ready_always();
  mac_set_rate(3);
  top = -1;
  total = 0;
  for (int c = 0; c < ClassCount; c++) begin
    gate_set_mode(c, droppers[c] ? GateModeGated : GateModeStrict);
    if (droppers[c]) begin
      top = c;
      total += frames;
    end
  end

  // LIST THAT KEEPS THE DROPPING CLASSES CLOSED
  gate_wait_unlocked({what, ", before the closed list"});
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(2, StormClosedNs + StormOpenNs, 0, base_ns);
  gate_entry(0, ~droppers, StormClosedNs);
  gate_entry(1, 8'hFF, StormOpenNs);
  gate_change_at(base_ns, {what, ", closed list"});
  gate_wait_unlocked({what, ", closed list"});
  if (gate_now_ns() >= base_ns + 10000) tb_error({what, ": closed list installed too late to store the frames"});

  // FRAMES WHILE CLOSED
  for (int i = 0; i < frames; i++)
    for (int c = ClassCount - 1; c >= 0; c--)
      if (droppers[c]) drop_tags.push_back(fabric_frame(c, $urandom_range(StormShortest, StormLongest), $urandom));

  // LIST WITH AN 80 NS WINDOW
  change_ns = base_ns + StormChangeOffsetNs;
  gate_list(2, StormCycleNs, 0, change_ns);
  gate_entry(0, 8'hFF, StormWindowNs);
  gate_entry(1, ~droppers, StormCycleNs - StormWindowNs);
  gate_change_at(change_ns, {what, ", 80 ns window"});
  if (fabric_pending() > 0) tb_error({what, ": frames still arriving after the second change"});
  first_sample = gate_sample_cycle(change_ns);
  if (u_monitors.cycle > first_sample - StormSenderLead - offset - 8)
    tb_error({what, ": the change time came too early for the sender"});

  // SENDER AND READS
  // FREE_CELLS and CELLS_HELD of the highest dropping class alternate, back to back. The
  // sender's own cells are taken from the monitor over the cycles that the read may or may not
  // count. Without a sender, orphan words keep the fabric busy, because on a quiet port the
  // monitor compares cell reads with its own drop timing, which the rules do not fix.
  gate_wait_cycle(first_sample - StormSenderLead - offset);
  if (sender >= 0)
    for (int i = 0; i < StormSenderFrames; i++) send_tags.push_back(fabric_frame(sender, StormSenderBytes, $urandom));
  first_log = sent_total();
  apb_wait_idle();
  gate_wait_cycle(first_sample - StormReadLead - StormHistory);
  storm_latest(total / frames, frames);
  last_read = first_sample + storm_all_latest[total - 1] + StormCellBound + 20;
  seen = u_apb.completed;
  kind = 0;
  held_cleared = -1;
  pool_cleared = -1;
  held_late = 0;
  pool_late = 0;
  held_early = 0;
  pool_early = 0;
  held_last = frames;
  held_last_access = -1;
  held_fall = -1;
  first_fall_low = -1;
  first_fall_high = -1;
  widest_fall_gap = 0;
  while (u_monitors.cycle < last_read || seen < u_apb.posted) begin
    if (u_monitors.cycle >= first_sample - StormReadLead && u_monitors.cycle < last_read &&
        u_apb.posted - u_apb.completed < 2) begin
      void'(u_apb.post(1'b0, kind == 0 ? RegFreeCells : class_register(top, RegCellsHeld), '0, 4'h0,
                       1'b0, 1'b0));
      kind_posted.push_back(kind);
      kind = 1 - kind;
    end
    if (sender < 0 && u_monitors.cycle % StormOrphanPeriod == 0) fabric_word(32'h0, 4'hF, 1'b0, 4'h0);
    gate_tick();
    sender_held[u_monitors.cycle % StormHistory] = sender >= 0 ? u_monitors.held[sender] : 0;
    if (u_apb.completed == seen) continue;
    seen++;
    access = u_monitors.last_apb_cycle;
    data = int'(u_apb.result_data[seen % 256][9:0]);
    if (kind_posted.pop_front() == 1) begin
      if (data > frames - storm_certain(access, first_sample, 1'b0)) begin
        if (held_late == 0)
          held_first = $sformatf("CELLS_HELD of class %0d reads %0d in cycle t0 + %0d, at most %0d allowed",
                                 top, data, access - first_sample,
                                 frames - storm_certain(access, first_sample, 1'b0));
        held_late++;
      end
      if (data < frames - storm_possible(access, first_sample, frames)) begin
        if (held_early == 0)
          held_early_first = $sformatf("CELLS_HELD of class %0d reads %0d in cycle t0 + %0d, at least %0d allowed",
                                       top, data, access - first_sample,
                                       frames - storm_possible(access, first_sample, frames));
        held_early++;
      end
      if (data == 0 && held_cleared < 0) held_cleared = access;

      // Cell returns of this class as the reads see them
      if (data < held_last) begin
        if (held_fall < 0) begin
          first_fall_low = held_last_access - 3;
          first_fall_high = access - 1;
        end else if (access - held_fall > widest_fall_gap) widest_fall_gap = access - held_fall;
        held_fall = access;
      end
      held_last = data;
      held_last_access = access;
    end else begin
      sender_low = CellCount;
      sender_high = 0;
      for (longint k = access - 4; k < access; k++) begin
        if (sender_held[k % StormHistory] < sender_low) sender_low = sender_held[k % StormHistory];
        if (sender_held[k % StormHistory] > sender_high) sender_high = sender_held[k % StormHistory];
      end
      if (data < CellCount - (total - storm_certain(access, first_sample, 1'b1)) - sender_high) begin
        if (pool_late == 0)
          pool_first = $sformatf("FREE_CELLS reads %0d in cycle t0 + %0d with the sender holding %0d to %0d, at least %0d allowed",
                                 data, access - first_sample, sender_low, sender_high,
                                 CellCount - (total - storm_certain(access, first_sample, 1'b1)) - sender_high);
        pool_late++;
      end
      if (data > CellCount - (total - storm_possible(access, first_sample, total)) - sender_low) begin
        if (pool_early == 0)
          pool_early_first = $sformatf("FREE_CELLS reads %0d in cycle t0 + %0d with the sender holding %0d to %0d, at most %0d allowed",
                                       data, access - first_sample, sender_low, sender_high,
                                       CellCount - (total - storm_possible(access, first_sample, total)) - sender_low);
        pool_early++;
      end
      if (data + sender_low >= CellCount && pool_cleared < 0) pool_cleared = access;
    end
  end
  if (held_late > 0) tb_error($sformatf("%s: %s, and %0d reads in all over the bound", what, held_first, held_late));
  if (pool_late > 0) tb_error($sformatf("%s: %s, and %0d reads in all under the bound", what, pool_first, pool_late));
  if (held_early > 0)
    tb_error($sformatf("%s: %s, and %0d reads in all under the bound", what, held_early_first, held_early));
  if (pool_early > 0)
    tb_error($sformatf("%s: %s, and %0d reads in all over the bound", what, pool_early_first, pool_early));
  $display("MEASURED drop_storm_ports: %s, %0d drops, class %0d empty from t0 + %0d (bound %0d), every dropped cell free from t0 + %0d (bound %0d)",
           what, total, top, held_cleared - first_sample,
           storm_top_latest[frames - 1] + StormCellBound + 4, pool_cleared - first_sample,
           storm_all_latest[total - 1] + StormCellBound + 4);
  $display("MEASURED drop_storm_ports: %s, first class %0d cells free in t0 + %0d to t0 + %0d, widest gap between falls of CELLS_HELD %0d cycles",
           what, top, first_fall_low - first_sample, first_fall_high - first_sample, widest_fall_gap);

  // SENDER PACE
  // Back to back at 21 cycles wherever the next frame was stored in time.
  wait_drain(DrainTimeoutCycles);
  previous_port = -1;
  paced = 0;
  for (int unsigned i = first_log; i < sent_total(); i++) begin
    if (sent_class(i) != sender) continue;
    if (previous_port >= 0 && previous_port >= first_sample && previous_port < last_read) begin
      planned = previous_port + frame_wire_cycles(StormSenderBytes, 3);
      if (sent_tlast(i) + StoreLatencyMax + TxLeadCycles <= planned) begin
        paced++;
        if (sent_port_time(i) != planned)
          tb_error($sformatf("%s: sender frame at t0 + %0d, expected t0 + %0d", what,
                             sent_port_time(i) - first_sample, planned - first_sample));
      end
    end
    previous_port = sent_port_time(i);
  end
  if (sender >= 0 && paced < (last_read - first_sample) / 42)
    tb_error($sformatf("%s: only %0d sender starts checked in the storm", what, paced));

  // FATES AND COUNTS
  foreach (drop_tags[i])
    expect_equal($sformatf("%s, dropped frame %0d fate", what, i), model_fate(drop_tags[i]), FateDropUnfit);
  foreach (send_tags[i])
    expect_equal($sformatf("%s, sender frame %0d fate", what, i), model_fate(send_tags[i]), FateLeft);
  for (int c = 0; c < ClassCount; c++) begin
    if (droppers[c]) storm_nowindow[c] += frames;
    expect_read(class_register(c, RegDropNowindow), 32'(storm_nowindow[c]),
                $sformatf("%s, DROP_NOWINDOW of class %0d", what, c));
  end
endtask

task automatic test_drop_storm_ports();
  int rounds;
  if (!$value$plusargs("rounds=%d", rounds) || rounds > StormRounds) rounds = StormRounds;
  tb_set_budget(2000000);
  gate_start_clock();
  for (int c = 0; c < ClassCount; c++) storm_nowindow[c] = 0;
  for (int round = 0; round < rounds; round++)
    storm_round(storm_sender(round), storm_droppers(round), storm_frames(round), storm_offset(round),
                $sformatf("round %0d, sender %0d", round, storm_sender(round)));
  gate_release_all();
  finish_test();
endtask
