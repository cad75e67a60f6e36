`timescale 1ps / 1ps

module tul_tb_cover
  import tul_tb_pkg::*;
  import tul_tb_model_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,

  // FABRIC
  input  logic        s_axis_tvalid_i,
  input  logic        s_axis_tready_o,
  input  logic [31:0] s_axis_tdata_i,
  input  logic [ 3:0] s_axis_tkeep_i,
  input  logic        s_axis_tlast_i,
  input  logic [ 3:0] s_axis_tuser_i,

  // TIME OF DAY
  input  logic [47:0] ptp_sec_i,
  input  logic [29:0] ptp_nsec_i,
  input  logic [15:0] ptp_frac_i,

  // APB
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [15:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic        pready_o,
  input  logic [31:0] prdata_o,
  input  logic        pslverr_o,

  // TRANSMIT
  input  logic [ 1:0] mac_link_rate_i,
  input  logic        mac_verified_i,
  input  logic        tx_valid_o,
  input  logic        tx_ready_i,
  input  logic [31:0] tx_data_o,
  input  logic [ 3:0] tx_keep_o,
  input  logic        tx_last_o,
  input  logic        tx_express_o,
  input  logic        tx_start_o,
  input  logic [ 1:0] tx_frame_cnt_o,
  input  logic [ 1:0] tx_frag_cnt_o,
  input  logic        tx_final_o
);

  // Icarus has neither cover properties nor covergroups, so the points are counted on Verilator
  // only, where make coverage reads them from the coverage data files.
`ifdef VERILATOR

  localparam int  LineRateRun      = 100;   // back-to-back 64-byte frames in one run
  localparam int  LineRateGap      = 21;
  localparam int  MixedClasses     = 3;
  localparam int  OpeningSlack     = 3;     // cycles of history for a gate opening
  localparam longint SecondPs      = 64'd1000000000000;
  localparam logic [5:0] OffsetNowindow  = 6'h34;
  localparam logic [5:0] OffsetRemainder = 6'h38;

  // HELPERS
  function automatic int frame_of_tag(input logic [31:0] tag);
    int frame;
    if (tag == 0 || tag_frame[tag % MaxFrames] == 0) return -1;
    frame = tag_frame[tag % MaxFrames] - 1;
    if (fr_tag[frame] != tag) return -1;
    return frame;
  endfunction

  function automatic longint byte_ps(input logic [1:0] rate);
    return ClockPs * 10 / longint'(wire_units_per_cycle(rate));
  endfunction

  function automatic bit follows_list(input int cls);
    return tul_tb_gate_model_pkg::follows_list(cls);
  endfunction

  function automatic bit gate_open(input int cls, input longint instant);
    return tul_tb_gate_model_pkg::gm_open(cls, instant);
  endfunction

  function automatic int drop_sum(input int kind);
    int total;
    total = 0;
    for (int c = 0; c < ClassCount; c++) total += int'(counters[kind][c]);
    return total;
  endfunction

  function automatic int classes_holding();
    int total;
    total = 0;
    for (int c = 0; c < ClassCount; c++) total += int'(held[c] > 0);
    return total;
  endfunction

  function automatic bit any_class_at_max();
    for (int c = 0; c < ClassCount; c++) if (max_cells[c] < CellCount && held[c] == max_cells[c]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_class_at_reserved();
    for (int c = 0; c < ClassCount; c++) if (reserved_cells[c] > 0 && held[c] == reserved_cells[c]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit cbs_in_debt();
    for (int c = 0; c < ClassCount; c++) begin
      if ((tul_tb.u_cbs.mode[c] == 1 || tul_tb.u_cbs.mode[c] == 4) && tul_tb.u_cbs.credit[c] < 0)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit gated_backlog();
    for (int c = 0; c < ClassCount; c++) if (follows_list(c) && queue_count[c] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit cqf_pair_class(input int cls);
    return tul_tb.u_cbs.cqf_enabled && (cls == tul_tb.u_cbs.cqf_odd || cls == tul_tb.u_cbs.cqf_even);
  endfunction

  // PORT TRACKING
  longint     cycle;
  longint     now_ps;
  longint     ptp_history [OpeningSlack + 1];

  bit         tx_busy;
  longint     frag_start;
  int         frag_bytes;
  logic [1:0] frag_rate;
  bit         frag_express;
  bit         frag_first;
  longint     wire_free;
  longint     last_start;
  int         last_length;
  int         run_length;
  bit         remainder_pending;
  bit         last_was_cut;
  bit         last_was_express;
  bit         uncut_longest_end;
  int         continuations;
  logic [1:0] last_frame_count;
  bit         frame_count_seen;
  longint     last_rate_change;
  logic [1:0] rate_previous;
  bit         verified_previous;
  bit         reset_previous;

  bit         fabric_in_frame;
  int         fabric_class;
  longint     fabric_cqf_index;
  bit         start_since_reset;
  bit         first_ready_pending;
  bit         first_pready_pending;

  // word judged one cycle later, once the model has taken it
  bit         word_check;
  bit         word_keep_bad;
  int         word_position;
  int         word_reasons;
  int         word_first_fate;
  bit         word_last;
  bit         word_longest;
  bit         word_over;
  int         word_max_frame;
  bit         word_cut_dropped;
  int         word_aborted_before;

  int         drops_previous [CntKinds];
  int unsigned cancels_previous;
  int         abandoned_previous;
  longint     change_previous;

  // POINT EVENTS
  bit         hit_class_rate;
  int         hit_class;
  int         hit_rate;
  bit         hit_length;
  int         hit_length_bytes;
  bit         hit_longest;
  bit         hit_over;
  int         hit_max_frame;
  bit         hit_drop;
  int         hit_drop_kind;
  bit         hit_keep;
  int         hit_keep_position;
  bit         hit_cut;
  int         hit_cut_size;
  int         hit_cut_rate;
  bit         hit_opening;
  int         hit_opening_rate;

  bit reason_order_q;
  bit dropped_then_cut_q;
  bit pool_full_q;
  bit class_at_max_q;
  bit class_at_reserved_q;
  bit reservation_while_full_q;
  bit start_in_first_ready_q;
  bit apb_in_first_ready_q;
  bit orphan_after_reset_q;
  bit refused_first_word_q;
  bit nocell_mixed_q;
  bit line_rate_run_q;
  bit rate_change_waiting_q;
  bit rate_change_cancelled_start_q;
  bit rate_change_idle_q;
  bit change_in_extension_q;
  bit close_at_64_bytes_q;
  bit backward_step_mid_cycle_q;
  bit rate_change_negative_credit_q;
  bit cqf_boundary_in_frame_q;
  bit remainder_60_q;
  bit uncut_longest_q;
  bit fragment_count_wrap_q;
  bit frame_count_wrap_q;
  bit verified_drop_mid_fragment_q;
  bit verified_drop_remainder_q;
  bit status_change_remainder_q;
  bit refused_express_after_cut_q;
  bit refused_resume_q;
  bit reset_remainder_q;
  bit cut_for_hold_q;
  bit resume_after_express_q;
  bit remainder_discarded_q;
  bit remainder_counted_q;
  bit nowindow_counted_q;
  bit base_time_past_q;
  bit last_entry_cut_q;
  bit list_1024_q;
  bit pending_cancelled_q;
  bit locked_write_refused_q;
  bit forward_step_backlog_q;
  bit config_change_on_wire_q;

  // SAMPLING
  // Port values are those before the edge. The reference model has taken the events of the
  // previous cycle at the negedge, so its state matches them.
  always @(posedge clk_i) begin
    bit         apb_done;
    bit         fabric_word;
    bit         first_word;
    int         frame;
    int         length;
    int         bytes;
    int         cls;
    int         queue;
    int         kind_sum;
    longint     instant;
    longint     close;
    longint     slack;
    longint     base;
    longint     period;
    longint     offset;
    longint     total;
    logic [5:0] class_offset;
    bit         keep_bad;
    bit         too_long;
    bit         too_short;
    bit         no_cell;
    int         len_before;
    int         len_after;
    int         words_before;
    int         max_frame_now;
    int         promoted_slot;

    cycle  = longint'(tb_now());
    now_ps = tul_tb_gate_model_pkg::ptp_ps(ptp_sec_i, ptp_nsec_i, ptp_frac_i);

    hit_class_rate <= 1'b0;
    hit_length     <= 1'b0;
    hit_longest    <= 1'b0;
    hit_over       <= 1'b0;
    hit_drop       <= 1'b0;
    hit_keep       <= 1'b0;
    hit_cut        <= 1'b0;
    hit_opening    <= 1'b0;
    reason_order_q                <= 1'b0;
    dropped_then_cut_q            <= 1'b0;
    reservation_while_full_q      <= 1'b0;
    start_in_first_ready_q        <= 1'b0;
    apb_in_first_ready_q          <= 1'b0;
    orphan_after_reset_q          <= 1'b0;
    refused_first_word_q          <= 1'b0;
    nocell_mixed_q                <= 1'b0;
    line_rate_run_q               <= 1'b0;
    rate_change_waiting_q         <= 1'b0;
    rate_change_cancelled_start_q <= 1'b0;
    rate_change_idle_q            <= 1'b0;
    change_in_extension_q         <= 1'b0;
    close_at_64_bytes_q           <= 1'b0;
    backward_step_mid_cycle_q     <= 1'b0;
    rate_change_negative_credit_q <= 1'b0;
    cqf_boundary_in_frame_q       <= 1'b0;
    remainder_60_q                <= 1'b0;
    uncut_longest_q               <= 1'b0;
    fragment_count_wrap_q         <= 1'b0;
    frame_count_wrap_q            <= 1'b0;
    verified_drop_mid_fragment_q  <= 1'b0;
    verified_drop_remainder_q     <= 1'b0;
    status_change_remainder_q     <= 1'b0;
    refused_express_after_cut_q   <= 1'b0;
    refused_resume_q              <= 1'b0;
    reset_remainder_q             <= 1'b0;
    cut_for_hold_q                <= 1'b0;
    resume_after_express_q        <= 1'b0;
    remainder_discarded_q         <= 1'b0;
    remainder_counted_q           <= 1'b0;
    nowindow_counted_q            <= 1'b0;
    base_time_past_q              <= 1'b0;
    last_entry_cut_q              <= 1'b0;
    list_1024_q                   <= 1'b0;
    pending_cancelled_q           <= 1'b0;
    locked_write_refused_q        <= 1'b0;
    forward_step_backlog_q        <= 1'b0;
    config_change_on_wire_q       <= 1'b0;

    // Buffer state
    pool_full_q         <= !dut_in_reset && free_cells == 0;
    class_at_max_q      <= !dut_in_reset && any_class_at_max();
    class_at_reserved_q <= !dut_in_reset && any_class_at_reserved();

    // Drop counters of the model
    for (int kind = CntDropShort; kind <= CntDropAborted; kind++) begin
      kind_sum = drop_sum(kind);
      if (kind_sum > drops_previous[kind]) begin
        hit_drop      <= 1'b1;
        hit_drop_kind <= kind;
        if (kind == CntDropNocell && classes_holding() >= MixedClasses) nocell_mixed_q <= 1'b1;
      end
      drops_previous[kind] = kind_sum;
    end

    // Word taken by the model at the last negedge
    if (word_check) begin
      frame = cur_frame;
      if (word_keep_bad && fr_fate[frame] == FateDropKeep) begin
        hit_keep          <= 1'b1;
        hit_keep_position <= word_position;
      end
      if (word_reasons >= 2 && fr_fate[frame] == word_first_fate) reason_order_q <= 1'b1;
      if (word_longest && fr_fate[frame] == FateQueued) begin
        hit_longest   <= 1'b1;
        hit_max_frame <= word_max_frame;
      end
      if (word_over && fr_fate[frame] == FateDropLong) begin
        hit_over      <= 1'b1;
        hit_max_frame <= word_max_frame;
      end
      word_check = 1'b0;
    end
    if (word_cut_dropped) begin
      if (drop_sum(CntDropAborted) == word_aborted_before) dropped_then_cut_q <= 1'b1;
      word_cut_dropped = 1'b0;
    end

    // Reset
    if (reset_previous && !rst_ni && remainder_pending) reset_remainder_q <= 1'b1;
    if (!reset_previous && rst_ni) begin
      first_ready_pending  = 1'b1;
      first_pready_pending = 1'b1;
      start_since_reset    = 1'b0;
    end
    reset_previous = rst_ni;
    if (!rst_ni) begin
      tx_busy           = 1'b0;
      remainder_pending = 1'b0;
      last_was_cut      = 1'b0;
      last_was_express  = 1'b0;
      uncut_longest_end = 1'b0;
      frame_count_seen  = 1'b0;
      fabric_in_frame   = 1'b0;
      run_length        = 0;
      wire_free         = 0;
    end

    // FABRIC PORT
    fabric_word = rst_ni && s_axis_tvalid_i && s_axis_tready_o;
    if (rst_ni && s_axis_tready_o && first_ready_pending) begin
      if (fabric_word && s_axis_tuser_i[3]) start_in_first_ready_q <= 1'b1;
      first_ready_pending = 1'b0;
    end
    if (fabric_word) begin
      if (s_axis_tuser_i[3]) begin
        start_since_reset = 1'b1;
        if (in_frame && cur_dropped) begin
          word_cut_dropped    = 1'b1;
          word_aborted_before = drop_sum(CntDropAborted);
        end
      end else if (!in_frame && !start_since_reset) begin
        orphan_after_reset_q <= 1'b1;
      end

      // Frame checks as the model will apply them to this word
      if (s_axis_tuser_i[3] || (in_frame && !cur_dropped)) begin
        if (s_axis_tuser_i[3]) begin
          queue         = fabric_queue(int'(s_axis_tuser_i[2:0]));
          len_before    = 0;
          words_before  = 0;
          max_frame_now = max_frame;
        end else begin
          queue         = fr_class[cur_frame];
          len_before    = cur_len;
          words_before  = cur_words;
          max_frame_now = cur_max_frame;
        end
        keep_bad  = s_axis_tlast_i ? !keep_is_final(s_axis_tkeep_i) : s_axis_tkeep_i != 4'b1111;
        len_after = len_before + (s_axis_tlast_i ? keep_ones(s_axis_tkeep_i) : 4);
        too_long  = len_after + FcsBytes > max_frame_now;
        no_cell   = words_before % WordsPerCell == 0 && !cell_granted(queue);
        too_short = s_axis_tlast_i && len_after < MinFabricBytes;
        word_check      = 1'b1;
        word_keep_bad   = keep_bad;
        word_position   = s_axis_tuser_i[3] ? 0 : (s_axis_tlast_i ? 2 : 1);
        word_reasons    = int'(keep_bad) + int'(too_long) + int'(no_cell) + int'(too_short);
        word_first_fate = keep_bad ? FateDropKeep : too_long ? FateDropLong :
                          no_cell ? FateDropNocell : FateDropShort;
        word_last       = s_axis_tlast_i;
        word_longest    = s_axis_tlast_i && word_reasons == 0 && len_after + FcsBytes == max_frame_now;
        word_over       = s_axis_tlast_i && !keep_bad && len_after + FcsBytes == max_frame_now + 1;
        word_max_frame  = max_frame_now;
      end

      // CQF phase change within the arrival of a frame of the pair
      if (s_axis_tuser_i[3]) begin
        fabric_in_frame  = 1'b1;
        fabric_class     = int'(s_axis_tuser_i[2:0]);
        fabric_cqf_index = tul_tb.u_cbs.cqf_index;
      end
      if (s_axis_tlast_i && fabric_in_frame) begin
        if (cqf_pair_class(fabric_class) && tul_tb.u_cbs.cqf_index != fabric_cqf_index)
          cqf_boundary_in_frame_q <= 1'b1;
        fabric_in_frame = 1'b0;
      end
    end

    // APB PORT
    apb_done = rst_ni && psel_i && penable_i && pready_o;
    if (rst_ni && pready_o && first_pready_pending) begin
      if (psel_i && penable_i) apb_in_first_ready_q <= 1'b1;
      first_pready_pending = 1'b0;
    end
    if (apb_done) begin
      cls          = class_of(paddr_i);
      class_offset = paddr_i[5:0];
      if (pwrite_i && !pslverr_o && cls >= 0 && class_offset == 6'h08 &&
          int'(pwdata_i[9:0]) > reserved_cells[cls] && int'(pwdata_i[9:0]) - held[cls] >= free_cells)
        reservation_while_full_q <= 1'b1;
      if (pwrite_i && !pslverr_o && cls >= 0 && class_offset == 6'h00 &&
          pwdata_i[4] != class_mode[cls][4] && remainder_pending)
        status_change_remainder_q <= 1'b1;
      if (!pwrite_i && !pslverr_o && cls >= 0 && class_offset == OffsetNowindow && prdata_o != 0)
        nowindow_counted_q <= 1'b1;
      if (!pwrite_i && !pslverr_o && cls >= 0 && class_offset == OffsetRemainder && prdata_o != 0)
        remainder_counted_q <= 1'b1;
      if (pwrite_i && pslverr_o && pstrb_i == 4'hF &&
          (paddr_i == RegAdminGateStates || (paddr_i == RegGateCtrl && pwdata_i[1])))
        locked_write_refused_q <= 1'b1;
      if (pwrite_i && !pslverr_o && paddr_i == RegGateCtrl && pwdata_i[1] && tx_busy)
        config_change_on_wire_q <= 1'b1;
    end

    // LINK RATE AND VERIFICATION
    if (rst_ni && mac_link_rate_i != rate_previous) begin
      last_rate_change = cycle;
      if (queued_total() > 0) rate_change_waiting_q <= 1'b1;
      else if (!tx_busy) rate_change_idle_q <= 1'b1;
      if (cbs_in_debt()) rate_change_negative_credit_q <= 1'b1;
    end
    rate_previous = mac_link_rate_i;
    if (rst_ni && verified_previous && !mac_verified_i) begin
      if (tx_busy && !frag_express) verified_drop_mid_fragment_q <= 1'b1;
      if (remainder_pending && !(tx_busy && !frag_express)) verified_drop_remainder_q <= 1'b1;
    end
    verified_previous = mac_verified_i;

    // TRANSMIT PORT
    first_word = rst_ni && tx_valid_o && tx_ready_i && !tx_busy;
    if (rst_ni && tx_valid_o && !tx_ready_i && !tx_busy) begin
      refused_first_word_q <= 1'b1;
      if (tx_express_o && last_was_cut) refused_express_after_cut_q <= 1'b1;
      if (!tx_express_o && !tx_start_o) refused_resume_q <= 1'b1;
    end
    if (first_word) begin
      if (wire_free > 0 && cycle == wire_free + CancelRestartCycles &&
          last_rate_change > wire_free - TxLeadCycles && last_rate_change <= wire_free)
        rate_change_cancelled_start_q <= 1'b1;
      if (tx_express_o && uncut_longest_end && cycle == wire_free) uncut_longest_q <= 1'b1;
      if (last_was_cut && !tx_express_o && !tx_start_o) cut_for_hold_q <= 1'b1;
      if (last_was_express && remainder_pending && !tx_express_o && !tx_start_o)
        resume_after_express_q <= 1'b1;

      if (!tx_express_o && tx_start_o) begin
        if (frame_count_seen && last_frame_count == 2'd3 && tx_frame_cnt_o == 2'd0)
          frame_count_wrap_q <= 1'b1;
        frame_count_seen = 1'b1;
        last_frame_count = tx_frame_cnt_o;
        continuations    = 0;
      end else if (!tx_express_o) begin
        if (continuations >= 4 && tx_frag_cnt_o == 2'd0) fragment_count_wrap_q <= 1'b1;
        continuations++;
      end

      frame = tx_start_o ? frame_of_tag(tx_data_o) : -1;
      if (frame >= 0) begin
        cls    = fr_class[frame];
        length = fr_len[frame];
        hit_class_rate   <= 1'b1;
        hit_class        <= cls;
        hit_rate         <= int'(mac_link_rate_i);
        hit_length       <= 1'b1;
        hit_length_bytes <= length;

        if (length == MinFabricBytes && last_length == MinFabricBytes && mac_link_rate_i == 2'd3 &&
            cycle - last_start == LineRateGap)
          run_length++;
        else run_length = 1;
        if (run_length == LineRateRun) line_rate_run_q <= 1'b1;
        last_length = length;

        // Gate of a class that follows the list
        if (follows_list(cls)) begin
          if (!gate_open(cls, ptp_history[OpeningSlack - 1]) && gate_open(cls, now_ps)) begin
            hit_opening      <= 1'b1;
            hit_opening_rate <= int'(mac_link_rate_i);
          end
          if (length == MinFabricBytes) begin
            // The gate model counts cycles from 1 at the first edge, one ahead of tb_now
            instant = tul_tb_gate_model_pkg::gm_time_at(cycle + 1 - TxLeadCycles) +
                      tul_tb_gate_model_pkg::LeadPs;
            close   = tul_tb_gate_model_pkg::gm_close_after(cls, instant);
            slack   = close - instant - 64'(8 + MinFabricBytes + FcsBytes) * byte_ps(mac_link_rate_i);
            if (close != tul_tb_gate_model_pkg::NeverPs &&
                slack >= 0 && slack < ClockPs)
              close_at_64_bytes_q <= 1'b1;
          end
        end
      end
      last_start   = cycle;
      tx_busy      = 1'b1;
      frag_start   = cycle;
      frag_bytes   = 0;
      frag_rate    = mac_link_rate_i;
      frag_express = tx_express_o;
      frag_first   = tx_start_o;
    end

    if (rst_ni && tx_busy && tx_valid_o) begin
      frag_bytes += tx_last_o ? keep_ones(tx_keep_o) : 4;
      if (tx_last_o) begin
        bytes     = frag_bytes;
        tx_busy   = 1'b0;
        wire_free = frag_start + wire_cycles(bytes, frag_rate);
        uncut_longest_end = 1'b0;
        if (!frag_express && !tx_final_o) begin
          hit_cut      <= 1'b1;
          hit_cut_size <= int'(add_frag_size);
          hit_cut_rate <= int'(frag_rate);
        end
        if (!frag_express && tx_final_o && !frag_first && bytes == MinFabricBytes)
          remainder_60_q <= 1'b1;
        if (!frag_express && tx_final_o && frag_first &&
            bytes == 2 * MinFabricBytes - 1 + 64 * int'(add_frag_size))
          uncut_longest_end = 1'b1;
        if (!frag_express) remainder_pending = !tx_final_o;
        last_was_cut     = !frag_express && !tx_final_o;
        last_was_express = frag_express;
      end
    end

    if (abandoned_previous < tul_tb.u_mac.abandoned_count) remainder_discarded_q <= 1'b1;
    abandoned_previous = tul_tb.u_mac.abandoned_count;

    // GATE LIST
    if (tul_tb_gate_model_pkg::cancels_seen > cancels_previous) pending_cancelled_q <= 1'b1;
    cancels_previous = tul_tb_gate_model_pkg::cancels_seen;

    // A change taken from the pending slot
    promoted_slot = tul_tb_gate_model_pkg::SlotOper;
    if (change_previous >= 0 && tul_tb_gate_model_pkg::list_valid[promoted_slot] &&
        tul_tb_gate_model_pkg::list_start[promoted_slot] == change_previous) begin
      if (tul_tb_gate_model_pkg::list_length[promoted_slot] == tul_tb_gate_model_pkg::GateListDepth)
        list_1024_q <= 1'b1;
      if (change_previous - tul_tb_gate_model_pkg::list_base[promoted_slot] >= SecondPs)
        base_time_past_q <= 1'b1;
      total = 0;
      for (int i = 0; i < tul_tb_gate_model_pkg::list_length[promoted_slot] - 1; i++)
        total += tul_tb_gate_model_pkg::list_interval[promoted_slot][i];
      period = tul_tb_gate_model_pkg::list_cycle[promoted_slot];
      if (total < period && total + tul_tb_gate_model_pkg::list_interval[promoted_slot][
          tul_tb_gate_model_pkg::list_length[promoted_slot] - 1] > period)
        last_entry_cut_q <= 1'b1;

      // the old list's cycle around the change time
      if (tul_tb_gate_model_pkg::list_valid[tul_tb_gate_model_pkg::SlotPrevious]) begin
        base   = tul_tb_gate_model_pkg::list_base[tul_tb_gate_model_pkg::SlotPrevious];
        period = tul_tb_gate_model_pkg::list_cycle[tul_tb_gate_model_pkg::SlotPrevious];
        offset = change_previous - base - tul_tb_gate_model_pkg::floor_div(change_previous - base, period) * period;
        if (offset > 0 && offset <= tul_tb_gate_model_pkg::list_ext[tul_tb_gate_model_pkg::SlotPrevious])
          change_in_extension_q <= 1'b1;
      end
    end
    change_previous = tul_tb_gate_model_pkg::gm_change_time();

    // Time steps against the running list
    if (rst_ni && ptp_history[0] != 0 && tul_tb_gate_model_pkg::gate_enabled &&
        tul_tb_gate_model_pkg::list_valid[tul_tb_gate_model_pkg::SlotOper]) begin
      base   = tul_tb_gate_model_pkg::list_base[tul_tb_gate_model_pkg::SlotOper];
      period = tul_tb_gate_model_pkg::list_cycle[tul_tb_gate_model_pkg::SlotOper];
      if (now_ps < ptp_history[0] && now_ps > base &&
          tul_tb_gate_model_pkg::floor_div(now_ps - base, period) ==
          tul_tb_gate_model_pkg::floor_div(ptp_history[0] - base, period))
        backward_step_mid_cycle_q <= 1'b1;
      if (now_ps - ptp_history[0] > ClockPs + tul_tb_gate_model_pkg::StepThresholdPs && gated_backlog())
        forward_step_backlog_q <= 1'b1;
    end
    for (int k = OpeningSlack; k > 0; k--) ptp_history[k] = ptp_history[k - 1];
    ptp_history[0] = now_ps;
  end

  initial begin
    for (int kind = 0; kind < CntKinds; kind++) drops_previous[kind] = 0;
    for (int k = 0; k <= OpeningSlack; k++) ptp_history[k] = 0;
    cancels_previous     = 0;
    abandoned_previous   = 0;
    change_previous      = -1;
    last_rate_change     = -1000;
    last_start           = -1000;
    last_length          = 0;
    rate_previous        = 2'd3;
    verified_previous    = 1'b0;
    reset_previous       = 1'b1;
    word_check           = 1'b0;
    word_cut_dropped     = 1'b0;
    first_ready_pending  = 1'b0;
    first_pready_pending = 1'b0;
    start_since_reset    = 1'b0;
  end

  // TRAFFIC AND ADMISSION
  covergroup class_at_rate @(posedge clk_i);
    class_number: coverpoint hit_class iff (hit_class_rate) {
      bins class_0 = {0}; bins class_1 = {1}; bins class_2 = {2}; bins class_3 = {3};
      bins class_4 = {4}; bins class_5 = {5}; bins class_6 = {6}; bins class_7 = {7};
    }
    link_rate: coverpoint hit_rate iff (hit_class_rate) {
      bins gbps_1 = {0}; bins gbps_2_5 = {1}; bins gbps_5 = {2}; bins gbps_10 = {3};
    }
    cases: cross class_number, link_rate;
  endgroup

  covergroup frame_length @(posedge clk_i);
    cases: coverpoint hit_length_bytes iff (hit_length) {
      bins bytes_60 = {60}; bins bytes_61 = {61}; bins bytes_1518 = {1518}; bins bytes_2044 = {2044};
    }
  endgroup

  covergroup longest_frame @(posedge clk_i);
    cases: coverpoint hit_max_frame iff (hit_longest) {
      bins max_64 = {64}; bins max_1522 = {1522}; bins max_2048 = {2048};
    }
  endgroup

  covergroup one_byte_over @(posedge clk_i);
    cases: coverpoint hit_max_frame iff (hit_over) {
      bins max_64 = {64}; bins max_1522 = {1522}; bins max_2048 = {2048};
    }
  endgroup

  covergroup drop_reason @(posedge clk_i);
    cases: coverpoint hit_drop_kind iff (hit_drop) {
      bins short_frame = {CntDropShort}; bins long_frame = {CntDropLong}; bins bad_keep = {CntDropKeep};
      bins no_cell = {CntDropNocell}; bins aborted = {CntDropAborted};
    }
  endgroup

  covergroup keep_position @(posedge clk_i);
    cases: coverpoint hit_keep_position iff (hit_keep) {
      bins start_word = {0}; bins middle_word = {1}; bins last_word = {2};
    }
  endgroup

  class_at_rate class_at_rate_inst = new;
  frame_length  frame_length_inst  = new;
  longest_frame longest_frame_inst = new;
  one_byte_over one_byte_over_inst = new;
  drop_reason   drop_reason_inst   = new;
  keep_position keep_position_inst = new;

  reason_order:           cover property (@(posedge clk_i) reason_order_q);
  dropped_then_cut:       cover property (@(posedge clk_i) dropped_then_cut_q);
  pool_full:              cover property (@(posedge clk_i) pool_full_q);
  class_at_max:           cover property (@(posedge clk_i) class_at_max_q);
  class_at_reserved:      cover property (@(posedge clk_i) class_at_reserved_q);
  reservation_while_full: cover property (@(posedge clk_i) reservation_while_full_q);
  start_in_first_ready:   cover property (@(posedge clk_i) start_in_first_ready_q);
  apb_in_first_ready:     cover property (@(posedge clk_i) apb_in_first_ready_q);
  orphan_after_reset:     cover property (@(posedge clk_i) orphan_after_reset_q);
  refused_first_word:     cover property (@(posedge clk_i) refused_first_word_q);
  nocell_mixed:           cover property (@(posedge clk_i) nocell_mixed_q);
  line_rate_run:          cover property (@(posedge clk_i) line_rate_run_q);

  // LINK RATE
  rate_change_waiting:         cover property (@(posedge clk_i) rate_change_waiting_q);
  rate_change_cancelled_start: cover property (@(posedge clk_i) rate_change_cancelled_start_q);
  rate_change_idle:            cover property (@(posedge clk_i) rate_change_idle_q);
  rate_change_negative_credit: cover property (@(posedge clk_i) rate_change_negative_credit_q);

  // CQF
  cqf_boundary_in_frame: cover property (@(posedge clk_i) cqf_boundary_in_frame_q);

  // GATE LIST
  covergroup gate_opening_met @(posedge clk_i);
    cases: coverpoint hit_opening_rate iff (hit_opening) {
      bins gbps_1 = {0}; bins gbps_2_5 = {1}; bins gbps_5 = {2}; bins gbps_10 = {3};
    }
  endgroup

  gate_opening_met gate_opening_met_inst = new;

  change_in_extension:     cover property (@(posedge clk_i) change_in_extension_q);
  close_at_64_bytes:       cover property (@(posedge clk_i) close_at_64_bytes_q);
  backward_step_mid_cycle: cover property (@(posedge clk_i) backward_step_mid_cycle_q);
  forward_step_backlog:    cover property (@(posedge clk_i) forward_step_backlog_q);
  nowindow_counted:        cover property (@(posedge clk_i) nowindow_counted_q);
  base_time_past:          cover property (@(posedge clk_i) base_time_past_q);
  last_entry_cut:          cover property (@(posedge clk_i) last_entry_cut_q);
  list_1024:               cover property (@(posedge clk_i) list_1024_q);
  pending_cancelled:       cover property (@(posedge clk_i) pending_cancelled_q);
  locked_write_refused:    cover property (@(posedge clk_i) locked_write_refused_q);
  config_change_on_wire:   cover property (@(posedge clk_i) config_change_on_wire_q);

  // PREEMPTION
  covergroup cut_size_rate @(posedge clk_i);
    add_frag_size_value: coverpoint hit_cut_size iff (hit_cut) {
      bins size_0 = {0}; bins size_1 = {1}; bins size_2 = {2}; bins size_3 = {3};
    }
    link_rate: coverpoint hit_cut_rate iff (hit_cut) {
      bins gbps_1 = {0}; bins gbps_2_5 = {1}; bins gbps_5 = {2}; bins gbps_10 = {3};
    }
    cases: cross add_frag_size_value, link_rate;
  endgroup

  cut_size_rate cut_size_rate_inst = new;

  remainder_60:               cover property (@(posedge clk_i) remainder_60_q);
  uncut_longest:              cover property (@(posedge clk_i) uncut_longest_q);
  fragment_count_wrap:        cover property (@(posedge clk_i) fragment_count_wrap_q);
  frame_count_wrap:           cover property (@(posedge clk_i) frame_count_wrap_q);
  verified_drop_mid_fragment: cover property (@(posedge clk_i) verified_drop_mid_fragment_q);
  verified_drop_remainder:    cover property (@(posedge clk_i) verified_drop_remainder_q);
  status_change_remainder:    cover property (@(posedge clk_i) status_change_remainder_q);
  refused_express_after_cut:  cover property (@(posedge clk_i) refused_express_after_cut_q);
  refused_resume:             cover property (@(posedge clk_i) refused_resume_q);
  reset_remainder:            cover property (@(posedge clk_i) reset_remainder_q);
  cut_for_hold:               cover property (@(posedge clk_i) cut_for_hold_q);
  resume_after_express:       cover property (@(posedge clk_i) resume_after_express_q);
  remainder_discarded:        cover property (@(posedge clk_i) remainder_discarded_q);
  remainder_counted:          cover property (@(posedge clk_i) remainder_counted_q);

`endif

endmodule
