`timescale 1ps / 1ps

package tul_tb_model_pkg;
  import tul_tb_pkg::*;
  import tul_tb_gate_model_pkg::*;

  localparam int MaxFrames   = 1 << 17;
  localparam int QueueDepth  = 2048;
  localparam longint QuietCycles = 64;  // silence before counters and cells are compared

  // REGISTER SHADOW
  int          max_frame;
  int          reserved_cells [ClassCount];
  int          max_cells      [ClassCount];
  logic [4:0]  class_mode     [ClassCount];
  logic [19:0] idle_slope     [ClassCount];
  bit          preempt_en;
  bit          gate_enabled;
  logic [10:0] cqf_pair;
  logic [1:0]  add_frag_size;
  logic [1:0]  irq_status;
  logic [1:0]  irq_enable;
  logic [15:0] error_addr;
  bit          config_change_seen;  // list state after CONFIG_CHANGE is not modelled
  bit          cqf_ever_enabled;

  // ADMIN BANK SHADOW
  logic [7:0]  admin_gate_states;
  logic [10:0] admin_list_len;
  logic [31:0] admin_cycle_time;
  logic [31:0] admin_cycle_ext;
  logic [29:0] admin_base_nsec;
  logic [31:0] admin_base_sec_lo;
  logic [15:0] admin_base_sec_hi;

  // CELL ACCOUNTING
  int          held [ClassCount];
  int          free_cells;

  // COUNTERS
  logic [31:0] counters [CntKinds][ClassCount];
  logic [31:0] nowindow_drops [ClassCount];
  logic [31:0] orphan_words;

  // FRAME TABLE
  int              frame_next;
  int              fr_class       [MaxFrames];
  logic [31:0]     fr_tag         [MaxFrames];
  int              fr_len         [MaxFrames];
  logic [63:0]     fr_hash        [MaxFrames];
  longint unsigned fr_first_cycle [MaxFrames];
  longint unsigned fr_tlast_cycle [MaxFrames];
  int              fr_fate        [MaxFrames];
  int              fr_cells       [MaxFrames];
  int              tag_frame      [MaxFrames];  // frame index + 1 by tag, 0 when unknown
  bit              fr_open        [MaxFrames];  // head drop verdict left open
  longint          fr_open_cycle  [MaxFrames];

  // CLASS QUEUES
  int          queue_slot  [ClassCount][QueueDepth];
  int          queue_head  [ClassCount];
  int          queue_count [ClassCount];
  longint      head_since  [ClassCount];  // first cycle the current head was at the head
  longint      gating_write [ClassCount];  // last GATE_CTRL or CLASS_MODE write that reaches the class

  // RECEPTION STATE
  bit          in_frame;
  int          cur_frame;
  int          cur_words;
  int          cur_len;
  bit          cur_dropped;
  int          cur_max_frame;

  // ACTIVITY
  longint unsigned last_activity;
  longint unsigned last_irq_change;
  bit              irq_expected_q;
  bit              idle_error_reported;
  bit              feature_error_reported;

  // RESET
  function automatic void model_reset_config();
    max_frame         = MaxFrameDefault;
    preempt_en        = 1'b0;
    gate_enabled      = 1'b0;
    cqf_pair          = '0;
    add_frag_size     = '0;
    irq_status        = '0;
    irq_enable        = '0;
    error_addr        = '0;
    config_change_seen = 1'b0;
    admin_gate_states = 8'hFF;
    admin_list_len    = 11'd1;
    admin_cycle_time  = 32'd1000000;
    admin_cycle_ext   = '0;
    admin_base_nsec   = '0;
    admin_base_sec_lo = '0;
    admin_base_sec_hi = '0;
    for (int c = 0; c < ClassCount; c++) begin
      reserved_cells[c] = 0;
      max_cells[c]      = CellCount;
      class_mode[c]     = '0;
      idle_slope[c]     = '0;
      gating_write[c]   = -1;
    end
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < ClassCount; c++) begin
      for (int k = 0; k < queue_count[c]; k++) begin
        fr_fate[queue_slot[c][(queue_head[c] + k) % QueueDepth]] = FateFlushed;
      end
      queue_head[c]  = 0;
      queue_count[c] = 0;
      held[c]        = 0;
      for (int k = 0; k < CntKinds; k++) counters[k][c] = '0;
      nowindow_drops[c] = '0;
    end
    if (in_frame && fr_fate[cur_frame] == FatePending) fr_fate[cur_frame] = FateFlushed;
    in_frame     = 1'b0;
    cur_dropped  = 1'b0;
    free_cells   = CellCount;
    orphan_words = '0;
    model_reset_config();
    last_activity   = tb_now();
    last_irq_change = tb_now();
    irq_expected_q  = 1'b0;
  endfunction

  function automatic void model_init();
    frame_next = 0;
    for (int f = 0; f < MaxFrames; f++) begin
      tag_frame[f] = 0;
      fr_fate[f]   = FateUnknown;
      fr_open[f]   = 1'b0;
    end
    for (int c = 0; c < ClassCount; c++) begin
      queue_count[c] = 0;
    end
    cqf_ever_enabled = 1'b0;
    in_frame = 1'b0;
    model_reset();
  endfunction

  // ADMISSION
  function automatic bit cell_granted(input int cls);
    int unreserved;
    unreserved = 0;
    for (int d = 0; d < ClassCount; d++) begin
      if (d != cls && reserved_cells[d] > held[d]) unreserved += reserved_cells[d] - held[d];
    end
    if (free_cells < 1) return 1'b0;
    if (held[cls] < reserved_cells[cls]) return 1'b1;
    return held[cls] < max_cells[cls] && free_cells > unreserved;
  endfunction

  function automatic void return_cells(input int frame);
    held[fr_class[frame]] -= fr_cells[frame];
    free_cells            += fr_cells[frame];
    fr_cells[frame]        = 0;
  endfunction

  function automatic void count(input int kind, input int cls);
    counters[kind][cls] = counters[kind][cls] + 32'd1;
  endfunction

  function automatic void drop_frame(input int frame, input int fate);
    fr_fate[frame] = fate;
    tb_note($sformatf("dropped tag 0x%08h class %0d fate %0d",
                      fr_tag[frame], fr_class[frame], fate));
    case (fate)
      FateDropShort:   count(CntDropShort, fr_class[frame]);
      FateDropLong:    count(CntDropLong, fr_class[frame]);
      FateDropKeep:    count(CntDropKeep, fr_class[frame]);
      FateDropNocell:  count(CntDropNocell, fr_class[frame]);
      default:         count(CntDropAborted, fr_class[frame]);
    endcase
    return_cells(frame);
  endfunction

  // FEATURE COVERAGE
  // The model covers the gate list, strict, gated and CBS modes, and the encoder model and the
  // preemption monitor cover preemption. Anything else that reaches traffic is reported so that a
  // test cannot pass on an unmodelled feature.
  function automatic string uncovered_feature(input int cls);
    if (cqf_pair[0] && !cbs_model_active) return "CQF pair enabled";
    if (cbs_model_active && (class_mode[cls][2:0] == 3'd1 || class_mode[cls][2:0] == 3'd2 ||
                             class_mode[cls][2:0] == 3'd4)) return "";
    if (class_mode[cls][2:0] != 3'd0 && class_mode[cls][2:0] != 3'd3)
      return $sformatf("class %0d in mode %0d", cls, class_mode[cls][2:0]);
    return "";
  endfunction

  function automatic void check_feature(input int cls);
    string what;
    what = uncovered_feature(cls);
    if (what != "" && !feature_error_reported) begin
      tb_error($sformatf("model does not cover %s", what));
      feature_error_reported = 1'b1;
    end
  endfunction

  // ELIGIBILITY
  // Head of class `cls` is certainly eligible in the sample of cycle `sample`.
  function automatic bit head_certainly_eligible(input int cls, input longint sample);
    int frame;
    if (queue_count[cls] == 0) return 1'b0;
    if (uncovered_feature(cls) != "") return 1'b0;
    if (fr_open[queue_at(cls, 0)]) return 1'b0;
    if (class_mode[cls][4] && preempt_en && mac_verified_now && hold_possible) return 1'b0;
    if (start_maybe_cancelled(sample)) return 1'b0;
    // The fit is judged at the present link rate, so a sample near or before a rate change is not
    // judged.
    if (mac_last_rate_change > sample - CancelRestartCycles) return 1'b0;
    frame = queue_slot[cls][queue_head[cls]];
    if (!gate_certainly_open(cls, sample, fr_len[frame])) return 1'b0;
    if (cbs_model_active && !cbs_allows(cls, sample + TxLeadCycles)) return 1'b0;
    return longint'(fr_tlast_cycle[frame]) + StoreLatencyMax <= sample && head_since[cls] <= sample;
  endfunction

  // A planned start that a step or an adjustment cancelled keeps its class reserved until the retry
  // samples it, CancelRestartCycles - TxLeadCycles cycles after the cancelled start. The testbench
  // does not see planned starts, so every sample from which such a start could still hold its class
  // is left unjudged.
  function automatic bit start_maybe_cancelled(input longint sample);
    for (longint start = sample - (CancelRestartCycles - TxLeadCycles) + 1;
         start <= sample + TxLeadCycles; start++) begin
      if (gm_start_cancelled(start)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The gate was open GateSettleCycles before the sample instant and the frame fits by the exact
  // rule. The margin at the opening is the gate accuracy target, so an opening later than that is
  // an error. The testbench time base moves on a 0.2 ns grid, so the instant in ps is exact and a
  // frame that ends on the close must be sent.
  localparam longint GateSettleCycles = 3;
  localparam longint GateResyncCycles = 480;  // gated classes read closed up to 1.5 us after a step
  localparam longint StepCancelCycles = 26;

  function automatic bit gate_certainly_open(input int cls, input longint sample, input int len);
    longint instant;
    longint from;
    longint need;
    longint close;

    // A write completed in cycle a reaches the samples from a + 1 on, but the gate model keeps
    // only the new setting, so the samples up to a are not judged.
    if (sample <= gating_write[cls]) return 1'b0;
    if (!follows_list(cls)) return 1'b1;
    if (gm_pending() && gm_change_time() < 0) return 1'b0;
    if (gm_last_step() >= sample + 1 - GateResyncCycles) return 1'b0;
    instant = gm_time_at(sample + 1) + LeadPs;
    from    = instant - GateSettleCycles * ClockPs;
    need    = 64'(8 + len + FcsBytes) * (ClockPs * 10 / longint'(wire_units_per_cycle(mac_rate_now)));
    close   = gm_close_after(cls, from);
    return close == NeverPs || close >= instant + need;
  endfunction

  // HEAD DROP
  function automatic bit judged_on_release(input int cls);
    return class_mode[cls][4] && preempt_en && mac_verified_now;
  endfunction

  function automatic int head_verdict(input int cls, input int position);
    return gm_drop_verdict(cls, fr_len[queue_at(cls, position)], mac_rate_now,
                           judged_on_release(cls), gm_time_at(longint'(tb_now())));
  endfunction

  function automatic void take_unfit_head(input int cls);
    int frame;
    frame = queue_at(cls, 0);
    queue_remove(cls, 0);
    fr_fate[frame] = FateDropUnfit;
    nowindow_drops[cls]++;
    return_cells(frame);
    last_activity = tb_now();
    if (fr_open[frame]) begin
      resolved_class.push_back(cls);
      resolved_tag.push_back(fr_tag[frame]);
    end
    tb_note($sformatf("head tag 0x%08h of class %0d fits no window", fr_tag[frame], cls));
  endfunction

  // Frames behind the head that the block may drop in turn
  function automatic void open_behind(input int cls);
    for (int k = 1; k < queue_count[cls]; k++) begin
      if (fr_open[queue_at(cls, k)]) continue;
      if (head_verdict(cls, k) == VerdictKeep) break;
      fr_open[queue_at(cls, k)] = 1'b1;
      fr_open_cycle[queue_at(cls, k)] = longint'(tb_now());
    end
  endfunction

  // A head frame that no window of its class can hold at the current rate leaves the queue. A
  // head whose verdict was left open stays until a later frame of its class leaves, or until the
  // list has run long enough to have sent it.
  function automatic void drop_unfit_head(input int cls);
    int     frame;
    int     verdict;
    longint since;
    if (queue_count[cls] == 0) return;

    // A preempted frame at the head waits for its remainder, which has a discard rule of its own.
    // The encoder only shows the discard at the next preemptable start, so the frames behind it
    // that fit no window are left open until then.
    if (cls == mac_open_class) begin
      open_behind(cls);
      return;
    end
    frame = queue_at(cls, 0);
    verdict = head_verdict(cls, 0);
    if (verdict == VerdictDrop) begin
      take_unfit_head(cls);
      return;
    end
    if (verdict == VerdictOpen && !fr_open[frame]) begin
      fr_open[frame] = 1'b1;
      fr_open_cycle[frame] = longint'(tb_now());
      tb_note($sformatf("head tag 0x%08h of class %0d may be dropped", fr_tag[frame], cls));
    end
    if (!fr_open[frame]) return;

    open_behind(cls);

    since = fr_open_cycle[frame] > gm_promoted_cycle() ? fr_open_cycle[frame] : gm_promoted_cycle();
    if (!gm_pending() && longint'(tb_now()) > since + gm_doubt_limit_cycles()) take_unfit_head(cls);
  endfunction

  // The block may have returned the cells of an open head already
  function automatic bit any_head_open();
    for (int c = 0; c < ClassCount; c++) if (queue_count[c] > 0 && open_ahead(c, 1)) return 1'b1;
    return 1'b0;
  endfunction

  // Frames ahead of `position` that the block may have dropped
  function automatic bit open_ahead(input int cls, input int position);
    for (int k = 0; k < position; k++) if (!fr_open[queue_at(cls, k)]) return 1'b0;
    return 1'b1;
  endfunction

  // CLASS QUEUES
  function automatic void queue_push(input int cls, input int frame);
    if (queue_count[cls] >= QueueDepth) begin
      tb_error($sformatf("model queue of class %0d overflows", cls));
      return;
    end
    if (queue_count[cls] == 0) head_since[cls] = longint'(tb_now());
    queue_slot[cls][(queue_head[cls] + queue_count[cls]) % QueueDepth] = frame;
    queue_count[cls]++;
  endfunction

  function automatic int queue_at(input int cls, input int position);
    return queue_slot[cls][(queue_head[cls] + position) % QueueDepth];
  endfunction

  function automatic void queue_remove(input int cls, input int position);
    for (int k = position; k > 0; k--) begin
      queue_slot[cls][(queue_head[cls] + k) % QueueDepth] =
          queue_slot[cls][(queue_head[cls] + k - 1) % QueueDepth];
    end
    queue_head[cls] = (queue_head[cls] + 1) % QueueDepth;
    queue_count[cls]--;
    if (position == 0) head_since[cls] = longint'(tb_now()) + 1;
  endfunction

  // Cycles the wire needs for every queued frame at `rate`
  function automatic longint queued_wire_cycles(input logic [1:0] rate);
    longint total;
    total = 0;
    for (int c = 0; c < ClassCount; c++) begin
      for (int k = 0; k < queue_count[c]; k++) total += wire_cycles(fr_len[queue_at(c, k)], rate);
    end
    return total;
  endfunction

  function automatic int queued_total();
    int total;
    total = 0;
    for (int c = 0; c < ClassCount; c++) total += queue_count[c];
    return total;
  endfunction

  // FABRIC WORD
  function automatic void start_frame(input int cls, input longint unsigned cycle);
    int frame;
    frame = frame_next % MaxFrames;
    if (fr_fate[frame] == FatePending || fr_fate[frame] == FateQueued) begin
      tb_error("model frame table overflows");
    end
    frame_next++;
    fr_class[frame]       = cls;
    fr_tag[frame]         = '0;
    fr_len[frame]         = 0;
    fr_hash[frame]        = HashInit;
    fr_first_cycle[frame] = cycle;
    fr_tlast_cycle[frame] = 0;
    fr_fate[frame]        = FatePending;
    fr_cells[frame]       = 0;
    fr_open[frame]        = 1'b0;
    in_frame      = 1'b1;
    cur_frame     = frame;
    cur_words     = 0;
    cur_len       = 0;
    cur_dropped   = 1'b0;
    cur_max_frame = max_frame;
  endfunction

  function automatic void model_fabric_word(input longint unsigned cycle, input logic [31:0] data,
                                            input logic [3:0] keep, input bit last,
                                            input logic [3:0] user);
    int  previous;
    bit  abort_previous;
    bit  keep_bad;
    bit  too_long;
    bit  no_cell;
    bit  too_short;
    bit  needs_cell;
    int  len_after;
    int  cls;

    last_activity  = cycle;
    abort_previous = 1'b0;
    previous       = cur_frame;

    // Start bit
    if (user[3]) begin
      if (in_frame && !cur_dropped) abort_previous = 1'b1;
      if (cqf_pair[0]) check_feature(int'(user[2:0]));
      start_frame(fabric_queue(int'(user[2:0])), cycle);
    end else if (!in_frame) begin
      orphan_words = orphan_words + 32'd1;
      return;
    end

    cls = fr_class[cur_frame];

    if (cur_dropped) begin
      cur_words++;
      if (last) in_frame = 1'b0;
      return;
    end

    // Checks in priority order
    needs_cell = (cur_words % WordsPerCell) == 0;
    keep_bad   = last ? !keep_is_final(keep) : keep != 4'b1111;
    len_after  = cur_len + (last ? keep_ones(keep) : 4);
    too_long   = len_after + FcsBytes > cur_max_frame;
    no_cell    = needs_cell && !cell_granted(cls);
    too_short  = last && len_after < MinFabricBytes;

    if (cur_words == 0) fr_tag[cur_frame] = data;
    if (cur_words == 0 && data != 0) tag_frame[data % MaxFrames] = cur_frame + 1;

    if (keep_bad || too_long || no_cell || too_short) begin
      cur_dropped = 1'b1;
      if (keep_bad) drop_frame(cur_frame, FateDropKeep);
      else if (too_long) drop_frame(cur_frame, FateDropLong);
      else if (no_cell) drop_frame(cur_frame, FateDropNocell);
      else drop_frame(cur_frame, FateDropShort);
    end else begin
      if (needs_cell) begin
        held[cls]++;
        free_cells--;
        fr_cells[cur_frame]++;
      end
      fr_hash[cur_frame] = hash_word(fr_hash[cur_frame], data, last ? keep_ones(keep) : 4);
      cur_len = len_after;
      fr_len[cur_frame] = cur_len;
      if (last) begin
        fr_tlast_cycle[cur_frame] = cycle;
        fr_fate[cur_frame]        = FateQueued;
        tb_note($sformatf("queued tag 0x%08h class %0d length %0d",
                          fr_tag[cur_frame], cls, cur_len));
        queue_push(cls, cur_frame);
        check_feature(cls);
      end
    end
    cur_words++;
    if (last) in_frame = 1'b0;

    // The aborted frame returns its cells after this word's decision
    if (abort_previous) drop_frame(previous, FateDropAborted);
  endfunction

  // TRANSMIT
  function automatic void model_frame_left(input int cls, input int position);
    int frame;
    frame = queue_at(cls, position);
    queue_remove(cls, position);
    fr_fate[frame] = FateLeft;
    count(CntTxFrames, cls);
    return_cells(frame);
    last_activity = tb_now();
  endfunction

  // APB
  // Class of a per-class register address, -1 for any other address
  function automatic int class_of(input logic [15:0] addr);
    logic [15:0] index;
    if (addr < RegClassBase || addr >= RegClassBase + RegClassStride * 16'(ClassCount)) return -1;
    index = (addr - RegClassBase) / RegClassStride;
    return int'(index);
  endfunction

  function automatic logic [15:0] class_offset(input logic [15:0] addr);
    return (addr - RegClassBase) % RegClassStride;
  endfunction

  // Predicted PSLVERR: 1 or 0, or -1 where it depends on state the model does not track
  function automatic int predict_error(input bit write, input logic [15:0] addr,
                                       input logic [31:0] data, input logic [3:0] strb);
    int          cls;
    int          sum;
    logic [15:0] offset;
    if (addr[1:0] != 2'b00) return -1;

    // Global block
    if (addr <= RegOrphanWords) begin
      if (!write) return 0;
      if (strb != 4'hF) return 1;
      case (addr)
        RegCtrl, RegIrqStatus, RegIrqEnable, RegAddFragSize: return 0;
        RegMaxFrame: return int'(data[11:0] < 12'd64 || data[11:0] > 12'd2048);
        RegCqfPair: return int'(data[0] && data[6:4] == data[10:8]);
        default: return 1;
      endcase
    end

    // Gate list block
    if (addr >= RegGateCtrl && addr <= RegChangeErrors) begin
      if (!write) return 0;
      if (strb != 4'hF) return 1;
      if (addr >= RegOperGateStates) return 1;
      if (config_change_seen && (addr != RegGateCtrl || data[1])) return -1;
      case (addr)
        RegAdminListLen:   return int'(data[10:0] < 11'd1 || data[10:0] > 11'd1024);
        RegAdminCycleTime: return int'(data == 32'd0);
        RegAdminBaseNsec:  return int'(data[29:0] >= 30'd1000000000);
        default:           return 0;
      endcase
    end

    // Per-class blocks
    cls = class_of(addr);
    if (cls >= 0) begin
      offset = class_offset(addr);
      if (offset > RegDropRemainder) return 1;
      if (!write) return 0;
      if (strb != 4'hF) return 1;
      case (offset)
        RegClassMode:  return int'(data[2:0] > 3'd4);
        RegIdleSlope:  return 0;
        RegCellLimits: begin
          sum = int'(data[9:0]);
          for (int d = 0; d < ClassCount; d++) if (d != cls) sum += reserved_cells[d];
          return int'(data[9:0] > data[25:16] || data[25:16] > 10'(CellCount) || sum > CellCount);
        end
        default: return 1;
      endcase
    end

    // Gate list windows
    if (addr >= AdminWindowBase && addr < OperWindowBase) begin
      if (!write) return 0;
      if (strb != 4'hF) return 1;
      if (config_change_seen) return -1;
      if (addr[2]) return int'(data < 32'd32);
      return int'(data[9:8] == 2'd3);
    end
    if (addr >= OperWindowBase && addr < 16'h8000) return int'(write);
    return 1;
  endfunction

  // Expected read data with a known bit on top, 0 where the model has no exact value
  function automatic logic [32:0] expected_read(input logic [15:0] addr);
    int          cls;
    logic [15:0] offset;
    bit          quiet;
    quiet = tb_now() >= last_activity + QuietCycles;
    case (addr)
      RegId:          return {1'b1, IdValue};
      RegCtrl:        return {1'b1, 31'd0, preempt_en};
      RegIrqEnable:   return {1'b1, 30'd0, irq_enable};
      RegErrorAddr:   return {1'b1, 16'd0, error_addr};
      RegMaxFrame:    return {1'b1, 20'd0, 12'(max_frame)};
      RegAddFragSize: return {1'b1, 30'd0, add_frag_size};
      RegCqfPair:     return {1'b1, 21'd0, cqf_pair & 11'h771};
      default: ;
    endcase
    if (addr == RegIrqStatus && !config_change_seen) return {1'b1, 30'd0, irq_status};
    if (addr == RegFreeCells && quiet && !any_head_open()) return {1'b1, 32'(free_cells)};
    if (addr == RegOrphanWords && quiet) return {1'b1, orphan_words};
    if (addr == RegGateCtrl) return {1'b1, 31'd0, gate_enabled};
    if (!config_change_seen) begin
      case (addr)
        RegAdminGateStates: return {1'b1, 24'd0, admin_gate_states};
        RegAdminListLen:    return {1'b1, 21'd0, admin_list_len};
        RegAdminCycleTime:  return {1'b1, admin_cycle_time};
        RegAdminCycleExt:   return {1'b1, admin_cycle_ext};
        RegAdminBaseNsec:   return {1'b1, 2'd0, admin_base_nsec};
        RegAdminBaseSecLo:  return {1'b1, admin_base_sec_lo};
        RegAdminBaseSecHi:  return {1'b1, 16'd0, admin_base_sec_hi};
        default: ;
      endcase
    end
    cls = class_of(addr);
    offset = class_offset(addr);
    if (cls >= 0) begin
      case (offset)
        RegClassMode:  return {1'b1, 27'd0, class_mode[cls]};
        RegIdleSlope:  return {1'b1, 12'd0, idle_slope[cls]};
        RegCellLimits: return {1'b1, 6'd0, 10'(max_cells[cls]), 6'd0, 10'(reserved_cells[cls])};
        default: ;
      endcase
      if (quiet) begin
        case (offset)
          RegCellsHeld:   if (queue_count[cls] == 0 || !open_ahead(cls, 1)) return {1'b1, 32'(held[cls])};
          RegTxFrames:    return {1'b1, counters[CntTxFrames][cls]};
          RegDropShort:   return {1'b1, counters[CntDropShort][cls]};
          RegDropLong:    return {1'b1, counters[CntDropLong][cls]};
          RegDropKeep:    return {1'b1, counters[CntDropKeep][cls]};
          RegDropNocell:  return {1'b1, counters[CntDropNocell][cls]};
          RegDropAborted: return {1'b1, counters[CntDropAborted][cls]};
          RegCqfOverrun:  if (!cqf_ever_enabled) return {1'b1, 32'd0};
          default: ;
        endcase
      end
    end
    return '0;
  endfunction

  function automatic void apply_write(input logic [15:0] addr, input logic [31:0] data);
    int          cls;
    logic [15:0] offset;
    case (addr)
      RegCtrl:            preempt_en = data[0];
      RegIrqStatus:       irq_status = irq_status & ~data[1:0];
      RegIrqEnable:       irq_enable = data[1:0];
      RegMaxFrame:        max_frame = int'(data[11:0]);
      RegAddFragSize:     add_frag_size = data[1:0];
      RegCqfPair: begin
        cqf_pair = data[10:0] & 11'h771;
        if (data[0]) cqf_ever_enabled = 1'b1;
      end
      RegGateCtrl: begin
        if (data[0] != gate_enabled)
          for (int c = 0; c < ClassCount; c++) gating_write[c] = longint'(tb_now());
        gate_enabled = data[0];
        if (data[1]) config_change_seen = 1'b1;
      end
      RegAdminGateStates: admin_gate_states = data[7:0];
      RegAdminListLen:    admin_list_len = data[10:0];
      RegAdminCycleTime:  admin_cycle_time = data;
      RegAdminCycleExt:   admin_cycle_ext = data;
      RegAdminBaseNsec:   admin_base_nsec = data[29:0];
      RegAdminBaseSecLo:  admin_base_sec_lo = data;
      RegAdminBaseSecHi:  admin_base_sec_hi = data[15:0];
      default: ;
    endcase
    cls = class_of(addr);
    offset = class_offset(addr);
    if (cls >= 0) begin
      case (offset)
        RegClassMode: begin
          if ({data[4], 1'b0, data[2:0]} != class_mode[cls]) gating_write[cls] = longint'(tb_now());
          class_mode[cls] = {data[4], 1'b0, data[2:0]};
        end
        RegIdleSlope:  idle_slope[cls] = data[19:0];
        RegCellLimits: begin
          reserved_cells[cls] = int'(data[9:0]);
          max_cells[cls]      = int'(data[25:16]);
        end
        default: ;
      endcase
    end
  endfunction

  // An access that completed in this cycle
  function automatic void model_apb(input bit write, input logic [15:0] addr,
                                    input logic [31:0] wdata, input logic [3:0] strb,
                                    input logic [31:0] rdata, input bit err,
                                    input bit compare_data);
    int          err_predicted;
    logic [32:0] data_expected;

    err_predicted = predict_error(write, addr, wdata, strb);
    if (err_predicted >= 0 && err_predicted != int'(err)) begin
      tb_error($sformatf("APB %s 0x%04h data 0x%08h strb %b: PSLVERR %0d, expected %0d",
                         write ? "write" : "read", addr, wdata, strb, err, err_predicted));
    end
    if (!write && !err && compare_data) begin
      data_expected = expected_read(addr);
      if (data_expected[32] && rdata != data_expected[31:0]) begin
        tb_error($sformatf("APB read 0x%04h returned 0x%08h, expected 0x%08h", addr, rdata,
                           data_expected[31:0]));
      end
    end
    if (err) begin
      irq_status[1] = 1'b1;
      error_addr    = addr;
    end else if (write) begin
      apply_write(addr, wdata);
    end
  endfunction

  // CYCLE END CHECKS
  function automatic void model_end_cycle(input longint unsigned cycle, input bit irq_pin);
    bit irq_expected;
    int waiting;
    int head;

    // Interrupt level, once settled
    irq_expected = |(irq_status & irq_enable);
    if (irq_expected != irq_expected_q) last_irq_change = cycle;
    irq_expected_q = irq_expected;
    if (!dut_in_reset && !config_change_seen && cycle >= last_irq_change + 4 &&
        cycle >= last_reset_release + 4 && irq_pin != irq_expected) begin
      tb_error($sformatf("irq_o is %0d, expected %0d", irq_pin, irq_expected));
    end

    for (int c = 0; c < ClassCount; c++) if (queue_count[c] > 0) check_feature(c);
    for (int c = 0; c < ClassCount; c++) drop_unfit_head(c);

    // Work conservation
    if (dut_in_reset || mac_in_fragment || ev_tx_start || ev_tx_refused) return;
    if (longint'(cycle) < mac_wire_free) return;
    // A cancelled start is retried exactly CancelRestartCycles after the planned start, which a
    // rate change can move up to the lead away from the change itself.
    if (longint'(cycle) < mac_last_refusal + CancelRestartCycles) return;
    if (longint'(cycle) <= mac_last_rate_change + TxLeadCycles + CancelRestartCycles) return;
    // A step cancels the planned starts of every class that follow it within 26 cycles
    if (gate_enabled && longint'(cycle) <= gm_last_step() + StepCancelCycles + CancelRestartCycles +
        TxLeadCycles) return;
    // A cut may free the wire shortly before the express frame that caused it, and no other
    // preemptable frame is sampled until the last word of a preempted frame has left
    if (mac_open_class >= 0 || longint'(cycle) <= mac_remainder_end + TxLeadCycles) return;
    waiting = -1;
    for (int c = ClassCount - 1; c >= 0; c--) begin
      if (waiting < 0 && head_certainly_eligible(c, longint'(cycle) - TxLeadCycles)) waiting = c;
    end
    if (waiting >= 0) begin
      head = queue_at(waiting, 0);
      if (!idle_error_reported) begin
        tb_error($sformatf("port idle with class %0d head eligible (tag 0x%08h, tlast %0d)",
                           waiting, fr_tag[head], fr_tlast_cycle[head]));
      end
      idle_error_reported = 1'b1;
    end else begin
      idle_error_reported = 1'b0;
    end
  endfunction

endpackage
