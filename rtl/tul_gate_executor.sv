// Runs the operational list against the transmit instant and derives gate state and time left.
module tul_gate_executor
  import tul_pkg::*;
  import tul_gate_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    // TIME
    input logic      time_valid_i,
    input time_ns_t  time_i,
    input interval_t delta_i,
    input logic      step_i,

    // CONFIGURATION
    input logic                  enabled_i,
    input logic [NumClasses-1:0] admin_states_i,

    // LISTS
    input  logic                          oper_bank_i,
    input  logic                          pend_valid_i,
    input  time_ns_t                      pend_time_i,
    input  interval_t                     pend_cycle_i,
    input  interval_t                     pend_ext_i,
    input  time_ns_t                      pend_base_i,
    input  logic       [ListLenWidth-1:0] pend_effective_i,
    input  time_left_t                    pend_longest_i  [NumClasses],
    input  logic                          swap_ok_i,
    input  logic                          install_i,
    output logic                          near_o,
    output logic                          swap_o,
    output logic                          leap_o,  // the swap is made by a step, two cycles late

    // LIST RAM, READ ONLY AND NEVER REFUSED
    output logic        req_o,
    output list_addr_t  addr_o,
    input  list_entry_t rdata_i,

    // SHARED REDUCER, FOR THE RESYNC
    output reduce_req_t reduce_req_o,
    input  reduce_rsp_t reduce_rsp_i,

    // STATE AT THE TRANSMIT INSTANT
    output logic       [Classes-1:0] open_o,
    output time_left_t               time_left_o[Classes],
    output time_left_t               longest_o  [Classes],
    output logic                     hold_o
);

  `include "tul_assert.svh"

  localparam int unsigned ArmWindowBits = 34;  // arm when the change is closer than 2^34 ns
  localparam int unsigned FreezeNs = 256;  // room to load entry 0 of the new list
  localparam int unsigned LockAheadNs = MaxFrameWireNs + FreezeNs;
  localparam int unsigned ResyncAheadNs = 1024;  // a resync places the list this far ahead
  localparam int unsigned DeltaBits = $clog2(StepLimitFrac / longint'(FracUnitsPerNs) + 2);

  function automatic rem_t to_rem(interval_t value);
    return rem_t'({4'd0, value});
  endfunction

  typedef enum logic [2:0] {
    ExOff,
    ExNoList,
    ExRun,
    ExResync
  } exec_mode_e;

  // DELTA
  // Every relative time below is held against the previous instant and moved by delta each cycle.
  rem_t delta;
  logic track;

  assign delta = to_rem(delta_i);
  assign track = time_valid_i && !step_i;

  // OPERATIONAL LIST PARAMETERS
  logic list_valid_q;
  interval_t list_cycle_q;
  logic [IntervalWidth:0] list_cycle_ext_q;  // cycle time plus extension
  time_ns_t list_base_q;
  logic [ListLenWidth-1:0] list_effective_q;
  logic list_single_q;
  list_entry_t first_q;  // entry 0

  // EXECUTION STATE
  exec_mode_e mode_q;
  logic [NumClasses-1:0] cur_gates_q;
  logic cur_hold_q;
  logic [NumClasses-1:0][CloseWidth-1:0] cur_close_q;
  list_index_t cur_index_q;
  interval_t cur_end_q;  // end offset as compiled
  logic cur_last_q;
  logic cur_cycle_end_q;  // the entry ends the cycle
  logic lead_in_q;  // placed by a resync, not yet started
  rem_t rem_start_q;
  rem_t rem_end_q;
  rem_t rem_cycle_q;
  logic endless_q;  // no cycle boundary ahead (single entry, no list)
  rem_t pos_q;  // instant minus cycle start
  logic [IntervalWidth:0] cycle_len_q;
  logic stretched_q;  // the cycle runs past its nominal end to the change
  rem_t rem_free_cycle_q;  // end of the current cycle without a cut or extension
  time_left_t longest_q[Classes];

  // NEXT ENTRY
  logic next_valid_q;
  list_entry_t next_q;
  rem_t rem_next_q;  // end offset of the entry itself, not cut by the cycle end
  logic next_cycle_end_q;

  // NEXT CYCLE PLAN
  /* verilator lint_off UNUSEDSIGNAL */
  logic plan_ready_q;  // read by assertions only
  /* verilator lint_on UNUSEDSIGNAL */
  rem_t rem_plan_cycle_q;
  rem_t rem_plan_first_q;
  logic [IntervalWidth:0] plan_len_q;
  logic plan_first_end_q;
  logic plan_cut_q;  // the plan above ends the next cycle at the change
  logic plan_current_q;  // the plan above saw the arming state now in force
  logic use_cut;

  // Change published near the end of a cycle it extends
  // The arming and the planner take ten cycles to move the end of the cycle in progress, so a
  // change published just before that end is compared here with the cycle in absolute time, and
  // the executor holds the crossing until the plan has stretched the cycle. The ends follow a new
  // cycle three clock cycles late, which is harmless because no cycle is that short.
  time_ns_t time_prev_q;
  time_ns_t start_at_q;  // start of the cycle in progress
  time_ns_t end_at_q;  // its end as planned
  time_ns_t ext_end_at_q;  // its end with the full extension
  logic stretch_due_q;  // the published change lies between the two
  logic hold_end;

  assign hold_end = stretch_due_q && pend_valid_i;

  // PENDING CHANGE
  logic armed_q;
  rem_t rem_change_q;
  rem_t rem_swap_cycle_q;
  rem_t rem_swap_first_q;
  list_entry_t new_first_q;
  logic [IntervalWidth:0] new_cycle_ext;
  logic new_single;
  time_left_t extra_q[Classes];  // time left beyond the change for entry 0 of the new list

  logic [NumClasses-1:0] new_gates;
  logic [NumClasses-1:0][CloseWidth-1:0] new_close;

  assign new_gates     = new_first_q.gates;
  assign new_close     = new_first_q.close;
  assign new_cycle_ext = {1'b0, pend_cycle_i} + {1'b0, pend_ext_i};
  assign new_single    = pend_effective_i == ListLenWidth'(1);

  // BOUNDARY CROSSINGS
  rem_t rem_cycle_now;  // cycle end in force, without an extension that a cancel drops
  logic cross_end;
  logic cross_cycle;
  logic cross_change;
  logic cross_start;
  logic do_swap;
  logic do_cycle;
  logic do_next;

  // A delta larger than the step limit comes with step_i, and every crossing counts only while the
  // time is tracked. A crossing is therefore decided by the register and the low bits of delta,
  // which keeps the long compares off the path from delta_i to swap_o.
  function automatic logic crossed(rem_t remaining, logic [DeltaBits-1:0] advance);
    return remaining <= 0
        || (remaining < rem_t'(2 ** DeltaBits) && remaining[DeltaBits-1:0] <= advance);
  endfunction

  logic [DeltaBits-1:0] delta_low;

  assign delta_low = delta_i[DeltaBits-1:0];
  assign cross_end = crossed(rem_end_q, delta_low);
  assign cross_cycle = !endless_q && crossed(rem_cycle_now, delta_low);
  assign cross_change = armed_q && crossed(rem_change_q, delta_low);
  assign cross_start = crossed(rem_start_q, delta_low);

  assign do_swap = track && (mode_q == ExRun || mode_q == ExNoList) && cross_change && swap_ok_i;
  assign do_cycle = track && mode_q == ExRun && !do_swap && cross_cycle && !hold_end;
  assign do_next  = track && mode_q == ExRun && !do_swap && !do_cycle && !endless_q
                && !cur_cycle_end_q && !lead_in_q && cross_end;

  // RESYNC
  logic                            resync_start;
  logic                            resync_req;
  list_addr_t                      resync_addr;
  logic                            resync_done;
  logic        [IntervalWidth+1:0] resync_pos;
  logic                            resync_stretched;
  logic        [  IntervalWidth:0] resync_len;
  list_index_t                     resync_index;
  list_entry_t                     resync_entry;
  list_entry_t                     resync_first;
  rem_t                            rem_target_q;
  logic                            late_swap_q;
  logic                            placed_stretched_q;  // last entry of an extended cycle loaded
  logic                            resync_owed_q;

  assign resync_start = time_valid_i && list_valid_q && enabled_i
                     && (mode_q == ExOff || step_i || late_swap_q || resync_owed_q);

  // STEP ACROSS THE CHANGE
  // A step that lands less than ResyncAheadNs before a pending change time, or past it, swaps to
  // the new list first and resyncs that list. A resync of the old list would place it past the
  // change, and the arming would then walk its entries after the fact. The swap is made exactly
  // two cycles after the step, one cycle after the lock request, which is two cycles after the
  // first sample of the new time, and leap_o lets the release count make up for them.
  time_ns_t change_gap;
  logic     leap_q;  // lock requested for a swap owed to a step
  logic     leap_due_q;
  logic     do_leap;

  assign change_gap = pend_time_i - time_i;
  assign do_leap = leap_due_q && swap_ok_i && enabled_i && time_valid_i && !step_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leap_q     <= 1'b0;
      leap_due_q <= 1'b0;
    end else begin
      leap_q <= step_i && time_valid_i && enabled_i && pend_valid_i
             && $signed(change_gap) <= $signed(TimeWidth'(ResyncAheadNs));
      leap_due_q <= leap_q && !step_i;
    end
  end

  tul_gate_resync #(
      .AheadNs(ResyncAheadNs)
  ) u_resync (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (resync_start),
      .time_i        (time_i),
      .base_i        (list_base_q),
      .cycle_i       (list_cycle_q),
      .effective_i   (list_effective_q),
      .bank_i        (oper_bank_i),
      .change_valid_i(pend_valid_i),
      .change_gap_i  (change_gap),
      .cycle_ext_i   (list_cycle_ext_q),
      .req_o         (resync_req),
      .addr_o        (resync_addr),
      .rdata_i       (rdata_i),
      .reduce_req_o  (reduce_req_o),
      .reduce_rsp_i  (reduce_rsp_i),
      .done_o        (resync_done),
      .pos_o         (resync_pos),
      .stretched_o   (resync_stretched),
      .len_o         (resync_len),
      .index_o       (resync_index),
      .entry_o       (resync_entry),
      .first_o       (resync_first)
  );

  // ARMING
  // The change time is armed once it is near, after entry 0 of the new list has been read.
  typedef enum logic [2:0] {
    ArIdle,
    ArCheck,
    ArRead,
    ArData,
    ArExtra,
    ArDone
  } arm_state_e;

  arm_state_e arm_state_q;
  time_ns_t   change_distance_q;
  logic       arm_req;
  logic       disarm;
  logic       arm_now;
  logic       distance_near;
  logic       distance_past;

  assign distance_past = change_distance_q[TimeWidth-1];
  assign distance_near = change_distance_q[TimeWidth-1:ArmWindowBits] == '0;
  assign disarm = (armed_q || arm_state_q != ArIdle)
               && (!pend_valid_i || step_i || mode_q == ExOff);
  assign arm_now = arm_state_q == ArDone && !disarm;

  // TIME LEFT BEYOND THE CHANGE
  logic       [IntervalWidth:0] beyond_first[Classes];
  time_left_t                   extra_next  [Classes];

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      beyond_first[c] = {1'b0, new_first_q.end_offset} + (IntervalWidth + 1)'(new_close[c]);
      if (!new_gates[c]) begin
        extra_next[c] = '0;
      end else if (beyond_first[c] > (IntervalWidth + 1)'(TimeLeftMax)) begin
        extra_next[c] = TimeLeftMax;
      end else begin
        extra_next[c] = beyond_first[c][TimeLeftWidth-1:0];
      end
    end
  end

  // PLANNER
  // Recomputes the length of the current and the next cycle after any event that moves them.
  typedef enum logic [2:0] {
    PlIdle,
    PlChange,
    PlCut,
    PlCalc,
    PlApply,
    PlNext,
    PlNextLen,
    PlResume
  } plan_state_e;

  plan_state_e                   plan_state_q;
  rem_t                          change_from_start_q;  // change time minus cycle start
  logic        [IntervalWidth:0] cut_len_q;
  rem_t                          rem_cut_cycle_q;
  rem_t                          rem_cut_end_q;
  logic                          cut_cycle_end_q;
  rem_t                          next_from_start_q;  // change time minus next cycle start
  logic                          plan_restart;
  logic                          plan_redo;
  logic                          list_loaded;

  // NEXT ENTRY FETCH
  typedef enum logic [1:0] {
    FeIdle,
    FeData,
    FeCalc
  } fetch_state_e;

  fetch_state_e fetch_state_q;
  list_entry_t  fetch_q;
  logic         fetch_read;
  logic         fetch_req;
  logic         fetch_kill;
  list_index_t  fetch_index;

  // The read does not wait for the crossings of its cycle, which settle too late for the RAM
  // address. A crossing in that cycle drops the data and the next cycle reads for the new entry,
  // so an extra read is made only when a boundary comes before the successor has been read.
  assign fetch_index = cur_index_q + 1'b1;
  assign fetch_read = fetch_state_q == FeIdle && mode_q == ExRun && !endless_q && !cur_cycle_end_q
                   && !next_valid_q && !resync_req && track;
  assign fetch_req = fetch_read && !fetch_kill;
  assign arm_req = arm_state_q == ArRead && !resync_req && !fetch_read;

  always_comb begin
    req_o  = resync_req || fetch_read || arm_req;
    addr_o = resync_addr;
    if (!resync_req) begin
      addr_o = fetch_read ? {oper_bank_i, fetch_index} : {!oper_bank_i, list_index_t'(0)};
    end
  end

  // MAIN STATE
  logic                   resync_load_q;
  logic                   resync_load;
  rem_t                   resync_pos_q;  // instant minus cycle start, for the resync entry
  logic [IntervalWidth:0] first_end;

  // A result is dropped when a restart, a disable or a sample without a plain advance meets it.
  // The restart that always follows such a sample places the list again, and the delta of that
  // sample is not the advance, so the placement could not be moved by it.
  assign resync_load = resync_load_q && mode_q == ExResync && enabled_i && track && !resync_start;
  assign first_end   = {1'b0, first_q.end_offset};
  assign list_loaded = do_swap || resync_load;

  // The entry in force in a new list is chosen by the mode rather than by the event, so that its
  // wide load hangs on list_loaded and do_swap keeps the small fanout that swap_o needs.
  list_entry_t loaded_entry;

  assign loaded_entry = (mode_q == ExResync) ? resync_entry : new_first_q;

  // A new cycle or list invalidates the plan. Arming and disarming keep the old plan usable until
  // the new one is ready, which only matters when the cycle ends within the few cycles of planning.
  logic plan_apply;
  logic unplanned;
  logic extended;
  logic moved;  // cut or extended by the armed change

  assign plan_restart = list_loaded || do_cycle;
  assign plan_redo = arm_now || (disarm && armed_q);
  assign plan_apply = plan_state_q == PlApply && !plan_restart && !plan_redo && !do_next
                   && !(placed_stretched_q && !armed_q);
  assign fetch_kill = plan_restart || do_next;

  // A cancelled change must not leave its cut in force. The next cycle starts without the change,
  // and a cycle that was cut or extended ends at its own end again, at once, because the replanning
  // takes six cycles, a boundary can fall inside them and the time left must follow the cancel.
  assign use_cut = plan_cut_q && !disarm;
  assign unplanned = disarm && armed_q;
  assign extended = cycle_len_q > {1'b0, list_cycle_q};
  assign moved = cycle_len_q != {1'b0, list_cycle_q};
  assign rem_cycle_now = (unplanned && moved) ? rem_free_cycle_q : rem_cycle_q;

  // Next cycle without the change, from the end of the current one
  rem_t free_cycle_end;
  rem_t free_first_end;

  assign free_cycle_end = rem_cycle_now + to_rem(list_cycle_q) - delta;
  assign free_first_end = rem_cycle_now + rem_t'(first_end) - delta;

  // Next entry against the cycle end
  // The prefetched entry is kept through a replan, and whether it ends the cycle is worked out
  // again every cycle against the length the cycle will have next. A cancel or a cut that lands
  // just before the end of a short entry therefore never leaves the executor without its successor.
  // Without a cut or an extension only the last entry ends the cycle.
  logic                        next_last;
  interval_t                   next_end;
  logic      [IntervalWidth:0] next_len;
  logic                        next_ends_cycle;
  logic                        next_ends_now;

  assign next_last = (fetch_state_q == FeCalc) ? fetch_q.last : next_q.last;
  assign next_end = (fetch_state_q == FeCalc) ? fetch_q.end_offset : next_q.end_offset;
  assign next_len = (plan_state_q == PlApply && !plan_redo) ? cut_len_q : cycle_len_q;
  assign next_ends_cycle = next_last || (!(unplanned && moved) && {1'b0, next_end} >= next_len);
  assign next_ends_now = (unplanned && moved) ? next_q.last : next_cycle_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q           <= ExOff;
      list_valid_q     <= 1'b0;
      list_cycle_q     <= '0;
      list_cycle_ext_q <= '0;
      list_base_q      <= '0;
      list_effective_q <= '0;
      list_single_q    <= 1'b1;
      first_q          <= '0;
      cur_gates_q      <= '1;
      cur_hold_q       <= 1'b0;
      cur_close_q      <= '1;
      cur_index_q      <= '0;
      cur_end_q        <= '0;
      cur_last_q       <= 1'b1;
      cur_cycle_end_q  <= 1'b1;
      lead_in_q        <= 1'b0;
      rem_start_q      <= '0;
      rem_end_q        <= '0;
      rem_cycle_q      <= '0;
      endless_q        <= 1'b1;
      pos_q            <= '0;
      cycle_len_q      <= '0;
      stretched_q      <= 1'b0;
      rem_free_cycle_q <= '0;
      for (int c = 0; c < Classes; c++) begin
        longest_q[c] <= TimeLeftMax;
      end
      next_valid_q     <= 1'b0;
      next_q           <= '0;
      rem_next_q       <= '0;
      next_cycle_end_q <= 1'b0;
      rem_target_q     <= '0;
      resync_load_q    <= 1'b0;
      resync_pos_q     <= '0;
      late_swap_q      <= 1'b0;
      fetch_state_q    <= FeIdle;
      fetch_q          <= '0;
    end else begin
      resync_load_q    <= 1'b0;
      if (resync_start) begin
        late_swap_q <= 1'b0;
      end

      // Tracked times move with the instant
      rem_start_q      <= rem_start_q - delta;
      rem_end_q        <= rem_end_q - delta;
      rem_cycle_q      <= rem_cycle_q - delta;
      rem_free_cycle_q <= rem_free_cycle_q - delta;
      rem_next_q       <= rem_next_q - delta;
      rem_target_q     <= rem_target_q - delta;
      pos_q            <= pos_q + delta;
      if (lead_in_q && track && cross_start) begin
        lead_in_q <= 1'b0;
      end

      // List parameters taken over at an install other than the swap at the change time
      if (install_i && !do_swap) begin
        list_valid_q     <= 1'b1;
        list_cycle_q     <= pend_cycle_i;
        list_cycle_ext_q <= new_cycle_ext;
        list_base_q      <= pend_base_i;
        list_effective_q <= pend_effective_i;
        list_single_q    <= new_single;
        for (int c = 0; c < Classes; c++) begin
          longest_q[c] <= pend_longest_i[c];
        end
      end

      // MODE
      if (!enabled_i) begin
        mode_q    <= ExOff;
        endless_q <= 1'b1;
        lead_in_q <= 1'b0;
      end else if (resync_start) begin
        mode_q       <= ExResync;
        rem_target_q <= to_rem(interval_t'(ResyncAheadNs));
      end else if (mode_q == ExOff) begin
        mode_q      <= ExNoList;
        cur_gates_q <= admin_states_i;
        cur_hold_q  <= 1'b0;
        cur_close_q <= '1;
        endless_q   <= 1'b1;
        lead_in_q   <= 1'b0;
      end else if (mode_q == ExResync && resync_done && track) begin
        resync_pos_q  <= rem_t'(resync_pos) - rem_target_q + delta;
        resync_load_q <= 1'b1;
      end

      // RESYNC LOAD
      if (resync_load) begin
        mode_q       <= ExRun;
        lead_in_q    <= 1'b1;
        rem_start_q  <= to_rem(resync_entry.start_offset) - resync_pos_q - delta;
        rem_end_q    <= to_rem(resync_entry.end_offset) - resync_pos_q - delta;
        rem_cycle_q  <= rem_t'(resync_len) - resync_pos_q - delta;
        pos_q        <= resync_pos_q + delta;
        cycle_len_q  <= resync_len;
        stretched_q  <= resync_stretched;
        endless_q    <= list_single_q;
        next_valid_q <= 1'b0;
      end
      if (resync_load) begin
        rem_free_cycle_q <= to_rem(list_cycle_q) - resync_pos_q - delta;
      end
      if (resync_load && resync_stretched) begin
        rem_end_q <= rem_t'(resync_len) - resync_pos_q - delta;
      end

      // The install above takes the list parameters, and the resync follows in the next cycle.
      if (do_leap) begin
        late_swap_q <= 1'b1;
      end

      // ENTRY IN FORCE IN A NEW LIST
      if (list_loaded) begin
        first_q         <= (mode_q == ExResync) ? resync_first : new_first_q;
        cur_gates_q     <= loaded_entry.gates;
        cur_hold_q      <= loaded_entry.hold;
        cur_close_q     <= loaded_entry.close;
        cur_index_q     <= (mode_q == ExResync) ? resync_index : '0;
        cur_end_q       <= loaded_entry.end_offset;
        cur_last_q      <= loaded_entry.last;
        cur_cycle_end_q <= loaded_entry.last;
      end

      // SWAP TO THE NEW LIST AT THE CHANGE TIME
      if (do_swap) begin
        mode_q           <= ExRun;
        list_valid_q     <= 1'b1;
        list_cycle_q     <= pend_cycle_i;
        list_cycle_ext_q <= new_cycle_ext;
        list_base_q      <= pend_base_i;
        list_effective_q <= pend_effective_i;
        list_single_q    <= new_single;
        for (int c = 0; c < Classes; c++) begin
          longest_q[c] <= pend_longest_i[c];
        end
        lead_in_q        <= 1'b0;
        rem_end_q        <= rem_swap_first_q - delta;
        rem_cycle_q      <= rem_swap_cycle_q - delta;
        rem_free_cycle_q <= rem_swap_cycle_q - delta;
        pos_q            <= delta - rem_change_q;
        cycle_len_q      <= {1'b0, pend_cycle_i};
        stretched_q      <= 1'b0;
        endless_q        <= new_single;
        next_valid_q     <= 1'b0;
        late_swap_q      <= rem_change_q < 0;
      end

      // CUT OR EXTENSION DROPPED BY A CANCEL
      if (unplanned && moved) begin
        cycle_len_q <= {1'b0, list_cycle_q};
        stretched_q <= 1'b0;
        rem_cycle_q <= rem_free_cycle_q - delta;
        if (cur_cycle_end_q) begin
          cur_cycle_end_q <= cur_last_q;
          rem_end_q <= (cur_last_q ? rem_free_cycle_q : to_rem(cur_end_q) - pos_q) - delta;
        end
      end

      // NEW CYCLE OF THE SAME LIST
      if (do_cycle) begin
        cur_gates_q      <= first_q.gates;
        cur_hold_q       <= first_q.hold;
        cur_close_q      <= first_q.close;
        cur_index_q      <= '0;
        cur_end_q        <= first_q.end_offset;
        cur_last_q       <= first_q.last;
        cur_cycle_end_q  <= use_cut ? plan_first_end_q : first_q.last;
        rem_end_q        <= use_cut ? rem_plan_first_q - delta : free_first_end;
        rem_cycle_q      <= use_cut ? rem_plan_cycle_q - delta : free_cycle_end;
        rem_free_cycle_q <= free_cycle_end;
        pos_q            <= delta - rem_cycle_now;
        cycle_len_q      <= use_cut ? plan_len_q : {1'b0, list_cycle_q};
        stretched_q      <= use_cut && plan_len_q > {1'b0, list_cycle_q};
        next_valid_q     <= 1'b0;
      end

      // NEXT ENTRY OF THE SAME CYCLE
      if (do_next) begin
        cur_gates_q     <= next_q.gates;
        cur_hold_q      <= next_q.hold;
        cur_close_q     <= next_q.close;
        cur_index_q     <= cur_index_q + 1'b1;
        cur_end_q       <= next_q.end_offset;
        cur_last_q      <= next_q.last;
        cur_cycle_end_q <= next_ends_now;
        rem_end_q       <= (next_ends_now ? rem_cycle_now : rem_next_q) - delta;
        next_valid_q    <= 1'b0;
      end

      // PLAN APPLIED TO THE CURRENT CYCLE
      if (plan_apply) begin
        cycle_len_q     <= cut_len_q;
        stretched_q     <= cut_len_q > {1'b0, list_cycle_q};
        rem_cycle_q     <= rem_cut_cycle_q - delta;
        rem_end_q       <= rem_cut_end_q - delta;
        cur_cycle_end_q <= cut_cycle_end_q;
      end

      next_cycle_end_q <= next_ends_cycle;

      // FETCH
      if (fetch_kill) begin
        fetch_state_q <= FeIdle;
      end else begin
        unique case (fetch_state_q)
          FeIdle:  if (fetch_req) fetch_state_q <= FeData;
          FeData: begin
            fetch_q       <= rdata_i;
            fetch_state_q <= FeCalc;
          end
          FeCalc: begin
            next_q        <= fetch_q;
            rem_next_q    <= to_rem(fetch_q.end_offset) - pos_q - delta;
            next_valid_q  <= 1'b1;
            fetch_state_q <= FeIdle;
          end
          default: fetch_state_q <= FeIdle;
        endcase
      end
    end
  end

  // ARMING AND PLANNING STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_state_q       <= ArIdle;
      armed_q           <= 1'b0;
      change_distance_q <= '0;
      rem_change_q      <= '0;
      rem_swap_cycle_q  <= '0;
      rem_swap_first_q  <= '0;
      new_first_q       <= '0;
      for (int c = 0; c < Classes; c++) begin
        extra_q[c] <= '0;
      end
      plan_state_q        <= PlIdle;
      plan_ready_q        <= 1'b0;
      change_from_start_q <= '0;
      cut_len_q           <= '0;
      rem_cut_cycle_q     <= '0;
      rem_cut_end_q       <= '0;
      cut_cycle_end_q     <= 1'b0;
      next_from_start_q   <= '0;
      rem_plan_cycle_q    <= '0;
      rem_plan_first_q    <= '0;
      plan_len_q          <= '0;
      plan_first_end_q    <= 1'b0;
      plan_cut_q          <= 1'b0;
      plan_current_q      <= 1'b0;
      time_prev_q         <= '0;
      start_at_q          <= '0;
      end_at_q            <= '0;
      ext_end_at_q        <= '0;
      stretch_due_q       <= 1'b0;
    end else begin
      rem_change_q     <= rem_change_q - delta;
      rem_swap_cycle_q <= rem_swap_cycle_q - delta;
      rem_swap_first_q <= rem_swap_first_q - delta;
      rem_cut_cycle_q  <= rem_cut_cycle_q - delta;
      rem_cut_end_q    <= rem_cut_end_q - delta;
      rem_plan_cycle_q <= rem_plan_cycle_q - delta;
      rem_plan_first_q <= rem_plan_first_q - delta;
      if (unplanned) begin
        plan_cut_q <= 1'b0;
      end

      // CYCLE IN ABSOLUTE TIME
      time_prev_q   <= time_i;
      start_at_q    <= time_prev_q - time_ns_t'(pos_q);
      end_at_q      <= start_at_q + time_ns_t'(cycle_len_q);
      ext_end_at_q  <= start_at_q + time_ns_t'(list_cycle_ext_q);
      stretch_due_q <= pend_valid_i && pend_time_i > end_at_q && pend_time_i <= ext_end_at_q;

      // ARM
      if (disarm || do_swap) begin
        arm_state_q <= ArIdle;
        armed_q     <= 1'b0;
      end else begin
        unique case (arm_state_q)
          ArIdle: begin
            if (pend_valid_i && !armed_q && mode_q != ExOff && mode_q != ExResync && track) begin
              change_distance_q <= pend_time_i - time_i;
              arm_state_q       <= ArCheck;
            end
          end
          ArCheck: begin
            if (!track) begin
              arm_state_q <= ArIdle;
            end else if (distance_near || distance_past) begin
              rem_change_q <= distance_past ? rem_t'(-1) : rem_t'(change_distance_q) - delta;
              arm_state_q  <= ArRead;
            end else begin
              arm_state_q <= ArIdle;
            end
          end
          ArRead:  if (arm_req) arm_state_q <= ArData;
          ArData: begin
            new_first_q <= rdata_i;
            arm_state_q <= ArExtra;
          end
          ArExtra: begin
            for (int c = 0; c < Classes; c++) begin
              extra_q[c] <= extra_next[c];
            end
            rem_swap_cycle_q <= rem_change_q + to_rem(pend_cycle_i) - delta;
            rem_swap_first_q <= rem_change_q + to_rem(new_first_q.end_offset) - delta;
            arm_state_q      <= ArDone;
          end
          ArDone: begin
            armed_q     <= 1'b1;
            arm_state_q <= ArIdle;
          end
          default: arm_state_q <= ArIdle;
        endcase
      end

      // PLAN
      // A new cycle that starts from a current plan needs only the plan of the cycle after it.
      if (plan_restart) begin
        plan_ready_q   <= 1'b0;
        plan_current_q <= 1'b0;
        if (do_cycle && !list_loaded && !plan_redo && plan_current_q) begin
          plan_state_q <= PlResume;
        end else if (mode_q == ExRun || list_loaded) begin
          plan_state_q <= PlChange;
        end else begin
          plan_state_q <= PlIdle;
        end
      end else if (plan_redo) begin
        plan_current_q <= 1'b0;
        if (mode_q == ExRun) begin
          plan_state_q <= PlChange;
        end
      end else if (do_next && (plan_state_q == PlCalc || plan_state_q == PlApply)) begin
        plan_state_q <= PlCut;
      end else begin
        unique case (plan_state_q)
          PlIdle: ;

          // Change time relative to the current cycle start, constant within the cycle
          PlChange: begin
            change_from_start_q <= rem_change_q + pos_q;
            if (endless_q) begin
              plan_ready_q <= 1'b1;
              plan_state_q <= PlIdle;
            end else begin
              plan_state_q <= PlCut;
            end
          end

          // The current cycle ends at the change time if it lies within cycle time plus extension.
          PlCut: begin
            cut_len_q <= (armed_q && change_from_start_q <= rem_t'(list_cycle_ext_q))
                       ? change_from_start_q[IntervalWidth:0] : {1'b0, list_cycle_q};
            plan_state_q <= PlCalc;
          end

          PlCalc: begin
            cut_cycle_end_q <= cur_last_q || {1'b0, cur_end_q} >= cut_len_q;
            rem_cut_cycle_q <= rem_t'(cut_len_q) - pos_q - delta;
            rem_cut_end_q   <= ((cur_last_q || {1'b0, cur_end_q} >= cut_len_q)
                                ? rem_t'(cut_len_q) : to_rem(
                cur_end_q
            )) - pos_q - delta;
            plan_state_q <= PlApply;
          end

          PlApply: plan_state_q <= PlNext;

          PlResume: begin
            change_from_start_q <= rem_change_q + pos_q;
            cut_len_q           <= cycle_len_q;
            plan_state_q        <= PlNext;
          end

          PlNext: begin
            next_from_start_q <= change_from_start_q - rem_t'(cut_len_q);
            plan_state_q      <= PlNextLen;
          end

          // Length of the next cycle of the same list and its entry 0
          PlNextLen: begin
            plan_len_q <= (armed_q && next_from_start_q <= rem_t'(list_cycle_ext_q))
                        ? next_from_start_q[IntervalWidth:0] : {1'b0, list_cycle_q};
            plan_first_end_q <= first_q.last
                || ((armed_q && next_from_start_q <= rem_t'(list_cycle_ext_q))
                    && rem_t'(first_end) >= next_from_start_q);
            rem_plan_cycle_q <= rem_cycle_q
                + ((armed_q && next_from_start_q <= rem_t'(list_cycle_ext_q))
                   ? next_from_start_q : to_rem(
                list_cycle_q
            )) - delta;
            rem_plan_first_q <= rem_cycle_q
                + ((armed_q && next_from_start_q <= rem_t'(list_cycle_ext_q)
                    && rem_t'(first_end) >= next_from_start_q)
                   ? next_from_start_q : rem_t'(first_end)) - delta;
            plan_cut_q <= armed_q && next_from_start_q <= rem_t'(list_cycle_ext_q);
            plan_current_q <= 1'b1;
            plan_ready_q <= 1'b1;
            plan_state_q <= PlIdle;
          end

          default: plan_state_q <= PlIdle;
        endcase
      end
    end
  end

  // STEP INTO AN EXTENSION
  // The plan made before the change is armed again would end the loaded cycle at its nominal end,
  // which has passed, so it is not applied until then. A cancel before the swap begins places the
  // list again, because the entry in force under the list's own boundaries was never read. The
  // swap may have begun before the step, so the placement is let go only once the plan of the
  // armed change is in force as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_stretched_q <= 1'b0;
      resync_owed_q      <= 1'b0;
    end else if (resync_start || !enabled_i) begin
      placed_stretched_q <= 1'b0;
      resync_owed_q      <= 1'b0;
    end else if (resync_load && resync_stretched) begin
      placed_stretched_q <= 1'b1;
    end else if (placed_stretched_q && (!pend_valid_i || do_swap
                                        || (swap_ok_i && armed_q && plan_current_q))) begin
      placed_stretched_q <= 1'b0;
      resync_owed_q      <= !pend_valid_i;
    end
  end

  // REARM AFTER A RESYNC
  // A step or a disable drops the arming of a pending change. The gates are held closed after the
  // resync until the change is armed and planned again, because a time left taken earlier would
  // ignore it. Before the first list there is no resync, and the admin gates are held closed the
  // same way after a step and on enabling.
  logic rearm_q;  // gates held closed
  logic rearm_start;
  logic rearm_done;

  assign rearm_start = resync_start
                    || (step_i && time_valid_i && mode_q == ExNoList && pend_valid_i)
                    || (enabled_i && mode_q == ExOff && pend_valid_i);

  assign rearm_done = !pend_valid_i || do_swap || (armed_q && (plan_current_q || endless_q))
                   || (arm_state_q == ArCheck && track && !distance_near && !distance_past);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rearm_q <= 1'b0;
    end else if (rearm_start) begin
      rearm_q <= 1'b1;
    end else if (rearm_done) begin
      rearm_q <= 1'b0;
    end
  end

  // The change becomes final before any time left that counts on it can be outrun by a cancel:
  // once a frame reported to fit could still be on the wire at the change, and in a cycle that the
  // change extends once an open gate counts on the extension or the last entry is running.
  logic reach;

  assign near_o = leap_q || (armed_q && (rem_change_q <= rem_t'(LockAheadNs)
                                         || (extended && (cur_cycle_end_q || reach))));
  assign swap_o = do_swap || do_leap;
  assign leap_o = do_leap;

  // TIME LOST
  // The state below is moved by the delta of samples without a valid time while the time base
  // multiplies, so the gates of a list read closed until the resync that follows has placed it.
  logic time_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_lost_q <= 1'b0;
    end else begin
      time_lost_q <= !time_valid_i && list_valid_q;
    end
  end

  // The last entry of a stretched cycle is reported up to its nominal end until the change is
  // final. The lock rises one cycle after that entry starts and a cancel can still land in that
  // cycle, so an end at the change time would count on an extension that may be dropped.
  rem_t rem_report_end;

  assign rem_report_end = (stretched_q && cur_cycle_end_q) ? rem_free_cycle_q : rem_end_q;

  // The hold from before a step stays in force while the gates are held closed, so the hold of the
  // entry found comes into force with the first sample that follows the list.
  logic held_closed;

  assign held_closed = mode_q == ExResync || lead_in_q || rearm_q || late_swap_q || resync_owed_q
                    || time_lost_q;

  // TIME LEFT
  tul_gate_timeleft #(
      .Classes(Classes)
  ) u_timeleft (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .gates_i      (cur_gates_q),
      .close_i      (cur_close_q),
      .hold_i       (cur_hold_q && mode_q == ExRun),
      .closed_i     (held_closed),
      .keep_hold_i  (held_closed),
      .rem_end_i    (rem_report_end),
      .endless_i    (endless_q),
      .rem_nominal_i(rem_free_cycle_q),
      .extended_i   (extended),
      .final_i      (swap_ok_i),
      .armed_i      (armed_q),
      .rem_change_i (rem_change_q),
      .extra_i      (extra_q),
      .open_o       (open_o),
      .time_left_o  (time_left_o),
      .hold_o       (hold_o),
      .reach_o      (reach)
  );

  // LONGEST WINDOW
  // Delayed like the time left, so that it switches with the gates of the new list. A swap made by
  // a step skips the delay, because it comes two cycles after the first sample of the new list.
  time_left_t longest_a_q[Classes];
  time_left_t longest_b_q[Classes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Classes; c++) begin
        longest_a_q[c] <= TimeLeftMax;
        longest_b_q[c] <= TimeLeftMax;
      end
    end else begin
      for (int c = 0; c < Classes; c++) begin
        longest_a_q[c] <= list_valid_q ? longest_q[c] : TimeLeftMax;
        longest_b_q[c] <= longest_a_q[c];
        if (do_leap) begin
          longest_a_q[c] <= pend_longest_i[c];
          longest_b_q[c] <= pend_longest_i[c];
        end
      end
    end
  end

  assign longest_o = longest_b_q;

  // Entry fields that only the compiler and the list window use
  logic unused_fields;
  assign unused_fields = ^{first_q.interval, first_q.op, first_q.start_offset, first_q.hold_known,
                           next_q.interval, next_q.op, next_q.start_offset, next_q.hold_known,
                           loaded_entry.interval, loaded_entry.op, loaded_entry.start_offset,
                           loaded_entry.hold_known};

  // ASSERTIONS
  `TUL_ASSERT(tracked_delta_short, track |-> delta_i < interval_t'(2 ** DeltaBits), clk_i, rst_ni)
  `TUL_ASSERT(next_ready_in_time, do_next |-> next_valid_q, clk_i, rst_ni)
  `TUL_ASSERT(plan_ready_in_time, do_cycle |-> plan_ready_q, clk_i, rst_ni)
  `TUL_ASSERT(swap_only_when_armed, do_swap |-> armed_q, clk_i, rst_ni)
  `TUL_ASSERT(stretched_follows_length, mode_q == ExRun |-> stretched_q == extended, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(change_missed,
                    track && armed_q && !swap_ok_i && rem_change_q <= delta && mode_q == ExRun,
                    clk_i, rst_ni)
  `TUL_ASSERT(resync_before_target,
              resync_done && mode_q == ExResync && track |-> rem_target_q > delta, clk_i, rst_ni)
  `TUL_ASSERT(rearm_before_target, rearm_q && mode_q == ExRun && track |-> rem_target_q > delta,
              clk_i, rst_ni)
  `TUL_ASSERT(placed_stays_stretched,
              placed_stretched_q && mode_q == ExRun && pend_valid_i
              |-> stretched_q && cur_cycle_end_q,
              clk_i, rst_ni)
  `TUL_ASSERT(plan_keeps_placement, plan_apply && placed_stretched_q |-> cut_len_q == cycle_len_q,
              clk_i, rst_ni)
  `TUL_ASSERT(placed_before_change,
              resync_load && resync_stretched |-> rem_t'(resync_len) > resync_pos_q + delta,
              clk_i, rst_ni)

endmodule
