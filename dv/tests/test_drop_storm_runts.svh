// HEAD DROPS IN EVERY CLASS BESIDE RUNTS AND BOTH TRANSMIT PATHS
// Every class holds frames that fit no window when list C takes over at sample t0. Classes 5 and 6
// hold three each ahead of their sender frames, and the runts are dropped at the fabric port, so
// neither changes the pacing of the head drops. A drop at sample t blocks the sample of t + 1, so
// drop n of all classes comes no earlier than t0 + 2n. Class 7 is the highest class and holds
// nothing else, so its drop k (from 0) is sampled from t0 + 2k to t0 + 13k, the one extra sample
// being a drop of a lower class just before its next frame is judged. The drop is reported in the
// cycle after its sample and counted within three cycles more, so DROP_NOWINDOW shows it in a read
// in access cycle t0 + 13k + 5 or later and not in one up to t0 + 2k. Its cell is free by
// t0 + 13k + 12 and not before its sample, so CELLS_HELD shows the return from access cycle
// t0 + 13k + 16 on and not up to t0 + 2k. FREE_CELLS is checked the same way against the latest
// and the earliest drops of all classes.
localparam longint RuntStormReleaseNs = 120000;
localparam longint RuntStormHoldNs = 35000;
localparam longint RuntStormOpenNs = 5000;
localparam longint RuntStormChangeOffsetNs = 130000;
localparam longint RuntStormCycleNs = 500;
localparam longint RuntStormAllOpenNs = 80;
localparam longint RuntStormBothOpenNs = 120;
localparam longint RuntStormExpressOpenNs = 150;
// ADD_FRAG_SIZE 3 makes the shortest non-final fragment 252 bytes, which the 200 ns window of
// class 6 cannot hold, while its frames of up to 160 bytes still fit there.
localparam int     RuntStormFragSize = 3;
localparam int     RuntStormLongBytes = 1500;
localparam int     RuntStormLongLead = 200;    // cycles from the long frame's tlast to the hold
localparam int     RuntStormExpressDoomed = 3;
localparam int     RuntStormPreemptDoomed = 3;
localparam int     RuntStormExpressSends = 12;
localparam int     RuntStormPreemptSends = 24;
localparam int     RuntStormLeadPairs = 3;     // frame pairs of both paths ahead of the shuffled items
localparam int     RuntStormBursts = 8;
localparam int     RuntStormReadLead = 24;
localparam int     RuntStormReadKinds = 2 + ClassCount;
localparam longint RuntStormJudgeLimit = 12;
localparam longint RuntStormDropSpacing = 2;
localparam longint RuntStormCellBound = 12;
localparam longint RuntStormCountLag = 4;
localparam int     RuntStormHistory = 64;
localparam int     RuntStormSnapshots = 512;
localparam int     RuntStormRounds = 4;
localparam int     RuntStormExpress = 5;
localparam int     RuntStormPreempt = 6;
localparam logic [7:0] RuntStormDroppers = 8'h9F;

// Item kinds on the fabric during the storm
localparam int RuntStormItemExpress = 0;
localparam int RuntStormItemPreempt = 1;
localparam int RuntStormItemBurst = 2;

int     runt_storm_nowindow [ClassCount];
int     runt_storm_remainders;
int     runt_storm_counts [$];          // frames that fit no window, per class, ascending
int     runt_storm_doomed_cells [$];    // cells of those frames, largest first
longint runt_storm_all_latest [$];
fab_opt_t runt_storm_one_word;
int       runt_storm_other_history [RuntStormHistory];

// Queues of the round, kept here because Icarus cannot take the size of an automatic queue
int          runt_storm_kind_posted [$];
int          runt_storm_snapshot_posted [$];
int          runt_storm_items [$];
int unsigned runt_storm_doomed_tags [$];
int unsigned runt_storm_send_tags [$];
int unsigned runt_storm_short_tags [$];
int unsigned runt_storm_start_tags [$];

// Snapshots of the eight DROP_NOWINDOW counters, in the round
longint runt_storm_snap_low [RuntStormSnapshots];
longint runt_storm_snap_high [RuntStormSnapshots];
int     runt_storm_snap_reads [RuntStormSnapshots];
int     runt_storm_snap_sum [RuntStormSnapshots];

