`timescale 1ps / 1ps

module tul_tb_preempt_mon
  import tul_tb_pkg::*;
  import tul_tb_model_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,

  // APB
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [15:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic        pready_o,
  input  logic [31:0] prdata_o,
  input  logic        pslverr_o,

  // TIME OF DAY
  input  logic [47:0] ptp_sec_i,
  input  logic [29:0] ptp_nsec_i,
  input  logic [15:0] ptp_frac_i,

  // MAC
  input  logic [ 1:0] mac_link_rate_i,
  input  logic        mac_verified_i,
  input  logic        tx_valid_o,
  input  logic        tx_ready_i,
  input  logic [31:0] tx_data_o,
  input  logic        tx_last_o,
  input  logic [ 3:0] tx_keep_o,
  input  logic        tx_express_o,
  input  logic        tx_start_o,
  input  logic        tx_final_o
);

  localparam int     ListDepth     = 1024;
  localparam longint HistoryDepth  = 64;
  localparam longint BoundaryPs    = 4000;  // instants this close to an entry edge are not judged
  localparam longint StepThresholdPs = 8000;
  localparam longint StableCycles  = 2 * TxLeadCycles + 4;
  localparam longint RefusalShadow = TxLeadCycles + CancelRestartCycles;
  localparam longint YieldCycles   = 2;     // yield decision to the earliest last word
  localparam longint SamplePipe    = 15;    // inputs of cycle t - 15 feed the sample of cycle t
  localparam longint ResyncCycles  = 480;   // 1.5 us

  // CHECK COUNTS
  int unsigned errors;
  int unsigned boundaries;       // legal boundaries passed while preemption was active
  int unsigned express_cuts;     // cuts followed by their express frame
  int unsigned hold_cuts;
  int unsigned change_cuts;
  int unsigned lapsed_cuts;      // cuts for a gated express head that no longer fitted
  int unsigned start_checks;     // preemptable starts judged for hold and express precedence
  int unsigned hold_blocked;     // preemptable starts whose hold state was known

  // CONFIGURATION SEEN AT APB
  bit          preempt_enable;
  logic [1:0]  frag_steps;
  bit          gate_enabled;
  int          mode_of [ClassCount];
  longint      mode_written [ClassCount];
  longint      config_written;
  logic [9:0]  admin_ctrl [ListDepth];
  longint      admin_interval [ListDepth];
  int          admin_length;
  longint      admin_cycle;
  longint      admin_ext;
  logic [31:0] change_low;

  // OPERATIONAL AND PENDING LISTS
  bit          oper_valid;
  longint      oper_base_ps;
  longint      oper_cycle_ps;
  longint      oper_ext_ps;
  int          oper_length;
  longint      oper_interval [ListDepth];
  bit          oper_hold [ListDepth];
  bit          pending_valid;
  bit          pending_known;
  longint      pending_time_ps;
  longint      pending_written;  // cycle of the CONFIG_CHANGE
  longint      pending_cycle_ps;
  longint      pending_ext_ps;
  int          pending_length;
  logic [9:0]  pending_ctrl [ListDepth];
  longint      pending_interval [ListDepth];

  // TIME AND ACTIVITY
  longint      cycle;
  longint      ptp_history [HistoryDepth];
  longint      active_since;
  bit          active_previous;
  longint      last_refusal;
  longint      last_step;
  int          held_before;      // hold state kept through the resync of the last step

  // TRANSMIT STATE
  bit          in_fragment;
  longint      fragment_start;
  int          fragment_rate;
  int          fragment_bytes;
  int          fragment_words;
  bit          fragment_express;
  bit          fragment_first;
  bit          yield_reported;
  int          frame_length;     // preemptable frame on the wire, from its length field
  int          frame_offset;
  bit          cut_waiting;
  bit          cut_by_hold;
  bit          cut_by_change;    // a time step or adjustment during the fragment
  longint      hold_cycle;       // latest cycle of the fragment with a hold in force
  longint      legal_cycle;      // latest legal cut word of the fragment that did not end it
  longint      gated_cycle;      // latest cycle of the fragment with a gated express head stored
  int          gated_class;
  bit          cut_by_gated;
  int          cut_gated_class;
  int unsigned changes_at_start;
  longint      cut_wire_free;
  longint      cut_express_by;   // latest release instant of an express frame that caused the cut
  longint      wire_free;

  function automatic void report(input string message);
    errors++;
    tb_error({"preemption monitor: ", message});
  endfunction

  function automatic longint ptp_to_ps(input logic [47:0] sec, input logic [29:0] nsec,
                                       input logic [15:0] frac);
    longint ns;
    ns = longint'(sec) * 64'd1000000000 + longint'(nsec);
    return ns * 1000 + ((longint'(frac) * 1000) >>> 16);
  endfunction

  function automatic longint instant_ps(input longint at_cycle);
    return ptp_history[int'(at_cycle % HistoryDepth)];
  endfunction

  // Instant of any cycle, extrapolated beyond the history, so only while the time does not step
  function automatic longint ps_at(input longint at_cycle);
    if (at_cycle <= cycle && at_cycle > cycle - HistoryDepth) return instant_ps(at_cycle);
    return instant_ps(cycle) - (cycle - at_cycle) * ClockPs;
  endfunction

  // Instant that selection uses for a start at `port_time`
  function automatic longint selection_instant_ps(input longint port_time);
    return instant_ps(port_time - TxLeadCycles) + TxLeadCycles * ClockPs;
  endfunction

  function automatic int first_fragment_min();
    return MinFabricBytes + 64 * int'(frag_steps);
  endfunction

  // LIST MODEL
  function automatic void promote_pending();
    bit     state;
    longint acc;
    oper_valid    = 1'b1;
    oper_base_ps  = pending_time_ps;
    oper_cycle_ps = pending_cycle_ps;
    oper_ext_ps   = pending_ext_ps;
    oper_length   = pending_length;
    for (int i = 0; i < pending_length; i++) oper_interval[i] = pending_interval[i];

    // Hold carried cyclically from the last hold or release entry that runs, released if there
    // is none. Entries after the one that reaches the cycle time never run.
    state = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      acc = 0;
      for (int i = 0; i < pending_length; i++) begin
        if (pending_ctrl[i][9:8] == 2'd1) state = 1'b1;
        if (pending_ctrl[i][9:8] == 2'd2) state = 1'b0;
        if (pass == 1) oper_hold[i] = state;
        acc += pending_interval[i];
        if (acc >= pending_cycle_ps) break;
      end
    end
    pending_valid = 1'b0;
  endfunction

  // Start of the last cycle of the operational list before the pending change
  function automatic longint extended_start();
    longint span;
    span = pending_time_ps - oper_cycle_ps - oper_ext_ps - oper_base_ps;
    if (span <= 0) return oper_base_ps;
    return oper_base_ps + (span + oper_cycle_ps - 1) / oper_cycle_ps * oper_cycle_ps;
  endfunction

  // Hold state at an instant: 1 in force, 0 released, -1 not known
  function automatic int hold_at(input longint t_ps);
    longint offset;
    longint entry_start;
    longint entry_end;
    if (!gate_enabled) return 0;
    if (pending_valid && !pending_known) return -1;
    if (pending_valid && t_ps >= pending_time_ps - BoundaryPs) begin
      if (t_ps < pending_time_ps + BoundaryPs) return -1;
      promote_pending();
    end
    if (!oper_valid) return 0;
    if (t_ps < oper_base_ps) return -1;

    // The last entry of a cycle that a change extends runs to the change time, which this model
    // does not follow, so the extension is not judged.
    if (pending_valid && pending_known && oper_ext_ps > 0 &&
        t_ps >= extended_start() + oper_cycle_ps) return -1;
    offset      = (t_ps - oper_base_ps) % oper_cycle_ps;
    entry_start = 0;
    if (offset < BoundaryPs || offset > oper_cycle_ps - BoundaryPs) return -1;
    for (int i = 0; i < oper_length; i++) begin
      entry_end = (i == oper_length - 1) ? oper_cycle_ps : entry_start + oper_interval[i];
      if (entry_end > oper_cycle_ps) entry_end = oper_cycle_ps;
      if (offset < entry_end) begin
        if (offset - entry_start < BoundaryPs || entry_end - offset < BoundaryPs) return -1;
        return int'(oper_hold[i]);
      end
      entry_start = entry_end;
    end
    return -1;
  endfunction

  // Hold state in the sample of cycle `sample`, whose instant is t_ps. Through the resync after a
  // step the hold stays as it was before the step, and the hold of the entry found takes over when
  // the gated classes follow the list again, at an instant only bounded by 1.5 us. A sample still
  // fed by the time before the step is not judged.
  function automatic int hold_in_sample(input longint sample, input longint t_ps);
    int state;
    state = hold_at(t_ps);
    if (sample < last_step || sample > last_step + SamplePipe + ResyncCycles) return state;
    if (sample < last_step + SamplePipe) return -1;
    return state == held_before ? state : -1;
  endfunction

  // Hold state of the last samples fed by the time before a step that arrives in this cycle
  function automatic int hold_before_step();
    int latest;
    int earliest;
    latest   = hold_at(instant_ps(cycle - 1) + (TxLeadCycles + SamplePipe) * ClockPs);
    earliest = hold_at(instant_ps(cycle - 1) + TxLeadCycles * ClockPs);
    if (latest != earliest) return -1;
    // a step inside the resync of the one before keeps the hold of before that step
    if (cycle <= last_step + SamplePipe + ResyncCycles && held_before != latest) return -1;
    return latest;
  endfunction

  // EXPRESS ELIGIBILITY
  // Class `cls` is express with a head frame that was certainly eligible in the sample of cycle
  // `sample`: the status and the configuration settled, the gate always open, and the head
  // stored for StoreLatencyMax. The head of a class with a pending remainder is that remainder.
  function automatic bit express_waiting(input int cls, input longint sample);
    int frame;
    if (mode_of[cls] != 0 || cls == mac_open_class) return 1'b0;
    if (mode_written[cls] > sample - StableCycles) return 1'b0;
    if (queue_count[cls] == 0) return 1'b0;
    frame = queue_at(cls, 0);
    if (longint'(fr_tlast_cycle[frame]) + StoreLatencyMax > sample) return 1'b0;
    if (head_since[cls] > sample) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int express_waiting_class(input longint sample);
    if (!(preempt_enable && mac_verified_i) || active_since > sample - StableCycles) return -1;
    if (config_written > sample - StableCycles) return -1;
    for (int c = ClassCount - 1; c >= 0; c--) if (express_waiting(c, sample)) return c;
    return -1;
  endfunction

  // Latest cycle at which a stored frame starts on an idle port, by its tag
  function automatic longint latest_idle_start(input logic [31:0] tag);
    int frame;
    if (tag == 0 || tag_frame[tag % MaxFrames] == 0) return 0;
    frame = tag_frame[tag % MaxFrames] - 1;
    if (fr_tag[frame] != tag) return 0;
    return longint'(fr_tlast_cycle[frame]) + StoreLatencyMax + TxLeadCycles;
  endfunction

  // APB
  function automatic void apb_done();
    int cls;
    int index;
    if (paddr_i >= 16'h0100 && paddr_i < 16'h0300 && paddr_i[5:0] == 6'h00 && pwrite_i) begin
      cls               = int'(paddr_i[9:6]) - 4;
      mode_of[cls]      = pwdata_i[4] ? 8 : int'(pwdata_i[2:0]);
      mode_written[cls] = cycle;
      return;
    end
    if (paddr_i >= 16'h4000 && paddr_i < 16'h6000 && pwrite_i) begin
      index = int'(paddr_i[12:3]);
      if (paddr_i[2]) admin_interval[index] = longint'(pwdata_i);
      else admin_ctrl[index] = pwdata_i[9:0];
      return;
    end
    case (paddr_i)
      16'h0004: if (pwrite_i) begin
        preempt_enable = pwdata_i[0];
        config_written = cycle;
      end
      16'h001C: if (pwrite_i) begin
        frag_steps     = pwdata_i[1:0];
        config_written = cycle;
      end
      16'h0048: if (pwrite_i) admin_length = int'(pwdata_i[10:0]);
      16'h004C: if (pwrite_i) admin_cycle = longint'(pwdata_i);
      16'h0050: if (pwrite_i) admin_ext = longint'(pwdata_i);
      16'h0040: if (pwrite_i) begin
        // The operational list survives a disable and runs again when the list is enabled
        gate_enabled = pwdata_i[0];
        if (pwdata_i[1]) begin
          pending_valid    = 1'b1;
          pending_known    = 1'b0;
          pending_written  = cycle;
          pending_length   = admin_length;
          pending_cycle_ps = admin_cycle * 1000;
          pending_ext_ps   = admin_ext * 1000;
          for (int i = 0; i < admin_length; i++) begin
            pending_ctrl[i]     = admin_ctrl[i];
            pending_interval[i] = admin_interval[i] * 1000;
          end
        end
      end
      16'h007C: if (!pwrite_i) change_low = prdata_o;
      // CHANGE_TIME keeps its previous value until the change time is published, so only a read
      // after the compile bound gives the pending change time
      16'h0080: if (!pwrite_i && pending_valid && !pending_known &&
                    (cycle - pending_written) * ClockPs >=
                    tul_tb_gate_model_pkg::CompileBoundNs * 1000) begin
        pending_known   = 1'b1;
        pending_time_ps = longint'({prdata_o, change_low}) * 1000;
      end
      default: ;
    endcase
  endfunction

  // TRANSMIT
  // A reason to yield at a boundary whose last word leaves in cycle `at`. The yield is decided in
  // cycle at - 2 on the sample two cycles before that, and the hold is seen a lead ahead.
  function automatic string yield_reason(input longint at);
    int cls;
    if (hold_in_sample(at - YieldCycles, instant_ps(at - YieldCycles) + TxLeadCycles * ClockPs) == 1)
      return "a hold";
    // a step is registered at the end of the cycle it arrives in, so it is seen one cycle later
    if (last_step >= fragment_start && last_step + 1 <= at - YieldCycles)
      return $sformatf("a time step at %0d", last_step);
    cls = express_waiting_class(at - 2 * YieldCycles);
    if (cls >= 0) return $sformatf("class %0d express frame 0x%08h", cls,
                                   fr_tag[queue_at(cls, 0)]);
    return "";
  endfunction

  function automatic void preemptable_start();
    int     cls;
    int     hold;
    longint sample;
    sample = cycle - TxLeadCycles;
    start_checks++;

    // No start under a hold
    hold = hold_in_sample(cycle - TxLeadCycles, selection_instant_ps(cycle));
    if (hold >= 0) hold_blocked++;
    if (hold == 1) report($sformatf("preemptable fragment at %0d starts while a hold is in force",
                                    cycle));

    // Express frames go first
    if (last_refusal < cycle - RefusalShadow) begin
      cls = express_waiting_class(sample);
      if (cls >= 0)
        report($sformatf("preemptable fragment at %0d starts while class %0d express frame 0x%08h waits",
                         cycle, cls, fr_tag[queue_at(cls, 0)]));
    end
  endfunction

  function automatic void fragment_begins();
    in_fragment      = 1'b1;
    fragment_start   = cycle;
    fragment_rate    = int'(mac_link_rate_i);
    fragment_bytes   = 0;
    fragment_words   = 0;
    fragment_express = tx_express_o;
    fragment_first   = tx_start_o;
    yield_reported   = 1'b0;
    hold_cycle       = -1;
    legal_cycle      = -1;
    gated_cycle      = -1;
    changes_at_start = tul_tb_gate_model_pkg::steps_seen + tul_tb_gate_model_pkg::adjustments_seen;

    // The fragment that follows a cut, unless a refused first word left the order free
    if (cut_waiting) begin
      cut_waiting = 1'b0;
      if (last_refusal < cut_wire_free - 1) begin
        if (tx_express_o) begin
          express_cuts++;
          if (!cut_by_hold && cycle != cut_wire_free && cycle > cut_express_by &&
              cycle > latest_idle_start(tx_data_o))
            report($sformatf("express frame after a cut starts at %0d, the wire was free at %0d",
                             cycle, cut_wire_free));
        end else if (cut_by_hold) begin
          hold_cuts++;
        end else if (cut_by_change) begin
          change_cuts++;
        end else if (cut_by_gated && gated_lapsed(cut_gated_class, cut_wire_free)) begin
          lapsed_cuts++;
        end else begin
          report($sformatf("fragment at %0d after a cut is not express and no hold was in force",
                           cycle));
        end
      end
    end

    if (!tx_express_o) begin
      if (tx_start_o) begin
        frame_length = -1;
        frame_offset = 0;
      end
      preemptable_start();
    end
  endfunction

  function automatic void fragment_word();
    int     bytes;
    int     sent;
    string  reason;
    bytes = tx_last_o ? int'(tx_keep_o[0]) + int'(tx_keep_o[1]) + int'(tx_keep_o[2]) +
                        int'(tx_keep_o[3]) : 4;
    if (!fragment_express && fragment_first && fragment_words == 1) frame_length = int'(tx_data_o[31:16]);
    fragment_bytes += bytes;
    fragment_words++;

    // First legal boundary
    sent = frame_offset + fragment_bytes;
    if (!fragment_express && !tx_last_o && frame_length > 0 &&
        fragment_bytes >= first_fragment_min() && frame_length - sent >= MinFabricBytes)
      legal_cycle = cycle;
    if (!fragment_express && !tx_last_o && frame_length > 0 && !yield_reported) begin
      if (fragment_bytes >= first_fragment_min() && frame_length - sent >= MinFabricBytes &&
          active_since <= cycle - StableCycles && preempt_enable && mac_verified_i) begin
        boundaries++;
        reason = yield_reason(cycle);
        if (reason != "") begin
          yield_reported = 1'b1;
          report($sformatf("preemptable fragment from %0d passed a legal boundary at %0d (%0d bytes) with %s waiting",
                           fragment_start, cycle, fragment_bytes, reason));
        end
      end
    end
    if (!tx_last_o) return;

    // End of fragment
    in_fragment = 1'b0;
    wire_free   = fragment_start + wire_cycles(fragment_bytes, 2'(fragment_rate));
    if (!fragment_express) begin
      frame_offset += fragment_bytes;
      if (!tx_final_o) begin
        cut_waiting   = 1'b1;
        cut_wire_free = wire_free;
        // At 10 Gb/s the wire can be free before the release instant of the express frame that
        // the cut was made for, which was eligible no later than the sample two yield delays back.
        cut_express_by = cycle - 2 * YieldCycles + TxLeadCycles;
        cut_by_hold   = hold_ahead(cycle) || hold_during(cycle);
        cut_by_gated  = yield_window(gated_cycle, cycle);
        cut_gated_class = gated_class;
        cut_by_change = tul_tb_gate_model_pkg::steps_seen + tul_tb_gate_model_pkg::adjustments_seen !=
                        changes_at_start;
      end
    end
  endfunction

  // A hold justifies a cut that ends before it, if it comes into force before the frame could
  // have reached another boundary and cleared the wire. A hold state the model cannot tell, as
  // before CHANGE_TIME of a pending change is read back, may be a hold too.
  function automatic bit hold_ahead(input longint at);
    longint reach;
    reach = TxLeadCycles + wire_cycles(first_fragment_min(), 2'(fragment_rate));
    for (longint k = 0; k <= reach; k++)
      if (hold_in_sample(at - TxLeadCycles + k, instant_ps(at) + k * ClockPs) != 0) return 1'b1;
    return 1'b0;
  endfunction

  // A hold in force at any transmit instant of the fragment makes it yield, also when the hold has
  // ended by the cut. The cut is then the first legal word two or more cycles after that instant.
  function automatic bit hold_during(input longint at);
    return yield_window(hold_cycle, at);
  endfunction

  // A yield decided in cycle `decided` ends the fragment on the first legal word from two cycles on
  function automatic bit yield_window(input longint decided, input longint at);
    return decided > fragment_start && decided <= at - YieldCycles &&
           decided + YieldCycles > legal_cycle;
  endfunction

  // An express head of a class that follows the list, stored by the sample of cycle `sample` with
  // its gate open at the release instant. It may have been eligible there, which the monitor
  // cannot tell for a gated class.
  function automatic int gated_express_class(input longint sample);
    int frame;
    if (!gate_enabled || !(preempt_enable && mac_verified_i)) return -1;
    for (int c = ClassCount - 1; c >= 0; c--) begin
      if (mode_of[c] < 2 || mode_of[c] > 4 || queue_count[c] == 0) continue;
      frame = queue_at(c, 0);
      if (longint'(fr_tlast_cycle[frame]) >= sample || head_since[c] > sample) continue;
      if (tul_tb_gate_model_pkg::gm_open(c, instant_ps(sample) + TxLeadCycles * ClockPs)) return c;
    end
    return -1;
  endfunction

  // An express frame that was eligible leaves when the wire is free only if it is still eligible
  // then, so a gated head that no longer fits before its close lets the remainder go first.
  function automatic bit gated_lapsed(input int cls, input longint free);
    longint start_ps;
    longint close_ps;
    longint need_ps;
    int     byte_ps;
    if (queue_count[cls] == 0) return 1'b1;
    byte_ps  = fragment_rate == 3 ? 800 : fragment_rate == 2 ? 1600 : fragment_rate == 1 ? 3200 : 8000;
    start_ps = ps_at(free);
    close_ps = tul_tb_gate_model_pkg::gm_close_after(cls, start_ps);
    need_ps  = longint'(fr_len[queue_at(cls, 0)] + 12) * longint'(byte_ps);
    return close_ps - start_ps < need_ps + BoundaryPs;
  endfunction

  // A hold in force, or an instant too close to an entry edge to judge with a hold on one side of it
  function automatic bit hold_certain(input longint sample, input longint t_ps);
    int state;
    state = hold_in_sample(sample, t_ps);
    if (state != -1) return state == 1;
    return hold_in_sample(sample, t_ps - BoundaryPs - 1000) == 1 ||
           hold_in_sample(sample, t_ps + BoundaryPs + 1000) == 1;
  endfunction

  // RESET
  function automatic void reset_state();
    preempt_enable = 1'b0;
    frag_steps     = '0;
    gate_enabled   = 1'b0;
    oper_valid     = 1'b0;
    pending_valid  = 1'b0;
    pending_known  = 1'b0;
    admin_length   = 1;
    admin_cycle    = 1000000;
    admin_ext      = 0;
    config_written = cycle;
    for (int c = 0; c < ClassCount; c++) begin
      mode_of[c]      = 0;
      mode_written[c] = cycle;
    end
    in_fragment  = 1'b0;
    cut_waiting  = 1'b0;
    frame_length = -1;
    frame_offset = 0;
    wire_free    = 0;
  endfunction

  initial begin
    errors       = 0;
    boundaries   = 0;
    express_cuts = 0;
    hold_cuts    = 0;
    change_cuts  = 0;
    lapsed_cuts  = 0;
    start_checks = 0;
    hold_blocked = 0;
    cycle        = 0;
    active_since = 0;
    active_previous = 1'b0;
    last_refusal = -1000;
    last_step    = -1000;
    held_before  = 0;
    for (int i = 0; i < HistoryDepth; i++) ptp_history[i] = 0;
    for (int i = 0; i < ListDepth; i++) begin
      admin_ctrl[i]     = '0;
      admin_interval[i] = 0;
    end
    reset_state();
  end

  // MAIN
  always @(posedge clk_i) begin
    bit active;
    int gated;
    cycle = longint'(tb_now());
    ptp_history[int'(cycle % HistoryDepth)] = ptp_to_ps(ptp_sec_i, ptp_nsec_i, ptp_frac_i);
    if (cycle > 1 && (instant_ps(cycle) < instant_ps(cycle - 1) ||
                      instant_ps(cycle) - instant_ps(cycle - 1) > ClockPs + StepThresholdPs)) begin
      held_before = rst_ni ? hold_before_step() : -1;
      last_step = cycle;
    end
    active = preempt_enable && mac_verified_i && rst_ni;
    if (active && !active_previous) active_since = cycle;
    active_previous = active;

    if (!rst_ni) begin
      reset_state();
      hold_possible = 1'b0;
    end else begin
      hold_possible = hold_in_sample(cycle - TxLeadCycles, instant_ps(cycle)) != 0 ||
                      hold_in_sample(cycle - 2 * TxLeadCycles, instant_ps(cycle) - TxLeadCycles * ClockPs) != 0 ||
                      hold_in_sample(cycle, instant_ps(cycle) + TxLeadCycles * ClockPs) != 0;
      if (psel_i && penable_i && pready_o && !pslverr_o) apb_done();

      // hold of the fragment, taken two cycles late so that it is never after a yield decision
      if (in_fragment && !fragment_express && cycle - YieldCycles > fragment_start &&
          hold_certain(cycle - YieldCycles - TxLeadCycles, instant_ps(cycle - YieldCycles)))
        hold_cycle = cycle - YieldCycles;
      if (in_fragment && !fragment_express && cycle - YieldCycles > fragment_start) begin
        gated = gated_express_class(cycle - 2 * YieldCycles);
        if (gated >= 0) begin
          gated_cycle = cycle - YieldCycles;
          gated_class = gated;
        end
      end
      if (in_fragment) begin
        if (tx_valid_o) fragment_word();
      end else if (tx_valid_o) begin
        if (!tx_ready_i) begin
          last_refusal = cycle;
        end else begin
          fragment_begins();
          fragment_word();
        end
      end
    end
  end

endmodule
