// Proof harness: a gate reported open stays open for the time left it reports.
module fv_gate_exclusion
  import tul_pkg::*;
  import tul_gate_pkg::*;
(
    input logic clk_i,
    input logic advance_four_i,  // the time advances 4 ns in this step, else 3 ns
    input logic publish_i        // the second change may be published in this step
);

  `include "tul_assert.svh"

  localparam int unsigned Classes = 4;
  localparam int unsigned Entries = 16;
  localparam int unsigned Latency = 3;  // time input to the outputs that describe it
  localparam int unsigned CheckedClass = 0;
  localparam int unsigned EndWidth = 10;  // offsets in the lists, cycle times up to 1,008 ns
  localparam int unsigned LengthWidth = 6;  // entry lengths up to 63 ns

  // The specification publishes a change time at least the wire time of the longest frame plus
  // the load time ahead, and a promise made before the change is known covers one frame at most.
  // Both are scaled down so that the trace stays short.
  localparam int unsigned FrameNs = 16;
  localparam int unsigned ChangeLeadNs = 48;
  localparam int unsigned PublishGap = 2;  // cycles from the first swap to the next publication
  localparam int unsigned SwapAheadNs = 24;  // change time at most this far ahead in the swap task

  // RESET
  // From reset the executor installs list A. Started while running, the executor is not reset and
  // its first state is any state that satisfies the running state invariants below, and only the
  // harness and the checker are reset in the first step.
  logic [1:0] reset_q = '0;
  logic       rst_n;
  logic       exec_rst_n;
  logic       first_step;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign first_step = reset_q == 2'b00;
`ifdef RUNNING
  assign rst_n      = reset_q[0];
  assign exec_rst_n = 1'b1;
