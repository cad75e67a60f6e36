// Change flow of the gate list: compile request, change time, pending state, swap and copy-back.
module tul_gate_change
  import tul_pkg::*;
  import tul_gate_pkg::*;
#(
    parameter int unsigned StepLead = TimeLatency - 1  // cycles from step_early_i to the new time_i
) (
    input logic clk_i,
    input logic rst_ni,

    input gate_cfg_t gate_cfg_i,
    input logic      config_change_i,
    input logic      admin_write_i,
    input time_ns_t  time_i,           // transmit instant
    input logic      time_valid_i,
    input logic      step_i,           // step, or time invalid until now
    input logic      step_early_i,     // step at the ports in the cycle before

    // COMPILER
    output logic                          compile_start_o,
    output logic                          compile_abort_o,
    output logic       [ListLenWidth-1:0] compile_len_o,
    output interval_t                     compile_cycle_o,
    input  logic                          compile_done_i,
    input  logic       [ListLenWidth-1:0] compile_effective_i,
    output logic                          copy_start_o,
    input  logic                          copy_done_i,
    input  time_left_t                    compile_longest_i  [NumClasses],

    // EXECUTOR
    output logic pend_valid_o,  // change time published
    output time_ns_t pend_time_o,
    output interval_t pend_cycle_o,
    output interval_t pend_ext_o,
    output time_ns_t pend_base_o,
    output logic [ListLenWidth-1:0] pend_effective_o,
    output logic [ListLenWidth-1:0] pend_len_o,
    output time_left_t pend_longest_o[NumClasses],
    output logic swap_ok_o,  // swap has begun, no more cancels
    input logic exec_near_i,
    input logic exec_swap_i,
    input logic exec_leap_i,  // the swap comes two cycles after its first new sample
    output logic install_o,  // pending list becomes operational

    // SHARED REDUCER
    output reduce_req_t reduce_req_o,
    input  reduce_rsp_t reduce_rsp_i,

    // BANKS AND STATUS
    output logic                         oper_bank_o,
    output logic                         list_locked_o,
    output logic                         config_pending_o,
    output logic                         change_done_o,
    output logic      [ListLenWidth-1:0] oper_len_o,
    output interval_t                    oper_cycle_o,
    output interval_t                    oper_ext_o,
    output logic      [ PtpSecWidth-1:0] oper_base_sec_o,
    output logic      [PtpNsecWidth-1:0] oper_base_nsec_o,
    output time_ns_t                     change_time_o,
    output logic      [            15:0] change_errors_o
);

  `include "tul_assert.svh"

  // Margin from the end of the change time calculation to the change time: the wire time of the
  // longest frame at 1 Gb/s, so a frame admitted before the change time was published ends before
  // it, plus room for the preload of entry 0 and the swap freeze.
  localparam longint unsigned ChangeMarginNs = longint'(MaxFrameWireNs) + 2048;

  typedef enum logic [3:0] {
    ChIdle,
    ChCompile,
    ChLimit,
    ChCompare,
    ChStart,
    ChReduce,
    ChPublish,
    ChPending,
    ChSwap,
    ChCopy
  } change_state_e;

  change_state_e                    state_q;

  // ADMIN SNAPSHOT
  logic          [ListLenWidth-1:0] snap_len_q;
  interval_t                        snap_cycle_q;
  interval_t                        snap_ext_q;
  logic          [ PtpSecWidth-1:0] snap_sec_q;
  logic          [PtpNsecWidth-1:0] snap_nsec_q;
  logic          [ListLenWidth-1:0] snap_effective_q;
  time_left_t                       snap_longest_q   [NumClasses];

  logic                             cancellable;
  logic                             restart;
  logic                             cancel;
  logic                             calculating;
  logic                             step_ahead;
  logic                             resample;

  // The admin gate states are read by the executor
  logic                             unused_cfg;
  assign unused_cfg = ^gate_cfg_i.admin_gate_states;

  // A rewrite of the same value cancels too, so the register strobe is used and not a compare.
  assign cancellable = state_q != ChIdle && state_q != ChSwap && state_q != ChCopy;
  assign restart = config_change_i && (state_q == ChIdle || cancellable);
  assign cancel = !restart && cancellable && (admin_write_i || gate_cfg_i.admin_write);

  // STEP IN FLIGHT
  // A step is known here from the cycle after it reaches the ports, StepLead cycles before the
  // time base delivers the new time. A step on its way holds the sample and voids a calculation,
  // so that no change time is published on the time before a step that reached the ports before
  // publication. The executor handles later steps, once the change is pending.
  localparam int unsigned FlightWidth = $clog2(StepLead + 1);

  logic [FlightWidth-1:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (step_early_i) begin
      flight_q <= FlightWidth'(StepLead - 1);
    end else if (flight_q != '0) begin
      flight_q <= flight_q - 1'b1;
    end
  end

  assign step_ahead = step_early_i || flight_q != '0;

  // A step, or a time lost to a seconds step, after the time was sampled voids the calculation,
  // so it starts again from a new sample.
  assign calculating = state_q == ChCompare || state_q == ChStart || state_q == ChReduce
                    || state_q == ChPublish;
  assign resample = ((step_i || step_ahead) && calculating) || (step_ahead && state_q == ChLimit);

  // BASE TIME IN NANOSECONDS
  // Seconds times 1000 three times, as x * 1024 - x * 16 - x * 8, then the nanoseconds.
  localparam int unsigned BaseSteps = 4;

  time_ns_t       base_q;
  logic     [2:0] base_step_q;
  logic           base_ready;

  assign base_ready = base_step_q == 3'(BaseSteps);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= '0;
      base_step_q <= 3'(BaseSteps);
    end else if (restart) begin
      base_q      <= TimeWidth'(gate_cfg_i.admin_base_sec);
      base_step_q <= '0;
    end else if (!base_ready) begin
      base_step_q <= base_step_q + 1'b1;
      if (base_step_q == 3'(BaseSteps - 1)) begin
        base_q <= base_q + TimeWidth'(snap_nsec_q);
      end else begin
        base_q <= (base_q << 10) - (base_q << 4) - (base_q << 3);
      end
    end
  end

  // CHANGE TIME
  time_ns_t                     earliest_q;  // earliest allowed, then the result
  time_ns_t                     change_q;
  logic                         future_q;
  logic                         past_q;

  // OPERATIONAL LIST AND STATE
  logic                         oper_bank_q;
  logic                         oper_valid_q;
  logic      [ListLenWidth-1:0] oper_len_q;
  interval_t                    oper_cycle_q;
  interval_t                    oper_ext_q;
  logic      [ PtpSecWidth-1:0] oper_sec_q;
  logic      [PtpNsecWidth-1:0] oper_nsec_q;
  logic      [            15:0] errors_q;
  logic                         done_q;
  logic                         disabled_swap_q;
  logic                         install;

  // LOCK RELEASE
  // The lock is released at a fixed count after the swap, so software sees the same cycle whatever
  // the executor reads in between. The count covers the copy-back at three port cycles per entry
  // with one cycle in four left to the executor. Only the reads of a resync after a time step can
  // make the copy-back later, and the release then waits for it.
  localparam int unsigned ReleaseWidth = ListLenWidth + 3;
  localparam int unsigned SwapToOutput = 4;  // do_swap to the first gate output of the new list
  localparam int unsigned ReleaseSlack = 64;

  logic                    copied_q;
  logic [ReleaseWidth-1:0] release_count_q;
  logic [ReleaseWidth-1:0] release_cycles;

  assign release_cycles = ReleaseWidth'({snap_len_q, 2'b00}) + ReleaseWidth'(ReleaseSlack)
                        + ReleaseWidth'(SwapToOutput - 2);

  // While gating is disabled the executor is idle, so the change is made here at the change time.
  assign install = (state_q == ChPending || state_q == ChSwap)
                && ((exec_swap_i && state_q == ChSwap) || disabled_swap_q);

  // The reducer may be busy with a resync, so the request is held until the result comes.
  assign reduce_req_o.start = (state_q == ChStart && !future_q) || state_q == ChReduce;
  assign reduce_req_o.minuend = base_q;
  assign reduce_req_o.subtrahend = earliest_q;
  assign reduce_req_o.divisor = snap_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= ChIdle;
      snap_len_q       <= '0;
      snap_cycle_q     <= '0;
      snap_ext_q       <= '0;
      snap_sec_q       <= '0;
      snap_nsec_q      <= '0;
      snap_effective_q <= '0;
      earliest_q       <= '0;
      change_q         <= '0;
      future_q         <= 1'b0;
      past_q           <= 1'b0;
      oper_bank_q      <= 1'b0;
      oper_valid_q     <= 1'b0;
      oper_len_q       <= '0;
      oper_cycle_q     <= '0;
      oper_ext_q       <= '0;
      oper_sec_q       <= '0;
      oper_nsec_q      <= '0;
      errors_q         <= '0;
      done_q           <= 1'b0;
      disabled_swap_q  <= 1'b0;
      copied_q         <= 1'b0;
      release_count_q  <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        snap_longest_q[c] <= TimeLeftMax;
      end
    end else begin
      done_q <= 1'b0;
      disabled_swap_q <= !gate_cfg_i.gate_enabled && time_valid_i && (time_i >= change_q)
                      && (state_q == ChPending || state_q == ChSwap) && !install;

      if (restart) begin
        state_q      <= ChCompile;
        snap_len_q   <= gate_cfg_i.admin_list_len;
        snap_cycle_q <= gate_cfg_i.admin_cycle_time;
        snap_ext_q   <= gate_cfg_i.admin_cycle_ext;
        snap_sec_q   <= gate_cfg_i.admin_base_sec;
        snap_nsec_q  <= gate_cfg_i.admin_base_nsec;
      end else if (cancel) begin
        state_q <= ChIdle;
      end else if (resample) begin
        state_q <= ChLimit;
      end else begin
        unique case (state_q)
          ChIdle: ;

          ChCompile: begin
            if (compile_done_i) begin
              snap_effective_q <= compile_effective_i;
              for (int c = 0; c < NumClasses; c++) begin
                snap_longest_q[c] <= compile_longest_i[c];
              end
              state_q <= ChLimit;
            end
          end

          // Wait for the base time, then take the earliest allowed change time.
          ChLimit: begin
            if (base_ready && time_valid_i) begin
              earliest_q <= time_i + ChangeMarginNs;
              past_q     <= base_q < time_i;
              state_q    <= ChCompare;
            end
          end

          ChCompare: begin
            future_q <= base_q >= earliest_q;
            state_q  <= ChStart;
          end

          ChStart: begin
            if (future_q) begin
              earliest_q <= base_q;
              state_q    <= ChPublish;
            end else begin
              state_q <= ChReduce;
            end
          end

          // The remainder of base minus earliest is the distance to the next cycle start.
          ChReduce: begin
            if (reduce_rsp_i.done) begin
              earliest_q <= earliest_q + TimeWidth'(reduce_rsp_i.remainder);
              state_q    <= ChPublish;
            end
          end

          // CHANGE_TIME shows the result only from here, once no step has voided it.
          ChPublish: begin
            change_q <= earliest_q;
            if (past_q && oper_valid_q && gate_cfg_i.gate_enabled) begin
              errors_q <= errors_q + 1'b1;
            end
            state_q <= ChPending;
          end

          ChPending: begin
            if (install) begin
              state_q <= ChCopy;
            end else if (exec_near_i) begin
              state_q <= ChSwap;
            end
          end

          ChSwap: begin
            if (install) begin
              state_q <= ChCopy;
            end
          end

          ChCopy: begin
            if ((copied_q || copy_done_i) && release_count_q == '0) begin
              done_q  <= 1'b1;
              state_q <= ChIdle;
            end
          end

          default: state_q <= ChIdle;
        endcase
      end

      // Copy-back and release count
      if (install) begin
        copied_q <= 1'b0;
        release_count_q <= disabled_swap_q ? release_cycles - 1'b1
                         : exec_leap_i ? release_cycles - ReleaseWidth'(2) : release_cycles;
      end else begin
        if (copy_done_i) begin
          copied_q <= 1'b1;
        end
        if (release_count_q != '0) begin
          release_count_q <= release_count_q - 1'b1;
        end
      end

      if (install) begin
        oper_bank_q  <= !oper_bank_q;
        oper_valid_q <= 1'b1;
        oper_len_q   <= snap_len_q;
        oper_cycle_q <= snap_cycle_q;
        oper_ext_q   <= snap_ext_q;
        oper_sec_q   <= snap_sec_q;
        oper_nsec_q  <= snap_nsec_q;
      end
    end
  end

  // The previous compile is dropped on a restart or cancel, so the compiler starts clean.
  assign compile_start_o  = restart;
  assign compile_abort_o  = restart || cancel;
  assign compile_len_o    = gate_cfg_i.admin_list_len;
  assign compile_cycle_o  = gate_cfg_i.admin_cycle_time;
  assign copy_start_o     = install;

  assign pend_valid_o     = state_q == ChPending || state_q == ChSwap;
  assign pend_time_o      = change_q;
  assign pend_cycle_o     = snap_cycle_q;
  assign pend_ext_o       = snap_ext_q;
  assign pend_base_o      = base_q;
  assign pend_effective_o = snap_effective_q;
  assign pend_len_o       = snap_len_q;
  assign pend_longest_o   = snap_longest_q;
  assign swap_ok_o        = state_q == ChSwap;
  assign install_o        = install;

  assign oper_bank_o      = oper_bank_q;
  assign list_locked_o    = state_q == ChSwap || state_q == ChCopy;
  assign config_pending_o = cancellable || state_q == ChSwap;
  assign change_done_o    = done_q;
  assign oper_len_o       = oper_len_q;
  assign oper_cycle_o     = oper_cycle_q;
  assign oper_ext_o       = oper_ext_q;
  assign oper_base_sec_o  = oper_sec_q;
  assign oper_base_nsec_o = oper_nsec_q;
  assign change_time_o    = change_q;
  assign change_errors_o  = errors_q;

  // ASSERTIONS
  `TUL_ASSERT_NEVER(swap_unarmed, exec_swap_i && state_q != ChSwap, clk_i, rst_ni)
  `TUL_ASSERT(change_not_before_base, state_q == ChPublish |-> earliest_q >= base_q, clk_i, rst_ni)
  `TUL_ASSERT(step_announced, step_i && !$past(step_i) |-> $past(step_ahead), clk_i, rst_ni)
  `TUL_ASSERT(change_after_frames,
              state_q == ChPublish && !step_i |-> earliest_q >= time_i + TimeWidth'(MaxFrameWireNs),
              clk_i, rst_ni)

endmodule