// BOUNDS
// Latest sample of drop n after t0, over every class. An unblocked sample s without a drop needs
// every class that still holds such frames to have dropped from s - 11 to s - 2, and those ten
// samples hold at most five drops. So while j classes hold frames a drop follows the one before by
// at most max(2, 14 - 2j) samples, and before drop n there are at most ten such samples per drop of
// the holding class with the fewest drops.
function automatic void runt_storm_bounds();
  int     holders;
  int     total;
  int     emptied;
  int     holding;
  int     fewest;
  int     share;
  longint step;
  longint latest;
  longint spread;
  holders = runt_storm_counts.size();
  total = 0;
  for (int i = 0; i < holders; i++) total += runt_storm_counts[i];
  runt_storm_all_latest.delete();
  runt_storm_all_latest.push_back(0);
  for (int n = 1; n < total; n++) begin
    holding = holders;
    emptied = 0;
    for (int f = 0; f < holders; f++) begin
      emptied += runt_storm_counts[f];
      if (emptied <= n) holding = holders - f - 1;
    end
    if (holding < 1) holding = 1;
    step = RuntStormJudgeLimit + RuntStormDropSpacing - RuntStormDropSpacing * holding;
    if (step < RuntStormDropSpacing) step = RuntStormDropSpacing;
    latest = runt_storm_all_latest[n - 1] + step;

    // Fewest drops of a holding class, with the f smallest classes emptied
    fewest = 0;
    emptied = 0;
    for (int f = 0; f < holders && emptied <= n; f++) begin
      share = (n - emptied) / (holders - f);
      if (share > runt_storm_counts[f] - 1) share = runt_storm_counts[f] - 1;
      if (share > fewest) fewest = share;
      emptied += runt_storm_counts[f];
    end
    spread = RuntStormDropSpacing * n + (RuntStormJudgeLimit - RuntStormDropSpacing) * fewest;
    if (spread < latest) latest = spread;
    runt_storm_all_latest.push_back(latest);
  end
endfunction

// Counts ascending and cells descending, by hand because Icarus has no sort method
function automatic void runt_storm_order();
  int held;
  for (int i = 1; i < runt_storm_counts.size(); i++)
    for (int k = i; k > 0 && runt_storm_counts[k - 1] > runt_storm_counts[k]; k--) begin
      held = runt_storm_counts[k];
      runt_storm_counts[k] = runt_storm_counts[k - 1];
      runt_storm_counts[k - 1] = held;
    end
  for (int i = 1; i < runt_storm_doomed_cells.size(); i++)
    for (int k = i; k > 0 && runt_storm_doomed_cells[k - 1] < runt_storm_doomed_cells[k]; k--) begin
      held = runt_storm_doomed_cells[k];
      runt_storm_doomed_cells[k] = runt_storm_doomed_cells[k - 1];
      runt_storm_doomed_cells[k - 1] = held;
    end
endfunction

// Cells that a FREE_CELLS read in access cycle `access` may still miss, taking the largest frames
// for the drops whose latest sample leaves them open
function automatic int runt_storm_open_cells(input longint access, input longint first_sample);
  int certain;
  int cells;
  certain = 0;
  while (certain < runt_storm_all_latest.size() &&
         first_sample + runt_storm_all_latest[certain] + RuntStormCellBound + 4 <= access) certain++;
  cells = 0;
  for (int i = 0; i < runt_storm_doomed_cells.size() - certain; i++) cells += runt_storm_doomed_cells[i];
  return cells;
endfunction

// Class 7 drops whose latest sample plus delay is at most access
function automatic int runt_storm_top_certain(input longint access, input longint first_sample,
                                              input int frames, input longint delay);
  int certain = 0;
  while (certain < frames && first_sample + (RuntStormJudgeLimit + 1) * certain + delay <= access) certain++;
  return certain;
endfunction

// Drops with a sample before cycle access, at two cycles apart from t0 on
function automatic int runt_storm_possible(input longint access, input longint first_sample, input int drops);
  longint possible = 0;
  if (access > first_sample) possible = (access - first_sample - 1) / RuntStormDropSpacing + 1;
  if (possible > drops) possible = drops;
  return int'(possible);
endfunction

// Cells that a FREE_CELLS read in access cycle `access` must still miss, taking the smallest frames
// for the drops that may have been sampled before it
function automatic int runt_storm_kept_cells(input longint access, input longint first_sample);
  int possible;
  int cells;
  possible = runt_storm_possible(access, first_sample, runt_storm_doomed_cells.size());
  cells = 0;
  for (int i = possible; i < runt_storm_doomed_cells.size(); i++) cells += runt_storm_doomed_cells[i];
  return cells;