`else
  assign rst_n      = reset_q[1];
  assign exec_rst_n = rst_n;
`endif

  // FREE LISTS
  // List A is installed into bank 1 by the first change, list B into bank 0 by the second. Each is
  // any list of up to 16 entries in compiled form. The values are registers without reset or
  // initial value that hold themselves, so the solver picks them once. Only the checked class has
  // gates and close times, and the other classes read closed.
  logic list_open[2][Entries];
  logic list_hold[2][Entries];
  logic [CloseWidth-1:0] list_close[2][Entries];
  logic [LengthWidth-1:0] list_length[2][Entries];
  logic [4:0] list_effective[2];
  logic [EndWidth-1:0] ext_a;  // cycle time extension of list A
  logic [NumClasses-1:0] admin_states;
  logic [7:0] start_time;
  logic [7:0] first_lead;
  logic [7:0] second_lead;

  always_ff @(posedge clk_i) begin
    list_open      <= list_open;
    list_hold      <= list_hold;
    list_close     <= list_close;
    list_length    <= list_length;
    list_effective <= list_effective;
    ext_a          <= ext_a;
    admin_states   <= admin_states;
    start_time     <= start_time;
    first_lead     <= first_lead;
    second_lead    <= second_lead;
  end

  logic [EndWidth-1:0] list_end[2][Entries];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      list_end[b][0] = EndWidth'(list_length[b][0]);
      for (int i = 1; i < Entries; i++)
      list_end[b][i] = list_end[b][i-1] + EndWidth'(list_length[b][i]);
    end
  end

  list_entry_t list_rom[2][Entries];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < Entries; i++) begin
        list_rom[b][i]                     = '0;
        list_rom[b][i].gates[CheckedClass] = list_open[b][i];
        list_rom[b][i].hold                = list_hold[b][i];
        list_rom[b][i].hold_known          = 1'b1;
        list_rom[b][i].close[CheckedClass] = list_close[b][i];
        list_rom[b][i].start_offset        = (i == 0) ? '0 : interval_t'(list_end[b][i-1]);
        list_rom[b][i].end_offset          = interval_t'(list_end[b][i]);
        list_rom[b][i].last                = 5'(i) == list_effective[b] - 1'b1;
      end
    end
  end

  // Close time of entry i from its end, as the compiler derives it from the successor
  function automatic logic [CloseWidth-1:0] close_after(int b, int i);
    logic [3:0] j;
    logic [CloseWidth:0] sum;
    j   = (5'(i) == list_effective[b] - 1'b1) ? 4'd0 : 4'(i + 1);
    sum = (CloseWidth + 1)'(list_length[b][j]) + (CloseWidth + 1)'(list_close[b][j]);
    if (!list_open[b][j]) return '0;
    return (sum > (CloseWidth + 1)'(CloseMax)) ? CloseMax : sum[CloseWidth-1:0];
  endfunction

  // LEGAL COMPILED LISTS
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      `TUL_ASSUME(list_effective[b] >= 5'd1 && list_effective[b] <= 5'(Entries))
      for (int i = 0; i < Entries; i++) begin
        if (5'(i) < list_effective[b]) begin
          `TUL_ASSUME(list_length[b][i] != '0)
          if (5'(i) != list_effective[b] - 1'b1) begin
            `TUL_ASSUME(list_length[b][i] >= LengthWidth'(MinIntervalNs))
          end
          `TUL_ASSUME(list_close[b][i] == close_after(b, i))
        end
      end
    end
    `TUL_ASSUME(first_lead >= 8'(ChangeLeadNs))
    `TUL_ASSUME(second_lead >= 8'(ChangeLeadNs))
  end

  // LIST RAM, READ DATA ONE CYCLE AFTER THE REQUEST
  logic        ram_req;
  list_addr_t  ram_addr;
  list_entry_t ram_rdata_q;

  always_ff @(posedge clk_i) begin
    if (ram_req) ram_rdata_q <= list_rom[ram_addr[ListIndexWidth]][ram_addr[3:0]];
  end

  // TIME, ADVANCING 3 OR 4 NS PER CYCLE
  logic [15:0] now_q;
  interval_t delta_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
`ifndef RUNNING
      now_q   <= 16'(start_time);
      delta_q <= '0;
`else
      now_q   <= now_q + (advance_four_i ? 16'd4 : 16'd3);
      delta_q <= advance_four_i ? 32'd4 : 32'd3;
`endif
    end else begin
      now_q   <= now_q + (advance_four_i ? 16'd4 : 16'd3);
      delta_q <= advance_four_i ? 32'd4 : 32'd3;
    end
  end

  // CHANGES
  // The first change replaces no list with list A. The second is published a few cycles after the
  // first swap and replaces list A with list B, usually inside a cycle of list A.
  typedef enum logic [1:0] {
    StFirst,
    StGap,
    StSecond,
    StDone
  } stage_e;

  stage_e        stage_q;
  logic   [ 1:0] gap_q;
  logic   [15:0] publish_time_q;
  logic          swap_ok_q;
  logic          bank_q;
  logic          near;
  logic          swap;
  logic          pend_valid;
  logic          pend_bank;
  logic   [15:0] change_time;
  logic   [ 3:0] last_index;

  assign pend_valid = stage_q == StFirst || stage_q == StSecond;
  assign pend_bank = stage_q == StFirst || stage_q == StGap;
  assign last_index = 4'(list_effective[pend_bank] - 1'b1);
  assign change_time = (stage_q == StFirst || stage_q == StGap)
                     ? 16'(start_time) + 16'(first_lead) : publish_time_q + 16'(second_lead);

  // The swap task assumes the first state of these registers and never resets them, so that the
  // swap can come in its first cycle.
  logic stage_rst_n;

`ifdef SWAP
  assign stage_rst_n = 1'b1;
`else
  assign stage_rst_n = rst_n;
`endif

  always_ff @(posedge clk_i) begin
    if (!stage_rst_n) begin
`ifdef RUNNING
      stage_q <= StGap;
      gap_q   <= 2'(PublishGap);
      bank_q  <= 1'b1;
`else
      stage_q <= StFirst;
      gap_q   <= '0;
      bank_q  <= 1'b0;
`endif
      publish_time_q <= '0;
      swap_ok_q      <= 1'b0;
    end else begin
      if (pend_valid && near && !swap) swap_ok_q <= 1'b1;
      if (swap) begin
        swap_ok_q <= 1'b0;
        bank_q    <= !bank_q;
        stage_q   <= (stage_q == StFirst) ? StGap : StDone;
      end
      if (stage_q == StGap) begin
        if (gap_q != 2'(PublishGap)) begin
          gap_q <= gap_q + 1'b1;
        end else if (publish_i) begin
          publish_time_q <= now_q;
          stage_q        <= StSecond;
        end
      end
    end
  end

  // REDUCER, RESYNC ONLY
  reduce_req_t reduce_req;
  reduce_rsp_t reduce_rsp;

  tul_gate_modreduce u_reduce (
      .clk_i       (clk_i),
      .rst_ni      (exec_rst_n),
      .resync_req_i(reduce_req),
      .resync_rsp_o(reduce_rsp),
      .change_req_i('0),
      .change_rsp_o()
  );

  // EXECUTOR
  logic       [Classes-1:0] open;
  time_left_t               time_left  [   Classes];
  logic                     hold;
  time_left_t               longest_in [NumClasses];  // not watched
  /* verilator lint_off UNUSEDSIGNAL */
  time_left_t               longest_out[   Classes];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < NumClasses; c++) longest_in[c] = TimeLeftMax;
  end

  tul_gate_executor #(
      .Classes(Classes)
  ) u_executor (
      .clk_i           (clk_i),
      .rst_ni          (exec_rst_n),
      .time_valid_i    (exec_rst_n),
      .time_i          (time_ns_t'(now_q)),
      .delta_i         (delta_q),
      .step_i          (1'b0),
      .enabled_i       (1'b1),
      .admin_states_i  (admin_states),
      .oper_bank_i     (bank_q),
      .pend_valid_i    (pend_valid),
      .pend_time_i     (time_ns_t'(change_time)),
      .pend_cycle_i    (interval_t'(list_end[pend_bank][last_index])),
      .pend_ext_i      (pend_bank ? interval_t'(ext_a) : '0),
      .pend_base_i     (time_ns_t'(change_time)),
      .pend_effective_i(ListLenWidth'(list_effective[pend_bank])),
      .pend_longest_i  (longest_in),
      .swap_ok_i       (swap_ok_q),
      .install_i       (swap),
      .near_o          (near),
      .swap_o          (swap),
      .leap_o          (),
      .req_o           (ram_req),
      .addr_o          (ram_addr),
      .rdata_i         (ram_rdata_q),
      .reduce_req_o    (reduce_req),
      .reduce_rsp_i    (reduce_rsp),
      .open_o          (open),
      .time_left_o     (time_left),
      .longest_o       (longest_out),
      .hold_o          (hold)
  );

  // RUNNING STATE INVARIANTS
  // List A in force and no change armed, in a settled state: planner, arming, fetch and resync
  // idle, the next entry prefetched. Every time is relative to the instant of the previous cycle.
  // The position lies inside the entry in force, or up to 3 ns past the end of a last entry cut
  // shorter than one time step. The install task proves these relations in every settled state
  // it reaches, and the running task assumes them in its first state.
  localparam logic [2:0] ExRun = 3'd2;  // exec_mode_e, arm_state_e and plan_state_e encodings
  localparam logic [2:0] Idle = 3'd0;

  logic        settled;
  logic        list_a_ok;
  logic        running_ok;
  list_entry_t entry_now;
  list_entry_t entry_next;
  rem_t        position;
  rem_t        cycle_a;

  assign entry_now = list_rom[1][u_executor.cur_index_q[3:0]];
  assign entry_next = list_rom[1][u_executor.cur_index_q[3:0]+1'b1];
  assign position = u_executor.pos_q;
  assign cycle_a = rem_t'(list_end[1][4'(list_effective[1]-1'b1)]);

  assign settled = stage_q == StGap && u_executor.mode_q == ExRun
                && u_executor.arm_state_q == Idle && !u_executor.armed_q
                && u_executor.plan_state_q == Idle && u_executor.fetch_state_q == 2'd0
                && (u_executor.next_valid_q || u_executor.cur_cycle_end_q);

  // List A and its entry in force
  assign list_a_ok = u_executor.list_valid_q && !u_executor.lead_in_q
      && u_executor.list_cycle_q == interval_t'(cycle_a)
      && u_executor.list_cycle_ext_q == (IntervalWidth + 1)'(cycle_a) + (IntervalWidth + 1)'(ext_a)
      && u_executor.list_effective_q == ListLenWidth'(list_effective[1])
      && u_executor.list_single_q == (list_effective[1] == 5'd1)
      && u_executor.endless_q == (list_effective[1] == 5'd1) && u_executor.first_q == list_rom[1][0]
      && u_executor.cur_index_q < list_index_t'(list_effective[1])
      && u_executor.cur_gates_q == entry_now.gates && u_executor.cur_hold_q == entry_now.hold
      && u_executor.cur_close_q == entry_now.close
      && u_executor.cur_end_q == entry_now.end_offset && u_executor.cur_last_q == entry_now.last
      && !u_executor.late_swap_q && !u_executor.resync_load_q
      && !u_executor.leap_q && !u_executor.leap_due_q
      && u_executor.u_resync.state_q == '0 && !u_executor.u_resync.done_q;

  always_comb begin
    running_ok = list_a_ok && u_executor.cur_cycle_end_q == entry_now.last
        && u_executor.cycle_len_q == (IntervalWidth + 1)'(cycle_a) && !u_executor.stretched_q
        && u_executor.plan_ready_q && !u_executor.plan_cut_q;
    if (!u_executor.endless_q) begin
      running_ok = running_ok && u_executor.plan_current_q
          && position >= rem_t'(entry_now.start_offset)
          && position < rem_t'(entry_now.end_offset) + rem_t'(4)
          && u_executor.rem_end_q == rem_t'(entry_now.end_offset) - position
          && u_executor.rem_cycle_q == cycle_a - position
          && u_executor.rem_free_cycle_q == cycle_a - position;
    end
    if (!u_executor.endless_q && !u_executor.cur_cycle_end_q) begin
      running_ok = running_ok && u_executor.next_q == entry_next
          && u_executor.next_cycle_end_q == entry_next.last
          && u_executor.rem_next_q == rem_t'(entry_next.end_offset) - position;
    end
  end

  // ARMED STATE INVARIANTS
  // List A in force with the change to list B armed and planned, in the last cycle of list A, and
  // the change no later than the end of the entry after the one in force. That cycle ends at the
  // change time C, cut or extended, and the plan of the cycle after it is empty. The swap task
  // assumes these relations in its first state, and no task proves them (see the README).
  logic       armed_settled;
  logic       armed_ok;
  rem_t       change_start;  // C minus the cycle start
  rem_t       cycle_b;
  rem_t       end_now;
  rem_t       end_next;
  logic       ends_now;
  logic       ends_next;
  time_left_t extra_b;  // time class 0 stays open from the start of list B

  assign change_start = u_executor.rem_change_q + position;
  assign cycle_b = rem_t'(list_end[0][4'(list_effective[0]-1'b1)]);
  assign end_now = rem_t'(entry_now.end_offset);
  assign end_next = rem_t'(entry_next.end_offset);
  assign ends_now = entry_now.last || end_now >= change_start;
  assign ends_next = entry_next.last || end_next >= change_start;
  assign extra_b = list_open[0][0]
                 ? time_left_t'(list_end[0][0]) + time_left_t'(list_close[0][0]) : '0;

  assign armed_settled = stage_q == StSecond && u_executor.mode_q == ExRun
      && u_executor.arm_state_q == Idle && u_executor.armed_q
      && u_executor.plan_state_q == Idle && u_executor.fetch_state_q == 2'd0
      && (u_executor.next_valid_q || u_executor.cur_cycle_end_q)
      && (u_executor.endless_q ? u_executor.plan_ready_q
          : u_executor.plan_current_q
            && change_start <= cycle_a + rem_t'(ext_a)
            && (u_executor.cur_cycle_end_q || u_executor.next_cycle_end_q));

  always_comb begin
    armed_ok = list_a_ok && u_executor.new_first_q == list_rom[0][0]
        && u_executor.extra_q[CheckedClass] == extra_b
        && u_executor.rem_change_q > 0
        && u_executor.rem_swap_cycle_q == u_executor.rem_change_q + cycle_b
        && u_executor.rem_swap_first_q == u_executor.rem_change_q + rem_t'(list_end[0][0]);
    if (u_executor.endless_q) begin
      armed_ok = armed_ok && u_executor.cur_cycle_end_q && !u_executor.plan_cut_q
          && u_executor.cycle_len_q == (IntervalWidth + 1)'(cycle_a) && !u_executor.stretched_q;
    end else begin
      armed_ok = armed_ok && position >= rem_t'(entry_now.start_offset)
          && u_executor.change_from_start_q == change_start
          && u_executor.cut_len_q == (IntervalWidth + 1)'(change_start)
          && u_executor.cycle_len_q == (IntervalWidth + 1)'(change_start)
          && u_executor.stretched_q == (change_start > cycle_a)
          && u_executor.rem_cycle_q == u_executor.rem_change_q
          && u_executor.rem_free_cycle_q == cycle_a - position
          && u_executor.plan_cut_q && u_executor.plan_len_q == '0 && u_executor.plan_first_end_q
          && u_executor.next_from_start_q == '0
          && u_executor.rem_plan_cycle_q == u_executor.rem_change_q
          && u_executor.rem_plan_first_q == u_executor.rem_change_q
          && u_executor.cur_cycle_end_q == ends_now
          && u_executor.rem_end_q == (ends_now ? change_start : end_now) - position;
      if (!ends_now) begin
        armed_ok = armed_ok && u_executor.next_valid_q && u_executor.next_q == entry_next
            && u_executor.next_cycle_end_q == ends_next
            && u_executor.rem_next_q == end_next - position;
      end
    end
  end

  always_ff @(posedge clk_i) begin
`ifdef SWAP
    if (first_step) begin
      `TUL_ASSUME(stage_q == StSecond && bank_q && swap_ok_q)
      `TUL_ASSUME(armed_settled && armed_ok)
      `TUL_ASSUME(delta_q == 32'd3 || delta_q == 32'd4)
      `TUL_ASSUME(now_q < 16'hf000)
      `TUL_ASSUME(u_executor.rem_change_q <= rem_t'(SwapAheadNs))
      `TUL_ASSUME(change_time == now_q - 16'(delta_q) + 16'(u_executor.rem_change_q))
    end
`elsif RUNNING
    if (first_step) begin
      `TUL_ASSUME(stage_q == StGap && gap_q == 2'(PublishGap) && bank_q && !swap_ok_q)
      `TUL_ASSUME(settled && running_ok)
      `TUL_ASSUME(u_executor.cur_index_q == '0)
      `TUL_ASSUME(delta_q == 32'd3 || delta_q == 32'd4)
      `TUL_ASSUME(now_q < 16'hf000)
    end
`else
    if (rst_n && settled) begin
      `TUL_PROVE(running_ok)
    end
`endif
  end

  // GATE EXCLUSION
  // Only the checked class is watched. Every class runs through the same per-class logic and the
  // lists are free, so any gate pattern of another class can be presented to this one, and the
  // other datapaths fall out of the cone of the property.
  time_left_t checked_left[1];

  assign checked_left[0] = time_left[CheckedClass];

  tul_tb_gate_sva #(
      .Classes (1),
      .SpanNs  (FrameNs),
      .Latency (Latency),
      .TimeBits(20)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .time_valid_i(1'b1),
      .time_i      (time_ns_t'(now_q)),
      .step_i      (1'b0),
      .enabled_i   (1'b1),
      .exact_i     (1'b0),
      .open_i      (open[CheckedClass]),
      .time_left_i (checked_left)
  );

  // REACHED EVENTS
  // The cut is a swap before the cycle of list A reaches its own end. The stretch is the fault
  // class of a class open through the last entries of a cycle that the change extends, with a
  // close stored up to the nominal cycle end because the class is closed in entry 0 of list A.
  logic       first_list;
  logic       cut;
  logic       stretch;
  logic [1:0] boundaries_b_q;  // entry boundaries of list B inside its cycle, saturated

  assign first_list = stage_q == StGap || stage_q == StSecond;
  assign cut = swap && stage_q == StSecond && u_executor.rem_free_cycle_q > u_executor.delta;
  assign stretch = stage_q == StSecond && u_executor.armed_q && u_executor.extended
                && !u_executor.cur_cycle_end_q && u_executor.next_cycle_end_q
                && u_executor.next_valid_q && u_executor.cur_gates_q[CheckedClass]
                && u_executor.next_q.gates[CheckedClass] && !list_open[1][0];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      boundaries_b_q <= '0;
    end else if (stage_q == StDone && u_executor.do_next && boundaries_b_q != 2'd3) begin
      boundaries_b_q <= boundaries_b_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
`ifdef SWAP
      cover (stretch && u_check.tracking);
      cover (swap && u_executor.extended);
      cover (cut);
      cover (stage_q == StDone && u_executor.do_next && boundaries_b_q == 2'd0);
      cover (stage_q == StDone && u_executor.do_next && boundaries_b_q == 2'd1);
      cover (stage_q == StDone && u_executor.do_cycle && boundaries_b_q == 2'd2);
`elsif RUNNING
      cover (first_list && u_executor.do_next);
      cover (first_list && u_executor.do_cycle);
      cover (stage_q == StSecond && u_executor.armed_q);
      cover (cut);
`else
      cover (stage_q == StFirst && swap);
      cover (settled);
`endif
    end
  end

  logic unused_hold;
  assign unused_hold = hold;

endmodule
