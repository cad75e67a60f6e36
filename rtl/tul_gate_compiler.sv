// Compiles the admin list in place and copies the new operational list back into the admin bank.
module tul_gate_compiler
  import tul_pkg::*;
  import tul_gate_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic abort_i,
    input logic [ListLenWidth-1:0] len_i,
    input interval_t cycle_i,
    input logic oper_bank_i,
    output logic done_o,
    output logic [ListLenWidth-1:0] effective_o,  // entries that start inside the cycle
    output time_left_t longest_o[NumClasses],
    output time_left_t released_o[NumClasses],  // of the list in bank oper_bank_i
    output logic hold_free_o,  // that list has an entry with no hold

    input  logic                    copy_start_i,  // in the install cycle, before the bank swap
    input  logic [ListLenWidth-1:0] copy_len_i,
    output logic                    copy_done_o,

    output logic        req_o,
    output logic        we_o,
    output list_addr_t  addr_o,
    output list_entry_t wdata_o,
    input  logic        gnt_i,
    input  list_entry_t rdata_i
);

  `include "tul_assert.svh"

  typedef enum logic [3:0] {
    CpIdle,
    CpFwdRead,
    CpFwdData,
    CpFwdWrite,
    CpB1Read,
    CpB1Data,
    CpB1Calc,
    CpB2Read,
    CpB2Data,
    CpB2Calc,
    CpB2Write,
    CpCopyRead,
    CpCopyData,
    CpCopyWrite,
    CpDone
  } comp_state_e;

  function automatic logic [CloseWidth-1:0] saturate(logic [IntervalWidth:0] value);
    return (value > (IntervalWidth + 1)'(CloseMax)) ? CloseMax : value[CloseWidth-1:0];
  endfunction

  comp_state_e state_q;
  logic bank_q;
  logic dst_bank_q;
  logic [ListLenWidth-1:0] len_q;
  interval_t cycle_q;
  list_index_t index_q;
  logic [ListLenWidth-1:0] effective_q;
  list_entry_t entry_q;
  list_entry_t write_q;
  logic [IntervalWidth:0] offset_q;  // start of the next entry
  logic hold_seen_q;
  logic hold_run_q;
  logic wrap_hold_q;

  // Successor of the entry being processed in the backward passes
  logic [NumClasses-1:0] succ_gates_q;
  interval_t succ_dur_q;
  logic [NumClasses-1:0][CloseWidth-1:0] succ_close_q;
  time_left_t succ_run_q[NumClasses];  // open time after it

  // Window of the entry being written, kept for the longest-window update
  interval_t win_dur_q;
  time_left_t win_run_q[NumClasses];
  logic [NumClasses-1:0] win_gates_q;
  logic win_held_q;
  time_left_t longest_q[NumClasses];
  time_left_t released_q[NumClasses];
  logic hold_free_q;

  // Released windows per bank, kept until that bank is compiled again
  time_left_t released_bank_q[2][NumClasses];
  logic [1:0] hold_free_bank_q;
  logic [1:0] bank_valid_q;

  // FORWARD PASS
  logic [IntervalWidth:0] fwd_sum;
  logic fwd_last;
  list_entry_t fwd_entry;

  assign fwd_sum = offset_q + (IntervalWidth + 1)'(entry_q.interval);
  assign fwd_last = fwd_sum >= (IntervalWidth + 1)'(cycle_q)
                 || ListLenWidth'(index_q) == len_q - 1'b1;

  always_comb begin
    fwd_entry              = entry_q;
    fwd_entry.start_offset = offset_q[IntervalWidth-1:0];
    fwd_entry.end_offset   = fwd_last ? cycle_q : fwd_sum[IntervalWidth-1:0];
    fwd_entry.last         = fwd_last;
    if (entry_q.op != GateOpSetStates) begin
      fwd_entry.hold       = entry_q.op == GateOpSetAndHold;
      fwd_entry.hold_known = 1'b1;
    end else begin
      fwd_entry.hold       = hold_run_q;
      fwd_entry.hold_known = hold_seen_q;
    end
  end

  // BACKWARD PASSES
  // The close time of an entry follows from its successor: 0 when the successor closes the gate,
  // otherwise the successor's duration plus its own close time.
  logic      [NumClasses-1:0][CloseWidth-1:0] back_close;
  interval_t                                  back_dur;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      back_close[c] = succ_gates_q[c] ?
          saturate((IntervalWidth + 1)'(succ_dur_q) + (IntervalWidth + 1)'(succ_close_q[c])) : '0;
    end
  end

  assign back_dur = entry_q.end_offset - entry_q.start_offset;

  // OPEN RUNS
  // Unlike the stored close time, the run after an entry saturates only at TimeLeftMax, so the
  // longest window is exact up to that value.
  function automatic time_left_t saturate_left(logic [IntervalWidth:0] value);
    return (value > (IntervalWidth + 1)'(TimeLeftMax)) ? TimeLeftMax : value[TimeLeftWidth-1:0];
  endfunction

  time_left_t back_run[NumClasses];
  time_left_t window  [NumClasses];

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      back_run[c] = succ_gates_q[c] ? saturate_left((IntervalWidth + 1)'(succ_dur_q) +
                                                    (IntervalWidth + 1)'(succ_run_q[c])) : '0;
      window[c] = win_gates_q[c] ?
          saturate_left((IntervalWidth + 1)'(win_dur_q) + (IntervalWidth + 1)'(win_run_q[c])) : '0;
    end
  end

  // SEQUENCER
  logic done_q;
  logic copy_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CpIdle;
      bank_q       <= 1'b0;
      dst_bank_q   <= 1'b0;
      len_q        <= '0;
      cycle_q      <= '0;
      index_q      <= '0;
      effective_q  <= '0;
      entry_q      <= '0;
      write_q      <= '0;
      offset_q     <= '0;
      hold_seen_q  <= 1'b0;
      hold_run_q   <= 1'b0;
      wrap_hold_q  <= 1'b0;
      succ_gates_q <= '0;
      succ_dur_q   <= '0;
      succ_close_q <= '0;
      win_dur_q    <= '0;
      win_gates_q  <= '0;
      win_held_q   <= 1'b0;
      hold_free_q  <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        succ_run_q[c] <= '0;
        win_run_q[c]  <= '0;
        longest_q[c]  <= '0;
        released_q[c] <= '0;
      end
      done_q      <= 1'b0;
      copy_done_q <= 1'b0;
    end else begin
      done_q      <= 1'b0;
      copy_done_q <= 1'b0;

      if (copy_start_i) begin
        state_q    <= CpCopyRead;
        bank_q     <= !oper_bank_i;
        dst_bank_q <= oper_bank_i;
        len_q      <= copy_len_i;
        index_q    <= '0;
      end else if (start_i) begin
        state_q     <= CpFwdRead;
        bank_q      <= !oper_bank_i;
        len_q       <= len_i;
        cycle_q     <= cycle_i;
        index_q     <= '0;
        offset_q    <= '0;
        hold_seen_q <= 1'b0;
        hold_run_q  <= 1'b0;
        hold_free_q <= 1'b0;
        for (int c = 0; c < NumClasses; c++) begin
          longest_q[c]  <= '0;
          released_q[c] <= '0;
        end
      end else if (abort_i && state_q != CpCopyRead && state_q != CpCopyData
                   && state_q != CpCopyWrite) begin
        state_q <= CpIdle;
      end else begin
        unique case (state_q)
          CpIdle: ;

          CpFwdRead: if (gnt_i) state_q <= CpFwdData;

          CpFwdData: begin
            entry_q <= rdata_i;
            state_q <= CpFwdWrite;
          end

          CpFwdWrite: begin
            if (gnt_i) begin
              offset_q <= fwd_sum;
              if (entry_q.op != GateOpSetStates) begin
                hold_seen_q <= 1'b1;
                hold_run_q  <= entry_q.op == GateOpSetAndHold;
              end
              if (fwd_last) begin
                effective_q  <= ListLenWidth'(index_q) + 1'b1;
                wrap_hold_q  <= fwd_entry.hold_known && fwd_entry.hold;
                succ_gates_q <= '1;
                succ_dur_q   <= '0;
                succ_close_q <= {NumClasses{CloseMax}};
                for (int c = 0; c < NumClasses; c++) begin
                  succ_run_q[c] <= TimeLeftMax;
                end
                state_q <= CpB1Read;
              end else begin
                index_q <= index_q + 1'b1;
                state_q <= CpFwdRead;
              end
            end
          end

          CpB1Read: if (gnt_i) state_q <= CpB1Data;

          CpB1Data: begin
            entry_q <= rdata_i;
            state_q <= CpB1Calc;
          end

          // After entry 0 the successor registers hold entry 0, the wrap for the second pass.
          CpB1Calc: begin
            succ_gates_q <= entry_q.gates;
            succ_dur_q   <= back_dur;
            succ_close_q <= back_close;
            for (int c = 0; c < NumClasses; c++) begin
              succ_run_q[c] <= back_run[c];
            end
            if (index_q == '0) begin
              index_q <= list_index_t'(effective_q - 1'b1);
              state_q <= CpB2Read;
            end else begin
              index_q <= index_q - 1'b1;
              state_q <= CpB1Read;
            end
          end

          CpB2Read: if (gnt_i) state_q <= CpB2Data;

          CpB2Data: begin
            entry_q <= rdata_i;
            state_q <= CpB2Calc;
          end

          CpB2Calc: begin
            write_q       <= entry_q;
            write_q.close <= back_close;
            if (!entry_q.hold_known) begin
              write_q.hold <= wrap_hold_q;
            end
            succ_gates_q <= entry_q.gates;
            succ_dur_q   <= back_dur;
            succ_close_q <= back_close;
            win_gates_q  <= entry_q.gates;
            win_dur_q    <= back_dur;
            win_held_q   <= entry_q.hold_known ? entry_q.hold : wrap_hold_q;
            for (int c = 0; c < NumClasses; c++) begin
              succ_run_q[c] <= back_run[c];
              win_run_q[c]  <= back_run[c];
            end
            state_q <= CpB2Write;
          end

          CpB2Write: begin
            if (gnt_i) begin
              for (int c = 0; c < NumClasses; c++) begin
                if (window[c] > longest_q[c]) begin
                  longest_q[c] <= window[c];
                end
                if (!win_held_q && window[c] > released_q[c]) begin
                  released_q[c] <= window[c];
                end
              end
              if (!win_held_q) begin
                hold_free_q <= 1'b1;
              end
              if (index_q == '0) begin
                done_q  <= 1'b1;
                state_q <= CpIdle;
              end else begin
                index_q <= index_q - 1'b1;
                state_q <= CpB2Read;
              end
            end
          end

          CpCopyRead: if (gnt_i) state_q <= CpCopyData;

          CpCopyData: begin
            entry_q <= rdata_i;
            state_q <= CpCopyWrite;
          end

          CpCopyWrite: begin
            if (gnt_i) begin
              if (ListLenWidth'(index_q) == len_q - 1'b1) begin
                copy_done_q <= 1'b1;
                state_q     <= CpIdle;
              end else begin
                index_q <= index_q + 1'b1;
                state_q <= CpCopyRead;
              end
            end
          end

          default: state_q <= CpIdle;
        endcase
      end
    end
  end

  // RELEASED WINDOWS BY BANK
  // A window counts from the start of an entry with no hold, where a preemptable frame can start,
  // to its close, which may lie in a held entry. The copy is made per bank, because the operational
  // list keeps its value while the next list is compiled into the other bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q     <= '0;
      hold_free_bank_q <= '0;
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < NumClasses; c++) begin
          released_bank_q[b][c] <= TimeLeftMax;
        end
      end
    end else if (done_q) begin
      bank_valid_q[bank_q]     <= 1'b1;
      hold_free_bank_q[bank_q] <= hold_free_q;
      for (int c = 0; c < NumClasses; c++) begin
        released_bank_q[bank_q][c] <= released_q[c];
      end
    end
  end

  assign hold_free_o = !bank_valid_q[oper_bank_i] || hold_free_bank_q[oper_bank_i];

  for (genvar c = 0; c < NumClasses; c++) begin : g_released
    assign released_o[c] = bank_valid_q[oper_bank_i] ? released_bank_q[oper_bank_i][c] : TimeLeftMax;
  end

  // RAM REQUESTS
  always_comb begin
    req_o   = 1'b0;
    we_o    = 1'b0;
    addr_o  = {bank_q, index_q};
    wdata_o = entry_q;
    unique case (state_q)
      CpFwdRead, CpB1Read, CpB2Read, CpCopyRead: req_o = 1'b1;
      CpFwdWrite: begin
        req_o   = 1'b1;
        we_o    = 1'b1;
        wdata_o = fwd_entry;
      end
      CpB2Write: begin
        req_o   = 1'b1;
        we_o    = 1'b1;
        wdata_o = write_q;
      end
      CpCopyWrite: begin
        req_o  = 1'b1;
        we_o   = 1'b1;
        addr_o = {dst_bank_q, index_q};
      end
      default: ;
    endcase
  end

  assign done_o      = done_q;
  assign effective_o = effective_q;
  assign longest_o   = longest_q;
  assign copy_done_o = copy_done_q;

  // ASSERTIONS
  `TUL_ASSERT_NEVER(start_while_copy,
                    start_i && state_q inside {CpCopyRead, CpCopyData, CpCopyWrite}, clk_i, rst_ni)
  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    `TUL_ASSERT(released_within_longest, done_q |-> released_q[c] <= longest_q[c], clk_i, rst_ni)
  end
  `TUL_ASSERT(first_entry_in_cycle,
              state_q == CpFwdWrite |-> offset_q < (IntervalWidth + 1)'(cycle_q), clk_i, rst_ni)

endmodule
