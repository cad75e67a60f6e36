`timescale 1ps / 1ps

package tul_tb_gate_model_pkg;
  import tul_tb_pkg::*;

  // CONSTANTS
  localparam int     GateListDepth   = 1024;
  localparam longint NeverPs         = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint CompileBoundNs  = 66000;
  localparam longint StepThresholdPs = 8000;
  localparam longint LeadPs          = TxLeadCycles * ClockPs;
  localparam longint ChangeMarginNs  = 18592;  // 2,048 bytes at 1 Gb/s plus the list load
  localparam longint SwapMarginPs    = 16800000 + LeadPs + 3 * ClockPs;  // swap lead, 2 cycles ahead of the sample
  localparam int     SegmentDepth    = 4096;
  localparam int     DeferDepth      = 4096;
  localparam int     WalkLimit       = 8192;
  localparam longint StepCancelCycles = 26;  // planned starts cancelled after a step
  localparam int     StepSwapCycles   = 16;  // from the step to the cycle after S
  localparam longint AdvanceLowFrac   = 209460;  // 1588 input changes, 2^-16 ns
  localparam longint AdvanceHighFrac  = 209971;
  localparam longint StepAboveFrac    = 734003;
  localparam longint FracPerSec       = 64'd1000000000 * 65536;

  // HEAD DROP VERDICTS
  localparam int     VerdictKeep = 0;
  localparam int     VerdictDrop = 1;
  localparam int     VerdictOpen = 2;
  localparam longint DoubtPs     = 100 * ClockPs;
  localparam longint DropMarginPs = 3300;  // window margin of the head drop
  localparam longint DoubtCycles = StepSwapCycles + 100;

  // Lists: the one before the last change, the operational one and the pending one
  localparam int SlotPrevious = 0;
  localparam int SlotOper     = 1;
  localparam int SlotPending  = 2;

  // ADMIN SHADOW
  logic [9:0]  admin_ctrl     [GateListDepth];
  longint      admin_interval [GateListDepth];
  bit          admin_written  [GateListDepth];
  int          admin_length;
  longint      admin_cycle_ns;
  longint      admin_ext_ns;
  longint      admin_base_nsec;
  longint      admin_base_sec;

  // LISTS
  bit          list_valid    [3];
  longint      list_base     [3];  // ps
  longint      list_cycle    [3];
  longint      list_ext      [3];
  longint      list_start    [3];  // instant the list took effect
  longint      list_published [3];  // sample instant by which the change to this list was published
  int          list_length   [3];
  logic [9:0]  list_ctrl     [3][GateListDepth];
  longint      list_interval [3][GateListDepth];

  // PENDING CHANGE
  bit          pending_known;
  longint      pending_write_ps;
  longint      pending_write_cycle;
  longint      pending_max_frame;
  longint      register_change_ns;  // CHANGE_TIME as last known, -1 if unknown
  bit          lock_free;        // no change between its swap and the end of its copy-back
  // A test that writes around the earlier lock of a cycle that the pending change extends sets
  // where that lock may begin, because the model does not predict it.
  longint      early_lock_ps;
  int          step_swap_left;   // cycles until a swap made by a step shows in STATUS

  // CONFIGURATION
  bit          gate_enabled;
  logic [7:0]  admin_gates;
  logic [7:0]  early_gates;  // held from enabling until the first list
  int          class_mode [ClassCount];
  longint      gated_since [ClassCount];  // cycle of the write that made the class gated

  // TIME SEGMENTS
  // The time of day is a line of 3.2 ns per cycle between discontinuities.
  longint      segment_cycle [SegmentDepth];
  longint      segment_ps    [SegmentDepth];
  int          segment_count;
  longint      step_cycle    [SegmentDepth];
  bit          step_listed   [SegmentDepth];  // the list was enabled at the step
  longint      step_slack    [SegmentDepth];  // ps a byte may stray after an adjustment, -1 for a step
  int          step_count;
  logic [47:0] input_sec;
  logic [29:0] input_nsec;
  logic [15:0] input_frac;
  bit          input_seen;

  // DEFERRED CHECKS
  // Fragments whose instants may fall after a change time not yet read back
  int          defer_class    [DeferDepth];
  longint      defer_instant  [DeferDepth];
  longint      defer_port     [DeferDepth];
  longint      defer_bytes    [DeferDepth];
  longint      defer_byte_ps  [DeferDepth];
  bit          defer_fit      [DeferDepth];
  longint      defer_cycle    [DeferDepth];
  int          defer_count;

  // RESULTS
  int unsigned fragments_checked;
  int unsigned fits_checked;
  int unsigned changes_taken;
  int unsigned cancels_seen;
  int unsigned steps_seen;
  int unsigned adjustments_seen;
  int unsigned step_exempt;      // fragments on the wire at a step or started right after one
  int unsigned mode_exempt;      // fragments selected before their class became gated
  int unsigned entries_run;
  int unsigned either_reading;   // fragments kept only by the cut reading of a late extension
  bit          cut_reading;  // the cycle that contains the change time is cut, none is extended
  longint      entry_end_ps;     // end of the entry in force, 0 to look it up again
  longint      promoted_cycle;   // cycle of the last swap
  longint      tick_cycle;

  // Heads the reference model took as dropped after leaving the verdict open, for the port monitor
  int          resolved_class [$];
  logic [31:0] resolved_tag   [$];

  // RESET
  function automatic void gm_reset();
    for (int s = 0; s < 3; s++) list_valid[s] = 1'b0;
    for (int i = 0; i < GateListDepth; i++) admin_written[i] = 1'b0;
    admin_length    = 1;
    admin_cycle_ns  = 1000000;
    admin_ext_ns    = 0;
    admin_base_nsec = 0;
    admin_base_sec  = 0;
    pending_known   = 1'b0;
    register_change_ns = 0;
    lock_free       = 1'b1;
    early_lock_ps   = NeverPs;
    step_swap_left  = 0;
    gate_enabled    = 1'b0;
    admin_gates     = 8'hFF;
    early_gates     = 8'hFF;
    for (int c = 0; c < ClassCount; c++) begin
      class_mode[c]  = 0;
      gated_since[c] = -1000000;
    end
    defer_count = 0;
  endfunction

  function automatic void gm_init();
    segment_count     = 0;
    step_count        = 0;
    fragments_checked = 0;
    fits_checked      = 0;
    changes_taken     = 0;
    cancels_seen      = 0;
    steps_seen        = 0;
    adjustments_seen  = 0;
    input_seen        = 1'b0;
    step_exempt       = 0;
    mode_exempt       = 0;
    entries_run       = 0;
    either_reading    = 0;
    cut_reading       = 1'b0;
    entry_end_ps      = 0;
    promoted_cycle    = -1000000;
    tick_cycle        = 0;
    resolved_class.delete();
    resolved_tag.delete();
    gm_reset();
  endfunction

  // TIME OF DAY
  function automatic longint ptp_ps(input logic [47:0] sec, input logic [29:0] nsec,
                                    input logic [15:0] frac);
    return (longint'(sec) * 64'd1000000000 + longint'(nsec)) * 1000 +
           ((longint'(frac) * 1000 + 32768) >>> 16);
  endfunction

  function automatic longint gm_time_at(input longint at_cycle);
    int s;
    if (segment_count == 0) return 0;
    s = segment_count - 1;
    while (s > 0 && segment_cycle[s] > at_cycle) s--;
    return segment_ps[s] + (at_cycle - segment_cycle[s]) * ClockPs;
  endfunction

  // First cycle at or after `from_cycle` whose time of day is at least `instant`
  function automatic longint gm_cycle_of(input longint instant);
    longint base;
    base = segment_cycle[segment_count - 1];
    return base + (instant - segment_ps[segment_count - 1] + ClockPs - 1) / ClockPs;
  endfunction

  function automatic bit step_between(input longint from_cycle, input longint to_cycle);
    for (int s = step_count - 1; s >= 0; s--) begin
      if (step_cycle[s] > from_cycle && step_cycle[s] <= to_cycle) return 1'b1;
      if (step_cycle[s] <= from_cycle) return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic longint gm_last_step();
    return step_count > 0 ? step_cycle[step_count - 1] : -1000000;
  endfunction

  // Largest stray that the changes in (from_cycle, to_cycle] allow a byte on the wire, -1 after a step
  function automatic longint change_slack(input longint from_cycle, input longint to_cycle);
    longint slack = 0;
    for (int s = step_count - 1; s >= 0; s--) begin
      if (step_cycle[s] <= from_cycle) break;
      if (step_cycle[s] <= to_cycle) begin
        if (step_slack[s] < 0) return -1;
        slack += step_slack[s];
      end
    end
    return slack;
  endfunction

  // Change of the 1588 inputs since the last call, in 2^-16 ns
  function automatic longint gm_input_change(input logic [47:0] sec, input logic [29:0] nsec,
                                             input logic [15:0] frac);
    longint change;
    change = 209715;
    if (input_seen)
      change = (longint'(sec) - longint'(input_sec)) * FracPerSec +
               (longint'(nsec) - longint'(input_nsec)) * 65536 + longint'(frac) - longint'(input_frac);
    input_sec  = sec;
    input_nsec = nsec;
    input_frac = frac;
    input_seen = 1'b1;
    return change;
  endfunction

  // A step or an adjustment with the list enabled cancels every planned start from the next cycle to 26 cycles on
  function automatic bit gm_start_cancelled(input longint at_cycle);
    for (int s = step_count - 1; s >= 0; s--) begin
      if (step_cycle[s] < at_cycle - StepCancelCycles) return 1'b0;
      if (step_cycle[s] < at_cycle && step_listed[s]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // FOLLOWING THE LIST
  function automatic bit follows_list(input int cls);
    return gate_enabled && class_mode[cls] >= 2 && class_mode[cls] <= 4;
  endfunction

  // LIST LOOKUP
  // Icarus has no output arguments on functions, so the lookups leave their second results here.
  longint      found_start;
  longint      found_length;
  longint      found_from;
  longint      found_stop;
  longint      found_boundary;

  // End of a list: the start of the one that replaced it, or never
  function automatic longint list_end(input int slot);
    if (slot == SlotPrevious) return list_start[SlotOper];
    if (slot == SlotOper && list_valid[SlotPending] && pending_known) return list_start[SlotPending];
    return NeverPs;
  endfunction

  function automatic int slot_at(input longint t);
    if (list_valid[SlotPending] && pending_known && t >= list_start[SlotPending]) return SlotPending;
    if (list_valid[SlotOper] && t >= list_start[SlotOper]) return SlotOper;
    if (list_valid[SlotPrevious] && t >= list_start[SlotPrevious]) return SlotPrevious;
    return -1;
  endfunction

  function automatic longint floor_div(input longint a, input longint b);
    if (a >= 0) return a / b;
    return -((-a + b - 1) / b);
  endfunction

  // Cycle of `slot` that contains t. A change time E that falls within the cycle-time extension
  // after a nominal cycle end stretches the cycle before it up to E, any other E cuts its cycle.
  function automatic void cycle_at(input int slot, input longint t);
    longint start;
    longint length;
    longint base;
    longint period;
    longint finish;
    longint stretched;
    base   = list_base[slot];
    period = list_cycle[slot];
    start  = base + floor_div(t - base, period) * period;
    length = period;
    finish = list_end(slot);
    found_start  = start;
    found_length = length;
    if (finish == NeverPs) return;
    if (cut_reading) stretched = base + floor_div(finish - 1 - base, period) * period;
    else stretched = base + (floor_div(finish - period - list_ext[slot] - base + period - 1, period)) * period;
    if (stretched < list_start[slot]) stretched = list_start[slot];
    if (t >= stretched) begin
      found_start  = stretched;
      found_length = finish - stretched;
    end
  endfunction

  // Entry in force at offset `offset` of a cycle of `length`, with its window in the cycle. The
  // entry that reaches the cycle time is the last one of the cycle, also when the cycle is
  // stretched by a change in its extension.
  function automatic int entry_at(input int slot, input longint offset, input longint length);
    longint acc;
    longint stop;
    acc = 0;
    for (int i = 0; i < list_length[slot]; i++) begin
      stop = acc + list_interval[slot][i];
      if (i == list_length[slot] - 1 || stop >= list_cycle[slot] || stop > length) stop = length;
      if (offset < stop) begin
        found_from = acc;
        found_stop = stop;
        return i;
      end
      acc = stop;
    end
    found_from = acc;
    found_stop = length;
    return list_length[slot] - 1;
  endfunction

  // Gate of `cls` at t, and the instant the state next may change
  function automatic bit gate_at(input int cls, input longint t);
    int     slot;
    int     entry;
    found_boundary = NeverPs;
    if (!follows_list(cls)) return 1'b1;
    slot = slot_at(t);
    if (slot < 0) begin
      // before the first list the classes keep ADMIN_GATE_STATES of the moment of enabling
      if (list_valid[SlotPending] && pending_known) found_boundary = list_start[SlotPending];
      else if (list_valid[SlotOper]) found_boundary = list_start[SlotOper];
      return early_gates[cls];
    end
    cycle_at(slot, t);
    entry = entry_at(slot, t - found_start, found_length);
    found_boundary = found_start + found_stop;
    return list_ctrl[slot][entry][cls];
  endfunction

  function automatic bit gm_open(input int cls, input longint t);
    return gate_at(cls, t);
  endfunction

  // First instant at or after t at which the gate of `cls` is closed
  function automatic longint gm_close_after(input int cls, input longint t);
    longint now;
    now = t;
    for (int k = 0; k < WalkLimit; k++) begin
      if (!gate_at(cls, now)) return now;
      if (found_boundary == NeverPs) return NeverPs;
      now = found_boundary;
      if (now - t > 4 * longest_cycle() + 64'd4000000) return NeverPs;
    end
    return NeverPs;
  endfunction

  // First instant at or after t at which the gate of `cls` is open
  function automatic longint gm_open_after(input int cls, input longint t);
    longint now;
    now = t;
    for (int k = 0; k < WalkLimit; k++) begin
      if (gate_at(cls, now)) return now;
      if (found_boundary == NeverPs) return NeverPs;
      now = found_boundary;
    end
    return NeverPs;
  endfunction

  function automatic longint longest_cycle();
    longint result;
    result = 0;
    for (int s = 0; s < 3; s++) if (list_valid[s] && list_cycle[s] + list_ext[s] > result)
      result = list_cycle[s] + list_ext[s];
    return result;
  endfunction

  // First instant on the grid origin + k x 3.2 ns, at or after `from`, at which the gate of `cls`
  // is open and stays open for `need` ps
  function automatic longint gm_first_fit(input int cls, input longint from, input longint need,
                                          input longint origin);
    longint now;
    longint grid;
    longint close;
    now = from;
    for (int k = 0; k < WalkLimit; k++) begin
      now = gm_open_after(cls, now);
      if (now == NeverPs) return NeverPs;
      grid = origin + floor_div(now - origin + ClockPs - 1, ClockPs) * ClockPs;
      if (!gm_open(cls, grid)) begin
        now = grid;
        continue;
      end
      close = gm_close_after(cls, grid);
      if (close == NeverPs || close - grid >= need) return grid;
      now = close;
    end
    return NeverPs;
  endfunction

  // Hold state of every entry, carried cyclically from the last hold or release entry. Entries
  // after the one that reaches the cycle time never run, so they carry nothing.
  bit          entry_held [GateListDepth];

  function automatic void find_holds(input int slot);
    bit     state;
    longint acc;
    state = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      acc = 0;
      for (int i = 0; i < list_length[slot]; i++) begin
        if (list_ctrl[slot][i][9:8] == 2'd1) state = 1'b1;
        if (list_ctrl[slot][i][9:8] == 2'd2) state = 1'b0;
        if (pass == 1) entry_held[i] = state;
        acc += list_interval[slot][i];
        if (acc >= list_cycle[slot]) break;
      end
    end
  endfunction

  // Longest open window of `cls` in the operational list, 0 if none, NeverPs if always open
  function automatic longint gm_longest_window(input int cls, input int slot);
    longint best;
    longint run;
    longint acc;
    longint stop;
    bit     wrapped;
    best = 0;
    run  = 0;
    acc  = 0;
    wrapped = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      acc = 0;
      for (int i = 0; i < list_length[slot]; i++) begin
        stop = acc + list_interval[slot][i];
        if (i == list_length[slot] - 1 || stop > list_cycle[slot]) stop = list_cycle[slot];
        if (list_ctrl[slot][i][cls]) run += stop - acc;
        else begin
          wrapped = 1'b0;
          if (run > best) best = run;
          run = 0;
        end
        acc = stop;
        if (acc >= list_cycle[slot]) break;
      end
    end
    if (wrapped) return NeverPs;
    if (run > best) best = run;
    return best;
  endfunction

  // Longest time from the start of an open entry with no hold to the next close of `cls`. The
  // close may lie in a held entry, because a hold that comes after the start only cuts the frame.
  longint      entry_span [GateListDepth];
  longint      span_to_close [GateListDepth];

  function automatic longint gm_released_window(input int cls, input int slot);
    int     count;
    int     closed;
    int     i;
    longint acc;
    longint stop;
    longint best;
    bit     any_free;

    // entries in force and their lengths, every gate open for a class that is not gated
    find_holds(slot);
    count  = 0;
    acc    = 0;
    closed = -1;
    any_free = 1'b0;
    for (int k = 0; k < list_length[slot]; k++) begin
      stop = acc + list_interval[slot][k];
      if (k == list_length[slot] - 1 || stop > list_cycle[slot]) stop = list_cycle[slot];
      entry_span[k] = stop - acc;
      if (!open_in_entry(cls, slot, k)) closed = k;
      else if (!entry_held[k]) any_free = 1'b1;
      count++;
      acc = stop;
      if (acc >= list_cycle[slot]) break;
    end
    if (!any_free) return 0;
    if (closed < 0) return NeverPs;

    // run to the close, backwards from a closed entry so that it wraps once
    best = 0;
    span_to_close[closed] = 0;
    for (int step = 1; step < count; step++) begin
      i = (closed - step + count) % count;
      if (!open_in_entry(cls, slot, i)) span_to_close[i] = 0;
      else begin
        span_to_close[i] = entry_span[i] + span_to_close[(i + 1) % count];
        if (!entry_held[i] && span_to_close[i] > best) best = span_to_close[i];
      end
    end
    return best;
  endfunction

  function automatic bit open_in_entry(input int cls, input int slot, input int entry);
    return !follows_list(cls) || list_ctrl[slot][entry][cls];
  endfunction

  // Head frame of `length` fabric bytes that no window of its class in `slot` can hold. A
  // preemptable class while preemption is active is judged on its released window, also when it
  // is not gated, and a class that is not gated otherwise has a saturated window.
  // The window is shortened by 3.3 ns, one time advance of up to 3.2039 ns rounded up to a tenth,
  // because the first sample instant of an opening can fall that far after it. A frame within
  // that margin of its window is dropped even where the phase of the time would let it fit.
  function automatic bit unfit_in(input int slot, input int cls, input int length,
                                  input logic [1:0] rate, input bit released_only);
    longint window;
    longint byte_ps;
    if (!gate_enabled || slot < 0 || !list_valid[slot]) return 1'b0;
    if (released_only) window = gm_released_window(cls, slot);
    else if (!follows_list(cls)) return 1'b0;
    else window = gm_longest_window(cls, slot);
    if (window == NeverPs) return 1'b0;
    byte_ps = ClockPs * 10 / longint'(wire_units_per_cycle(rate));
    return longint'(8 + length + FcsBytes) * byte_ps > window - DropMarginPs;
  endfunction

  function automatic bit gm_head_unfit(input int cls, input int length, input logic [1:0] rate,
                                       input bit released_only);
    return unfit_in(SlotOper, cls, length, rate, released_only);
  endfunction

  // HEAD DROP VERDICT
  // The block takes the window of the list in force at the sample instant, a lead ahead of the
  // port, and drops a few cycles after the head is stored, while this model swaps at the port
  // instant. Near a change whose lists disagree, before CHANGE_TIME is read back, and just after a
  // swap made by a step, the verdict is left open and the model learns it from what leaves.

  function automatic int gm_drop_verdict(input int cls, input int length, input logic [1:0] rate,
                                         input bit released_only, input longint now_ps);
    bit unfit;
    unfit = unfit_in(SlotOper, cls, length, rate, released_only);
    if (list_valid[SlotPending] && (!pending_known || list_start[SlotPending] - now_ps <= DoubtPs) &&
        unfit != unfit_in(SlotPending, cls, length, rate, released_only)) return VerdictOpen;
    if (list_valid[SlotPrevious] && tick_cycle - promoted_cycle <= DoubtCycles &&
        unfit != unfit_in(SlotPrevious, cls, length, rate, released_only)) return VerdictOpen;
    return unfit ? VerdictDrop : VerdictKeep;
  endfunction

  // A head left open is taken as dropped once the list that holds it has run this long
  function automatic longint gm_doubt_limit_cycles();
    return (4 * longest_cycle() + 64'd100000000) / ClockPs;
  endfunction

  function automatic longint gm_promoted_cycle();
    return promoted_cycle;
  endfunction

  // ENTRY COUNT
  // Entries of the operational list entered while the list is enabled. A step or a change enters
  // the entry in force at once.
  function automatic void count_entries(input longint now_ps);
    int     slot;
    longint finish;
    if (!gate_enabled) begin
      entry_end_ps = 0;
      return;
    end
    if (entry_end_ps != 0 && now_ps < entry_end_ps) return;
    slot = slot_at(now_ps);
    if (slot < 0) return;
    entries_run++;
    cycle_at(slot, now_ps);
    void'(entry_at(slot, now_ps - found_start, found_length));
    entry_end_ps = found_start + found_stop;
    finish = list_end(slot);
    if (finish < entry_end_ps) entry_end_ps = finish;
  endfunction

  // CHANGE FLOW
  function automatic longint admin_base_ps();
    return (admin_base_sec * 64'd1000000000 + admin_base_nsec) * 1000;
  endfunction

  function automatic void load_admin(input int slot);
    list_valid[slot]  = 1'b1;
    list_base[slot]   = admin_base_ps();
    list_cycle[slot]  = admin_cycle_ns * 1000;
    list_ext[slot]    = admin_ext_ns * 1000;
    list_length[slot] = admin_length;
    for (int i = 0; i < GateListDepth; i++) begin
      list_ctrl[slot][i]     = admin_ctrl[i];
      list_interval[slot][i] = admin_interval[i] * 1000;
    end
  endfunction

  function automatic void copy_list(input int to, input int from);
    list_valid[to]  = list_valid[from];
    list_base[to]   = list_base[from];
    list_cycle[to]  = list_cycle[from];
    list_ext[to]    = list_ext[from];
    list_start[to]  = list_start[from];
    list_published[to] = list_published[from];
    list_length[to] = list_length[from];
    for (int i = 0; i < GateListDepth; i++) begin
      list_ctrl[to][i]     = list_ctrl[from][i];
      list_interval[to][i] = list_interval[from][i];
    end
  endfunction

  function automatic void cancel_pending(input string why);
    if (!list_valid[SlotPending]) return;
    if (!pending_known) register_change_ns = -1;
    list_valid[SlotPending] = 1'b0;
    pending_known = 1'b0;
    early_lock_ps = NeverPs;
    cancels_seen++;
    tb_note({"gate model: pending change cancelled by ", why});
    resolve_deferred();
  endfunction

  function automatic void gm_config_change(input longint now_ps, input longint now_cycle,
                                           input int max_frame);
    if (list_valid[SlotPending]) cancel_pending("a new CONFIG_CHANGE");
    for (int i = 0; i < admin_length; i++) begin
      if (!admin_written[i]) tb_error($sformatf("gate model: list change with admin entry %0d never written", i));
    end
    load_admin(SlotPending);
    list_start[SlotPending] = NeverPs;
    list_published[SlotPending] = NeverPs;
    pending_known       = 1'b0;
    pending_write_ps    = now_ps;
    pending_write_cycle = now_cycle;
    pending_max_frame   = max_frame;
  endfunction

  // Lowest and highest offset from a steady advance since CONFIG_CHANGE, set by steps and
  // adjustments during the calculation
  longint      step_offset_low;
  longint      step_offset_high;

  function automatic void pending_offsets();
    longint offset;
    step_offset_low  = 0;
    step_offset_high = 0;
    for (int s = segment_count - 1; s >= 0; s--) begin
      if (segment_cycle[s] <= pending_write_cycle) break;
      offset = segment_ps[s] - pending_write_ps - (segment_cycle[s] - pending_write_cycle) * ClockPs;
      if (offset < step_offset_low) step_offset_low = offset;
      if (offset > step_offset_high) step_offset_high = offset;
    end
  endfunction

  // Earliest change time the rules allow: the margin after the end of the calculation
  function automatic longint earliest_change();
    pending_offsets();
    return pending_write_ps + step_offset_low + ChangeMarginNs * 1000;
  endfunction

  // Latest instant the change time must not lie a whole cycle beyond: the margin after the
  // sample instant of the latest end of the calculation
  function automatic longint latest_threshold();
    pending_offsets();
    return pending_write_ps + step_offset_high + (CompileBoundNs + ChangeMarginNs) * 1000 + LeadPs;
  endfunction

  // Every read of CHANGE_TIME while a change is pending. A value other than the one the register
  // held before proves the change time published, which bounds the late extension allowance.
  function automatic void gm_change_time_read(input longint value_ns, input longint now_ps);
    if (!list_valid[SlotPending] || pending_known || register_change_ns < 0) return;
    if (list_published[SlotPending] != NeverPs || value_ns == register_change_ns) return;
    list_published[SlotPending] = now_ps + LeadPs;
    tb_note($sformatf("gate model: CHANGE_TIME published by %0d ns, %0d cycles after CONFIG_CHANGE",
                      now_ps / 1000, tick_cycle - pending_write_cycle));
  endfunction

  function automatic bit gm_publish_seen();
    return list_valid[SlotPending] && list_published[SlotPending] != NeverPs;
  endfunction

  function automatic void gm_take_change_time(input longint change_ns, input longint now_ps);
    longint change;
    longint base;
    longint period;
    longint bound;
    if (!list_valid[SlotPending] || pending_known) return;
    // counted in cycles, because a step during the calculation moves the time of day
    if ((tick_cycle - pending_write_cycle) * ClockPs < CompileBoundNs * 1000) return;

    // publication at the latest by this read, or by the compile bound when no step came between
    bound = now_ps + LeadPs;
    if (!step_between(pending_write_cycle, tick_cycle) &&
        pending_write_ps + CompileBoundNs * 1000 + LeadPs < bound)
      bound = pending_write_ps + CompileBoundNs * 1000 + LeadPs;
    if (bound < list_published[SlotPending]) list_published[SlotPending] = bound;
    register_change_ns = change_ns;

    change = change_ns * 1000;
    base   = list_base[SlotPending];
    period = list_cycle[SlotPending];
    if (change < earliest_change())
      tb_error($sformatf("gate model: CHANGE_TIME %0d ns is earlier than the change margin after CONFIG_CHANGE (%0d ns)",
                         change_ns, earliest_change() / 1000));
    if (change < base || (change - base) % period != 0)
      tb_error($sformatf("gate model: CHANGE_TIME %0d ns is not the base time %0d ns plus whole cycles",
                         change_ns, base / 1000));
    else if (change > base && change - period >= latest_threshold())
      tb_error($sformatf("gate model: CHANGE_TIME %0d ns is a cycle later than needed (threshold at most %0d ns)",
                         change_ns, latest_threshold() / 1000));
    list_start[SlotPending] = change;
    pending_known = 1'b1;
    changes_taken++;
    tb_note($sformatf("gate model: change time %0d ns", change_ns));
    resolve_deferred();
  endfunction

  function automatic longint gm_change_time();
    if (!list_valid[SlotPending] || !pending_known) return -1;
    return list_start[SlotPending];
  endfunction

  function automatic bit gm_pending();
    return list_valid[SlotPending];
  endfunction

  // Swap at the change time
  function automatic void promote(input longint now_ps);
    if (!(list_valid[SlotPending] && pending_known && now_ps >= list_start[SlotPending])) return;
    copy_list(SlotPrevious, SlotOper);
    copy_list(SlotOper, SlotPending);
    list_valid[SlotPending] = 1'b0;
    pending_known = 1'b0;
    early_lock_ps = NeverPs;
    lock_free = 1'b0;
    entry_end_ps = 0;
    promoted_cycle = tick_cycle;
    tb_note($sformatf("gate model: new list in force at %0d ns", now_ps / 1000));
  endfunction

  // Start of the cycle that a known pending change stretches, or NeverPs
  function automatic longint stretch_start();
    longint finish;
    longint period;
    longint start;
    if (!list_valid[SlotOper] || !list_valid[SlotPending] || !pending_known) return NeverPs;
    if (list_ext[SlotOper] == 0) return NeverPs;
    finish = list_start[SlotPending];
    period = list_cycle[SlotOper];
    start  = list_base[SlotOper] +
             floor_div(finish - period - list_ext[SlotOper] - list_base[SlotOper] + period - 1, period) * period;
    if (start + period >= finish) return NeverPs;
    return start;
  endfunction

  // Outcome of a write to a locked address: 0 accepted, 1 refused, -1 not predictable. In a
  // stretched cycle the swap can begin at any entry with a gate open to its nominal end.
  function automatic int gm_locked_write(input longint now_ps);
    if (step_swap_left != 0) return -1;
    if (list_valid[SlotPending]) begin
      if (pending_known && now_ps >= early_lock_ps) return -1;
      if (!pending_known && now_ps < earliest_change() - SwapMarginPs) return 0;
      if (pending_known && now_ps < list_start[SlotPending] - SwapMarginPs &&
          now_ps < stretch_start() - LeadPs - 3 * ClockPs) return 0;
      return -1;
    end
    return lock_free ? 0 : -1;
  endfunction

  // An accepted admin write or CONFIG_CHANGE at now_ps
  function automatic void gm_locked_accepted(input longint now_ps, input bit is_change);
    if (step_swap_left != 0)
      tb_error("gate model: a write before the swap that a step made is not modelled");
    lock_free = 1'b1;
    if (list_valid[SlotPending] && pending_known && now_ps >= list_start[SlotPending]) begin
      tb_error("gate model: a locked write was accepted after the change time");
      promote(now_ps);
      lock_free = 1'b1;
    end
    if (!is_change) cancel_pending("an admin write");
  endfunction

  // STATUS or IRQ_STATUS read: the copy-back is over once the change time has passed and the
  // lock reads clear
  function automatic void gm_lock_seen(input bit locked, input longint now_ps);
    if (!locked && !lock_free && !list_valid[SlotPending] && step_swap_left == 0) lock_free = 1'b1;
  endfunction

  // ADMIN WRITES
  function automatic void gm_write(input logic [15:0] addr, input logic [31:0] data);
    int index;
    if (addr >= 16'h4000 && addr < 16'h6000) begin
      index = int'(addr[12:3]);
      if (addr[2]) admin_interval[index] = longint'(data);
      else admin_ctrl[index] = data[9:0];
      if (!addr[2]) admin_written[index] = 1'b1;
      return;
    end
    if (addr >= 16'h0100 && addr < 16'h0300 && addr[5:0] == 6'h00) begin
      index = int'(addr[9:6]) - 4;
      if (!(class_mode[index] >= 2 && class_mode[index] <= 4) && data[2:0] >= 3'd2 && data[2:0] <= 3'd4)
        gated_since[index] = tick_cycle;
      class_mode[index] = int'(data[2:0]);
      return;
    end
    case (addr)
      16'h0040: begin
            if (data[0] && !gate_enabled && !list_valid[SlotOper]) early_gates = admin_gates;
        gate_enabled = data[0];
      end
      16'h0044: admin_gates = data[7:0];
      16'h0048: admin_length = int'(data[10:0]);
      16'h004C: admin_cycle_ns = longint'(data);
      16'h0050: admin_ext_ns = longint'(data);
      16'h0054: admin_base_nsec = longint'(data[29:0]);
      16'h0058: admin_base_sec = (admin_base_sec & 64'hFFFF_0000_0000) | longint'(data);
      16'h005C: admin_base_sec = (admin_base_sec & 64'h0000_FFFF_FFFF) | (longint'(data[15:0]) << 32);
      default: ;
    endcase
  endfunction

  // TIME TICK
  // Called at every posedge with the time of day the port shows in that cycle and its change from
  // the cycle before, in 2^-16 ns.
  function automatic void gm_tick(input longint now_cycle, input longint now_ps,
                                  input longint change);
    longint expected;
    bit     step;
    bit     adjustment;
    tick_cycle = now_cycle;

    // change classes
    step = change < 0 || change > StepAboveFrac;
    adjustment = !step && (change < AdvanceLowFrac || change > AdvanceHighFrac);
    if ((step || adjustment) && segment_count > 0) begin
      if (step_count < SegmentDepth) begin
        step_cycle[step_count]  = now_cycle;
        step_listed[step_count] = gate_enabled;
        step_slack[step_count]  = step ? -1 :
            ((change > 209715 ? change - 209715 : 209715 - change) * 1000 + 65535) / 65536 + 1;
        step_count++;
      end
      entry_end_ps = 0;
      if (step) begin
        steps_seen++;

        // The list before the operational one is gone from the block, so a backward step to
        // before the change time keeps the operational list, its cycles counted from its base.
        if (list_valid[SlotOper] && now_ps < list_start[SlotOper] &&
            gm_time_at(now_cycle - 1) >= list_start[SlotOper]) begin
          list_valid[SlotPrevious] = 1'b0;
          list_start[SlotOper] = -NeverPs;
          tb_note("gate model: step to before the change time, the operational list stays");
        end
        tb_note($sformatf("gate model: step of %0d ps to %0d ns",
                          now_ps - gm_time_at(now_cycle - 1) - ClockPs, now_ps / 1000));
      end else begin
        adjustments_seen++;
        tb_note($sformatf("gate model: adjustment of %0d/65536 ns at cycle %0d", change - 209715,
                          now_cycle));
      end
    end

    if (segment_count == 0) begin
      segment_cycle[0] = now_cycle;
      segment_ps[0]    = now_ps;
      segment_count    = 1;
    end else begin
      expected = gm_time_at(now_cycle);
      if (now_ps != expected) begin
        if (segment_count == SegmentDepth) begin
          for (int s = 1; s < SegmentDepth; s++) begin
            segment_cycle[s - 1] = segment_cycle[s];
            segment_ps[s - 1]    = segment_ps[s];
          end
          segment_count--;
        end
        segment_cycle[segment_count] = now_cycle;
        segment_ps[segment_count]    = now_ps;
        segment_count++;
      end
    end
    // A step that lands past the change time puts the new list in force here, but the swap only
    // begins by the first sample after the step, cycle s + 15, so STATUS is unknown until then.
    if (step_swap_left != 0) step_swap_left--;
    if (step && list_valid[SlotPending] && pending_known && now_ps >= list_start[SlotPending])
      step_swap_left = StepSwapCycles;
    promote(now_ps);
    count_entries(now_ps);
  endfunction

  // LATE EXTENSION
  // Nominal end of the cycle that the change extends, when a sample instant may have reached that
  // end before CHANGE_TIME was published, or NeverPs. The block cannot extend a cycle that has
  // already ended, so a cut of the next cycle at the change time is accepted as well. A change
  // published before then extends the cycle as the List change section gives.
  function automatic longint late_extension_end(input int slot);
    longint finish;
    longint stretched;
    longint period;
    if (slot < 0 || !list_valid[slot]) return NeverPs;
    finish = list_end(slot);
    if (finish == NeverPs || list_ext[slot] == 0) return NeverPs;
    period = list_cycle[slot];
    stretched = list_base[slot] +
                floor_div(finish - period - list_ext[slot] - list_base[slot] + period - 1, period) * period;
    if (stretched + period >= finish) return NeverPs;
    if (slot == SlotPending || stretched + period > list_published[slot + 1]) return NeverPs;
    return stretched + period;
  endfunction

  string judge_first;
  string judge_second;

  // Errors of a fragment against the list, the first two kept in judge_first and judge_second
  function automatic int judge(input int cls, input longint selected, input longint port,
                               input longint bytes, input longint byte_ps, input bit fit,
                               input longint port_cycle, input longint slack);
    longint close;
    longint first_byte;
    longint wire_end;
    int     errors;
    errors = 0;
    judge_first = "";
    judge_second = "";
    first_byte = port + 8 * byte_ps + slack;
    wire_end   = port + (8 + bytes + 4) * byte_ps - slack;
    close = gm_close_after(cls, first_byte);
    if (close < wire_end) begin
      judge_first = $sformatf("gate: class %0d fragment at cycle %0d has bytes on the wire at %0d ns while its gate is closed (wire busy to %0d ns)",
                              cls, port_cycle, close / 1000, wire_end / 1000);
      errors++;
    end
    if (!fit) return errors;
    if (!gm_open(cls, selected)) begin
      if (errors == 0) judge_first = $sformatf("gate: class %0d frame at cycle %0d selected for %0d ps while its gate is closed",
                                               cls, port_cycle, selected);
      else judge_second = $sformatf("gate: class %0d frame at cycle %0d selected for %0d ps while its gate is closed",
                                    cls, port_cycle, selected);
      errors++;
    end else begin
      close = gm_close_after(cls, selected);
      if (close != NeverPs && close - selected < (8 + bytes + 4) * byte_ps) begin
        if (errors == 0) judge_first = $sformatf("gate: class %0d frame of %0d bytes at cycle %0d needs %0d ps, its gate closes %0d ps after the instant",
                                                 cls, bytes, port_cycle, (8 + bytes + 4) * byte_ps, close - selected);
        else judge_second = $sformatf("gate: class %0d frame of %0d bytes at cycle %0d needs %0d ps, its gate closes %0d ps after the instant",
                                      cls, bytes, port_cycle, (8 + bytes + 4) * byte_ps, close - selected);
        errors++;
      end
    end
    return errors;
  endfunction

  // FRAGMENT CHECKS
  // A fragment of `bytes` data bytes whose port instant is `port` and whose selection used the
  // instant `instant`. Every byte, its FCS included, must be on the wire while the gate is open,
  // and a frame that starts express must fit before the gate closes.
  function automatic void check_now(input int cls, input longint instant, input longint port,
                                    input longint bytes, input longint byte_ps, input bit fit,
                                    input longint port_cycle);
    longint end_cycle;
    longint selected;
    longint late_end;
    int     errors;
    string  first;
    string  second;
    longint slack;

    // A start in the cycle a step arrives in cannot be cancelled, and a fragment on the wire at a
    // step finishes, so neither is judged. After an adjustment the same bytes may stray by the
    // excess over 3.2 ns. A start that a change inside the lead should have cancelled is reported
    // by gm_start_cancelled, and judged here at its port instant.
    end_cycle = port_cycle + ((8 + bytes + 4) * byte_ps + ClockPs - 1) / ClockPs;
    slack = change_slack(port_cycle - 1, end_cycle);
    if (slack < 0) begin
      step_exempt++;
      return;
    end
    selected = instant;
    if (step_between(port_cycle - TxLeadCycles, port_cycle - 1)) selected = port;

    fragments_checked++;
    if (fit) fits_checked++;
    errors = judge(cls, selected, port, bytes, byte_ps, fit, port_cycle, slack);
    if (errors == 0) return;
    first = judge_first;
    second = judge_second;

    // late extension
    late_end = late_extension_end(slot_at(selected));
    if (late_end == NeverPs) late_end = late_extension_end(slot_at(port));
    if (late_end != NeverPs && port + (12 + bytes) * byte_ps > late_end) begin
      cut_reading = 1'b1;
      errors = judge(cls, selected, port, bytes, byte_ps, fit, port_cycle, slack);
      cut_reading = 1'b0;
      if (errors == 0) begin
        either_reading++;
        tb_note($sformatf("gate model: class %0d fragment at cycle %0d kept by the cut reading of a late extension",
                          cls, port_cycle));
        return;
      end
    end
    tb_error(first);
    if (second != "") tb_error(second);
  endfunction

  function automatic void gm_check_fragment(input int cls, input longint instant,
                                            input longint port, input longint bytes,
                                            input longint byte_ps, input bit fit,
                                            input longint port_cycle);
    if (!follows_list(cls)) return;

    // The gate takes a gated mode from the sample of cycle a + 2, and may close under a frame
    // selected before, which software is told to avoid (Mode changes)
    if (port_cycle - TxLeadCycles < gated_since[cls] + 2) begin
      mode_exempt++;
      return;
    end
    if (list_valid[SlotPending] && !pending_known &&
        port + (12 + bytes) * byte_ps >= earliest_change() - list_ext[SlotOper]) begin
      if (defer_count == DeferDepth) begin
        tb_error("gate model: too many fragments wait for a change time");
        return;
      end
      defer_class[defer_count]   = cls;
      defer_instant[defer_count] = instant;
      defer_port[defer_count]    = port;
      defer_bytes[defer_count]   = bytes;
      defer_byte_ps[defer_count] = byte_ps;
      defer_fit[defer_count]     = fit;
      defer_cycle[defer_count]   = port_cycle;
      defer_count++;
      return;
    end
    check_now(cls, instant, port, bytes, byte_ps, fit, port_cycle);
  endfunction

  function automatic void resolve_deferred();
    for (int d = 0; d < defer_count; d++)
      check_now(defer_class[d], defer_instant[d], defer_port[d], defer_bytes[d], defer_byte_ps[d],
                defer_fit[d], defer_cycle[d]);
    defer_count = 0;
  endfunction

  // End of test: nothing may be left unchecked
  function automatic void gm_final_check();
    if (defer_count > 0)
      tb_error($sformatf("gate model: %0d fragments never checked, CHANGE_TIME was not read back",
                         defer_count));
    tb_info($sformatf("gate model: %0d fragments and %0d frame fits checked against the list, %0d changes, %0d cancels, %0d steps, %0d adjustments, %0d fragments not judged at a step, %0d selected before their class became gated, %0d entries run, %0d fragments kept by the cut reading of a late extension",
                      fragments_checked, fits_checked, changes_taken, cancels_seen, steps_seen,
                      adjustments_seen, step_exempt, mode_exempt, entries_run, either_reading));
  endfunction

endpackage
