// Turns the entry in force into gate state and time left, with the pending change applied.
module tul_gate_timeleft
  import tul_pkg::*;
  import tul_gate_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumClasses-1:0] gates_i,
    input logic [NumClasses-1:0][CloseWidth-1:0] close_i,  // from the end of the entry
    input logic hold_i,
    input logic closed_i,  // every gate closed
    input logic keep_hold_i,
    input rem_t rem_end_i,  // to the end of the entry
    input logic endless_i,  // entry without an end
    input rem_t rem_nominal_i,  // to the end of the cycle without a cut or extension
    input logic extended_i,  // the cycle runs past that end to the change
    input logic final_i,  // the change can no longer be cancelled
    input logic armed_i,
    input rem_t rem_change_i,  // to the change time
    input time_left_t extra_i[Classes],

    output logic       [Classes-1:0] open_o,
    output time_left_t               time_left_o[Classes],
    output logic                     hold_o,
    output logic                     reach_o                // an open gate counts on the extension
);

  `include "tul_assert.svh"

  // END OF THE ENTRY
  // The time to the end is clipped to a signed value just wider than the time left. It is 0 or
  // below only past the nominal end of a cycle that a change not yet final extends. A gate of the
  // last entry stays open there while its close under the old list lies ahead, because that close
  // was reported before the end and holds whether the change is cancelled or not. The other gates
  // read closed unless their close is moved to the change.
  localparam int unsigned SumWidth = TimeLeftWidth + 2;

  logic signed [         TimeLeftWidth:0] end_left;
  logic        [RemWidth-1:TimeLeftWidth] end_high;

  assign end_high = rem_end_i[RemWidth-1:TimeLeftWidth];

  always_comb begin
    if (end_high == '0 || end_high == '1) begin
      end_left = rem_end_i[TimeLeftWidth:0];
    end else if (rem_end_i[RemWidth-1]) begin
      end_left = {1'b1, {TimeLeftWidth{1'b0}}};
    end else begin
      end_left = {1'b0, TimeLeftMax};
    end
  end

  // STAGE A
  // Close time and, for the change, the change time plus the time the gate stays open after it
  logic [Classes-1:0] open_a_q;
  logic               hold_a_q;
  time_left_t         close_a_q   [Classes];
  logic [Classes-1:0] later_a_q;  // close at or after the change time
  logic [Classes-1:0] shut_a_q;
  logic               endless_a_q;
  logic               armed_a_q;
  rem_t               beyond_a_q  [Classes];
  logic [Classes-1:0] reach_a_q;
  logic               final_a_q;

  // In a cycle that the change extends, the stored close counts the last entry at its nominal
  // length. A close that reaches the nominal end is therefore taken as open until the change, but
  // only once the change is final, because a cancel would end the cycle at the nominal end again.
  rem_t               tail;

  assign tail = rem_nominal_i - rem_end_i;

  logic signed [SumWidth-1:0] close_sum[Classes];
  logic        [ Classes-1:0] shut;  // past the end and past the close

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      close_sum[c] = SumWidth'(end_left) + SumWidth'({1'b0, close_i[c]});
      shut[c] = !endless_i && (close_sum[c][SumWidth-1] || close_sum[c] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_a_q    <= '1;
      hold_a_q    <= 1'b0;
      endless_a_q <= 1'b1;
      armed_a_q   <= 1'b0;
      reach_a_q   <= '0;
      final_a_q   <= 1'b0;
      later_a_q   <= '0;
      shut_a_q    <= '0;
      for (int c = 0; c < Classes; c++) begin
        close_a_q[c]  <= '0;
        beyond_a_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Classes; c++) begin
        open_a_q[c] <= gates_i[c] && !closed_i;
        if (shut[c]) begin
          close_a_q[c] <= '0;
        end else if (close_sum[c][TimeLeftWidth]) begin
          close_a_q[c] <= TimeLeftMax;
        end else begin
          close_a_q[c] <= close_sum[c][TimeLeftWidth-1:0];
        end
        later_a_q[c]  <= rem_end_i + rem_t'({1'b0, close_i[c]}) >= rem_change_i;
        beyond_a_q[c] <= rem_change_i + rem_t'({1'b0, extra_i[c]});
        reach_a_q[c]  <= extended_i && rem_t'({1'b0, close_i[c]}) >= tail;
      end
      endless_a_q <= endless_i;
      shut_a_q    <= shut;
      armed_a_q   <= armed_i;
      final_a_q   <= final_i;
      // The hold is kept through a resync and loaded again with the entry found.
      if (!keep_hold_i) begin
        hold_a_q <= hold_i;
      end
    end
  end

  // STAGE B
  // A close at or after the change time, or one that reaches the nominal end of an extended cycle
  // of a final change, is replaced by the change time plus the time left in entry 0 of the new list.
  logic       [Classes-1:0] replace_b;
  logic       [Classes-1:0] open_b;
  time_left_t               left_b    [Classes];

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      replace_b[c] = armed_a_q && (endless_a_q || later_a_q[c] || (reach_a_q[c] && final_a_q));
      open_b[c] = open_a_q[c] && (replace_b[c] || !shut_a_q[c]);
      if (replace_b[c]) begin
        if (beyond_a_q[c] > rem_t'({1'b0, TimeLeftMax})) begin
          left_b[c] = TimeLeftMax;
        end else if (beyond_a_q[c] < 0) begin
          left_b[c] = '0;
        end else begin
          left_b[c] = beyond_a_q[c][TimeLeftWidth-1:0];
        end
      end else if (endless_a_q) begin
        left_b[c] = TimeLeftMax;
      end else begin
        left_b[c] = close_a_q[c];
      end
    end
  end

  logic       [Classes-1:0] open_b_q;
  time_left_t               left_b_q [Classes];
  logic                     hold_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_b_q <= '1;
      hold_b_q <= 1'b0;
      for (int c = 0; c < Classes; c++) begin
        left_b_q[c] <= TimeLeftMax;
      end
    end else begin
      open_b_q <= open_b;
      hold_b_q <= hold_a_q;
      for (int c = 0; c < Classes; c++) begin
        left_b_q[c] <= left_b[c];
      end
    end
  end

  assign open_o      = open_b_q;
  assign time_left_o = left_b_q;
  assign hold_o      = hold_b_q;
  assign reach_o     = armed_a_q && |(open_a_q & reach_a_q);

  // ASSERTIONS
  for (genvar c = 0; c < Classes; c++) begin : g_check
    `TUL_ASSERT(open_has_time, open_b_q[c] |-> left_b_q[c] != '0, clk_i, rst_ni)
  end

endmodule