endfunction

function automatic int runt_storm_cells(input int length);
  return (length + 127) / 128;
endfunction

// Cells the monitor sees held in every class, less the long preemptable frame while the monitor
// keeps it open. The block frees that frame by the rule of a discarded remainder instead.
function automatic int runt_storm_other_cells(input int long_cells);
  int cells = 0;
  for (int c = 0; c < ClassCount; c++) cells += u_monitors.held[c];
  if (u_monitors.frame_open[1] && u_monitors.frame_class[1] == RuntStormPreempt &&
      u_monitors.frame_cells[1] == long_cells) cells -= long_cells;
  return cells;
endfunction

// Runts back to back, two-word frames of 5 to 8 bytes and single start words, ending on a
// two-word frame so that no start is left open
function automatic void runt_storm_burst(input int runts);
  for (int i = 0; i < runts; i++)
    if (i == runts - 1 || $urandom_range(0, 1) == 0)
      runt_storm_short_tags.push_back(fabric_frame($urandom_range(0, 6), $urandom_range(5, 8), $urandom));
    else
      runt_storm_start_tags.push_back(fabric_frame_opt($urandom_range(0, 6), 64, $urandom, runt_storm_one_word));
endfunction

// ROUND
task automatic runt_storm_round(input int frames, input int lead, input int gap,
                                input string what);
  longint base_ns;
  longint change_ns;
  longint hold_cycle;
  longint first_sample;
  longint last_read;
  longint access;
  longint drops_seen_until;
  longint final_word;
  longint held_cleared;
  longint top_worst;
  longint span;
  int     total;
  int     long_cells;
  int     kind;
  int     read_kind;
  int     read_snapshot;
  int     snapshot;
  int     seen;
  int     data;
  int     value;
  int     other_high;
  int     lower;
  int     upper;
  int     drops;
  int     pool_margin;
  int     pool_late;
  int     pool_early;
  int     held_late;
  int     held_early;
  int     count_late;
  int     count_early;
  int     rate_late;
  int     densest_drops;
  longint densest_span;
  int     idle;
  int     swap;
  int     kind_next;
  int     length;
  int     cls;
  int     express_done;
  int     preempt_done;
  int     from_fragment;
  string  pool_first;
  string  pool_early_first;
  string  held_first;
  string  held_early_first;
  string  count_first;
  string  rate_first;
  int unsigned long_tag;

  mac_ready_always();
  mac_set_rate(3);
  for (int c = 0; c < ClassCount; c++) set_mode_preemptable(c, ModeGated, c == RuntStormPreempt);
  runt_storm_one_word = fabric_opt_none();
  runt_storm_one_word.abort_after_words = 1;
  runt_storm_doomed_cells.delete();
  runt_storm_kind_posted.delete();
  runt_storm_snapshot_posted.delete();
  runt_storm_items.delete();
  runt_storm_doomed_tags.delete();
  runt_storm_send_tags.delete();
  runt_storm_short_tags.delete();
  runt_storm_start_tags.delete();

  // LIST A
  // Classes 5 and 6 open, then class 6 alone under a hold, and the entry that opens every class
  // never runs because list C takes over in the held entry.
  gate_wait_unlocked({what, ", before list A"});
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(3, RuntStormReleaseNs + RuntStormHoldNs + RuntStormOpenNs, 0, base_ns);
  gate_entry(0, 8'h60, RuntStormReleaseNs, OpRelease);
  gate_entry(1, 8'h40, RuntStormHoldNs, OpHold);
  gate_entry(2, 8'hFF, RuntStormOpenNs, OpRelease);
  gate_change_at(base_ns, {what, ", list A"});
  gate_wait_unlocked({what, ", list A"});
  if (gate_now_ns() >= base_ns + 10000) tb_error({what, ": list A installed too late to store the frames"});

  // FRAMES OF THE SIX CLOSED CLASSES
  for (int i = 0; i < frames; i++)
    for (int c = ClassCount - 1; c >= 0; c--)
      if (RuntStormDroppers[c]) begin
        runt_storm_doomed_tags.push_back(fabric_frame(c, $urandom_range(110, 128), $urandom));
        runt_storm_doomed_cells.push_back(1);
      end

  // LIST C
  change_ns = base_ns + RuntStormChangeOffsetNs;
  gate_list(4, RuntStormCycleNs, 0, change_ns);
  gate_entry(0, 8'hFF, RuntStormAllOpenNs);
  gate_entry(1, 8'h60, RuntStormBothOpenNs);
  gate_entry(2, 8'h20, RuntStormExpressOpenNs);
  gate_entry(3, 8'h00, RuntStormCycleNs - RuntStormAllOpenNs - RuntStormBothOpenNs - RuntStormExpressOpenNs);
  gate_change_at(change_ns, {what, ", list C"});
  first_sample = gate_sample_cycle(change_ns);
  tb_info($sformatf("%s: first sample t0 of list C in cycle %0d", what, first_sample));

  // LONG PREEMPTABLE FRAME CUT BY THE HOLD
  // Stored so that it has sent about 700 bytes when the hold starts. The remainder then waits
  // under the hold up to the change, where a 200 ns window can take no legal fragment of it.
  hold_cycle = gate_cycle_of((base_ns + RuntStormReleaseNs) * 1000);
  if (u_monitors.cycle > hold_cycle - RuntStormLongLead - RuntStormLongBytes / 4 - 8 || fabric_pending() > 0)
    tb_error({what, ": test setup, the fabric is not free for the long frame"});
  gate_wait_cycle(hold_cycle - RuntStormLongLead - RuntStormLongBytes / 4);
  from_fragment = frag_total();
  long_tag = fabric_frame(RuntStormPreempt, RuntStormLongBytes, $urandom);
  long_cells = runt_storm_cells(RuntStormLongBytes);
  gate_wait_cycle(hold_cycle + 100);
  if (!u_mac.preempted_open || u_mac.preempt_tag != long_tag)
    tb_error({what, ": test setup, the long frame is not waiting as a remainder under the hold"});

  // FRAMES OF CLASSES 5 AND 6 UNDER THE HOLD
  for (int i = 0; i < RuntStormExpressDoomed; i++) begin
    length = $urandom_range(760, 1000);
    runt_storm_doomed_tags.push_back(fabric_frame(RuntStormExpress, length, $urandom));
    runt_storm_doomed_cells.push_back(runt_storm_cells(length));
  end
  for (int i = 0; i < RuntStormPreemptDoomed; i++) begin
    length = $urandom_range(240, 300);
    runt_storm_doomed_tags.push_back(fabric_frame(RuntStormPreempt, length, $urandom));
    runt_storm_doomed_cells.push_back(runt_storm_cells(length));
  end

  // BOUNDS OF THE ROUND
  runt_storm_counts.delete();
  runt_storm_counts.push_back(RuntStormExpressDoomed);
  runt_storm_counts.push_back(RuntStormPreemptDoomed);
  for (int c = 0; c < ClassCount; c++) if (RuntStormDroppers[c]) runt_storm_counts.push_back(frames);
  runt_storm_order();
  total = runt_storm_doomed_tags.size();
  runt_storm_bounds();
  last_read = first_sample + runt_storm_all_latest[total - 1] + RuntStormCellBound + 20;

  // ITEMS FOR THE FABRIC
  for (int i = RuntStormLeadPairs; i < RuntStormExpressSends; i++) runt_storm_items.push_back(RuntStormItemExpress);
  for (int i = RuntStormLeadPairs; i < RuntStormPreemptSends; i++) runt_storm_items.push_back(RuntStormItemPreempt);
  for (int i = 0; i < RuntStormBursts; i++) runt_storm_items.push_back(RuntStormItemBurst);
  for (int i = runt_storm_items.size() - 1; i > 0; i--) begin
    swap = $urandom_range(0, i);
    kind = runt_storm_items[i];
    runt_storm_items[i] = runt_storm_items[swap];
    runt_storm_items[swap] = kind;
  end
  runt_storm_items.push_back(RuntStormItemBurst);
  for (int i = 0; i < RuntStormLeadPairs; i++) begin
    runt_storm_items.push_front(RuntStormItemExpress);
    runt_storm_items.push_front(RuntStormItemPreempt);
  end

  // STORM
  // FREE_CELLS, CELLS_HELD of class 7 and the eight DROP_NOWINDOW counters are read in turn, back
  // to back. Sender frames and runts go to the fabric from `lead` cycles before t0.
  fabric_wait_idle();
  if (u_monitors.cycle > first_sample - lead || lead < RuntStormReadLead + RuntStormHistory)
    tb_error({what, ": test setup, the change time came too early for the storm"});
  gate_wait_cycle(first_sample - lead);
  apb_wait_idle();
  seen = u_apb.completed;
  kind = 0;
  snapshot = 0;
  idle = 0;
  held_cleared = -1;
  top_worst = -1;
  pool_margin = CellCount;
  pool_late = 0;
  pool_early = 0;
  held_late = 0;
  held_early = 0;
  count_late = 0;
  count_early = 0;
  for (int s = 0; s < RuntStormSnapshots; s++) begin
    runt_storm_snap_low[s] = -1;
    runt_storm_snap_high[s] = -1;
    runt_storm_snap_reads[s] = 0;
    runt_storm_snap_sum[s] = 0;
  end
  while (u_monitors.cycle < last_read || seen < u_apb.posted || runt_storm_items.size() > 0) begin
    if (u_monitors.cycle >= first_sample - RuntStormReadLead && u_monitors.cycle < last_read &&
        u_apb.posted - u_apb.completed < 2 && snapshot < RuntStormSnapshots) begin
      if (kind == 0) void'(u_apb.post(1'b0, RegFreeCells, '0, 4'h0, 1'b0, 1'b0));
      else if (kind == 1) void'(u_apb.post(1'b0, class_register(7, RegCellsHeld), '0, 4'h0, 1'b0, 1'b0));
      else void'(u_apb.post(1'b0, class_register(kind - 2, RegDropNowindow), '0, 4'h0, 1'b0, 1'b0));
      runt_storm_kind_posted.push_back(kind);
      runt_storm_snapshot_posted.push_back(snapshot);
      kind++;
      if (kind == RuntStormReadKinds) begin
        kind = 0;
        snapshot++;
      end
    end

    // Fabric items
    if (u_monitors.cycle >= first_sample - lead && runt_storm_items.size() > 0 && fabric_pending() == 0) begin
      if (idle > 0) idle--;
      else begin
        kind_next = runt_storm_items.pop_front();
        case (kind_next)
          RuntStormItemExpress: runt_storm_send_tags.push_back(fabric_frame(RuntStormExpress, $urandom_range(60, 300), $urandom));
          RuntStormItemPreempt: runt_storm_send_tags.push_back(fabric_frame(RuntStormPreempt, $urandom_range(60, 160), $urandom));
          default: runt_storm_burst($urandom_range(8, 16));
        endcase
        idle = $urandom_range(0, gap);
      end
    end

    gate_tick();
    runt_storm_other_history[u_monitors.cycle % RuntStormHistory] = runt_storm_other_cells(long_cells);
    if (u_apb.completed == seen) continue;
    seen++;
    access = u_monitors.last_apb_cycle;
    data = int'(u_apb.result_data[seen % 256]);
    read_kind = runt_storm_kind_posted.pop_front();
    read_snapshot = runt_storm_snapshot_posted.pop_front();

    // Free pool
    // Cells of sender frames, runts and frames in reception come from the monitor over the
    // cycles that the read may or may not count.
    if (read_kind == 0) begin
      other_high = 0;
      for (longint k = access - 4; k < access; k++)
        if (runt_storm_other_history[k % RuntStormHistory] > other_high) other_high = runt_storm_other_history[k % RuntStormHistory];
      lower = CellCount - runt_storm_open_cells(access, first_sample) - other_high;

      // The remainder is discarded in t0 + 2 and its cells are free in t0 + 3
      if (access <= first_sample + 6) lower -= long_cells;
      if (access >= first_sample + RuntStormCellBound + 4 && data - lower < pool_margin) pool_margin = data - lower;
      if (data < lower) begin
        if (pool_late == 0)
          pool_first = $sformatf("FREE_CELLS reads %0d in cycle t0 + %0d with up to %0d cells in other frames, at least %0d allowed",
                                 data, access - first_sample, other_high, lower);
        pool_late++;
      end

      // Other frames may hold no cells at all, and the remainder's cells return in t0 + 3
      upper = CellCount - runt_storm_kept_cells(access, first_sample);
      if (access <= first_sample + 3) upper -= long_cells;
      if (data > upper) begin
        if (pool_early == 0)
          pool_early_first = $sformatf("FREE_CELLS reads %0d in cycle t0 + %0d, at most %0d allowed",
                                       data, access - first_sample, upper);
        pool_early++;
      end

    // Class 7 cells
    end else if (read_kind == 1) begin
      upper = frames - runt_storm_top_certain(access, first_sample, frames, RuntStormCellBound + 4);
      if (data > upper) begin
        if (held_late == 0)
          held_first = $sformatf("CELLS_HELD of class 7 reads %0d in cycle t0 + %0d, at most %0d allowed",
                                 data, access - first_sample, upper);
        held_late++;
      end
      lower = frames - runt_storm_possible(access, first_sample, frames);
      if (data < lower) begin
        if (held_early == 0)
          held_early_first = $sformatf("CELLS_HELD of class 7 reads %0d in cycle t0 + %0d, at least %0d allowed",
                                       data, access - first_sample, lower);
        held_early++;
      end
      if (data == 0 && held_cleared < 0) held_cleared = access;

    // Drop counters
    end else begin
      cls = read_kind - 2;
      value = data - runt_storm_nowindow[cls];
      if (runt_storm_snap_low[read_snapshot] < 0 || access < runt_storm_snap_low[read_snapshot])
        runt_storm_snap_low[read_snapshot] = access;
      if (access > runt_storm_snap_high[read_snapshot]) runt_storm_snap_high[read_snapshot] = access;
      runt_storm_snap_reads[read_snapshot]++;
      runt_storm_snap_sum[read_snapshot] += value;
      if (access <= first_sample && value != 0) begin
        if (count_early == 0)
          count_first = $sformatf("DROP_NOWINDOW of class %0d counts %0d drops in cycle t0 + %0d, before any drop can be counted",
                                  cls, value, access - first_sample);
        count_early++;
      end
      if (cls == 7) begin
        lower = runt_storm_top_certain(access, first_sample, frames, 1 + RuntStormCountLag);
        upper = runt_storm_possible(access, first_sample, frames);
        if (value < lower) begin
          if (count_late == 0)
            count_first = $sformatf("DROP_NOWINDOW of class 7 counts %0d drops in cycle t0 + %0d, at least %0d required",
                                    value, access - first_sample, lower);
          count_late++;
        end
        if (value > upper) begin
          if (count_early == 0)
            count_first = $sformatf("DROP_NOWINDOW of class 7 counts %0d drops in cycle t0 + %0d, at most %0d possible",
                                    value, access - first_sample, upper);
          count_early++;
        end
        if (value < frames && access - first_sample - (RuntStormJudgeLimit + 1) * value > top_worst)
          top_worst = access - first_sample - (RuntStormJudgeLimit + 1) * value;
      end
    end
  end
  if (pool_late > 0) tb_error($sformatf("%s: %s, and %0d reads in all under the bound", what, pool_first, pool_late));
  if (pool_early > 0)
    tb_error($sformatf("%s: %s, and %0d reads in all over the bound", what, pool_early_first, pool_early));
  if (held_late > 0) tb_error($sformatf("%s: %s, and %0d reads in all over the bound", what, held_first, held_late));
  if (held_early > 0)
    tb_error($sformatf("%s: %s, and %0d reads in all under the bound", what, held_early_first, held_early));
  if (count_late + count_early > 0)
    tb_error($sformatf("%s: %s, and %0d counter reads in all outside the bounds", what, count_first,
                       count_late + count_early));

  // DROP SPACING
  // Every pair of complete snapshots. The drops that the counters add between them were sampled
  // from 4 cycles before the first read of the earlier one to the last read of the later one.
  rate_late = 0;
  densest_drops = 0;
  densest_span = 1;
  drops_seen_until = -1;
  for (int s = 0; s < snapshot; s++) begin
    if (runt_storm_snap_reads[s] != ClassCount) continue;
    if (runt_storm_snap_sum[s] < total && runt_storm_snap_low[s] - RuntStormCountLag > drops_seen_until)
      drops_seen_until = runt_storm_snap_low[s] - RuntStormCountLag;
    for (int later = s + 1; later < snapshot; later++) begin
      if (runt_storm_snap_reads[later] != ClassCount) continue;
      drops = runt_storm_snap_sum[later] - runt_storm_snap_sum[s];
      span = runt_storm_snap_high[later] - runt_storm_snap_low[s] + RuntStormCountLag;
      if (longint'(drops) * densest_span > longint'(densest_drops) * span) begin
        densest_drops = drops;
        densest_span = span;
      end
      if (longint'(drops) > (span + 1) / 2) begin
        if (rate_late == 0)
          rate_first = $sformatf("%0d drops counted between reads in t0 + %0d and t0 + %0d, at most %0d in %0d samples without two in a row",
                                 drops, runt_storm_snap_low[s] - first_sample,
                                 runt_storm_snap_high[later] - first_sample, (span + 1) / 2, span);
        rate_late++;
      end
    end
  end
  if (rate_late > 0) tb_error($sformatf("%s: %s, and %0d snapshot pairs in all over the bound", what, rate_first, rate_late));
  if (drops_seen_until < first_sample) tb_error({what, ": no complete counter snapshot while drops were pending"});

  // FRAMES OF BOTH PATHS DURING THE DROPS
  wait_drain(DrainTimeoutCycles);
  express_done = 0;
  preempt_done = 0;
  for (int k = from_fragment; k < frag_total(); k++) begin
    final_word = frag_port(k) + (frag_bytes(k) + 3) / 4 - 1;
    if (final_word < first_sample || final_word > drops_seen_until) continue;
    if (frag_express(k)) express_done++;
    else preempt_done++;
  end
  if (express_done == 0 || preempt_done == 0)
    tb_error($sformatf("%s: test setup, %0d express and %0d preemptable fragments ended while heads were still being dropped",
                       what, express_done, preempt_done));

  $display("MEASURED drop_storm_runts: %s, %0d drops, class 7 empty from t0 + %0d (bound %0d), latest read missing class 7 drop k at t0 + 13k + %0d (bound %0d)",
           what, total, held_cleared - first_sample,
           (RuntStormJudgeLimit + 1) * (frames - 1) + RuntStormCellBound + 4, top_worst, RuntStormCountLag);
  $display("MEASURED drop_storm_runts: %s, tightest FREE_CELLS margin %0d cells, densest drops %0d in %0d samples, drops counted up to t0 + %0d, %0d express and %0d preemptable fragments ended in the storm",
           what, pool_margin, densest_drops, densest_span, drops_seen_until - first_sample,
           express_done, preempt_done);

  // FATES AND COUNTS
  foreach (runt_storm_doomed_tags[i])
    expect_equal($sformatf("%s, frame %0d that fits no window, fate", what, i), model_fate(runt_storm_doomed_tags[i]), FateDropUnfit);
  expect_equal($sformatf("%s, long preemptable frame, fate", what), model_fate(long_tag), FateDiscarded);
  foreach (runt_storm_send_tags[i])
    expect_equal($sformatf("%s, sender frame %0d fate", what, i), model_fate(runt_storm_send_tags[i]), FateLeft);
  foreach (runt_storm_short_tags[i])
    expect_equal($sformatf("%s, two-word runt %0d fate", what, i), model_fate(runt_storm_short_tags[i]), FateDropShort);
  foreach (runt_storm_start_tags[i])
    expect_equal($sformatf("%s, one-word runt %0d fate", what, i), model_fate(runt_storm_start_tags[i]), FateDropAborted);
  runt_storm_remainders++;
  for (int c = 0; c < ClassCount; c++) begin
    if (RuntStormDroppers[c]) runt_storm_nowindow[c] += frames;
    if (c == RuntStormExpress) runt_storm_nowindow[c] += RuntStormExpressDoomed;
    if (c == RuntStormPreempt) runt_storm_nowindow[c] += RuntStormPreemptDoomed;
    expect_read(class_register(c, RegDropNowindow), 32'(runt_storm_nowindow[c]),
                $sformatf("%s, DROP_NOWINDOW of class %0d", what, c));
    expect_read(class_register(c, RegDropRemainder), c == RuntStormPreempt ? 32'(runt_storm_remainders) : 32'd0,
                $sformatf("%s, DROP_REMAINDER of class %0d", what, c));
  end
endtask

task automatic test_drop_storm_runts();
  int rounds;
  if (!$value$plusargs("rounds=%d", rounds) || rounds > RuntStormRounds) rounds = RuntStormRounds;
  tb_set_budget(1500000);
  gate_start_clock();
  for (int c = 0; c < ClassCount; c++) runt_storm_nowindow[c] = 0;
  runt_storm_remainders = 0;
  preemption_on(RuntStormFragSize);
  for (int round = 0; round < rounds; round++)
    runt_storm_round(40 + 6 * round, 150 + 60 * round, round % 3,
                     $sformatf("round %0d", round));
  gate_release_all();
  finish_test();
endtask
