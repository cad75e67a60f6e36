// Modular reducer of a 64-bit time difference by the cycle time, shared by the change flow and the resync.
module tul_gate_modreduce
  import tul_pkg::*;
  import tul_gate_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  reduce_req_t resync_req_i,
    output reduce_rsp_t resync_rsp_o,
    input  reduce_req_t change_req_i,
    output reduce_rsp_t change_rsp_o
);

  `include "tul_assert.svh"

  localparam int unsigned CountWidth = $clog2(TimeWidth + 1);

  // CLIENT SELECT
  // A resync takes the reducer at once, because the gates stay closed until it is done. A change
  // that it displaces keeps its request up and is started again once the reducer is free.
  logic                       resync_start;
  logic                       change_start;
  time_ns_t                   minuend;
  time_ns_t                   subtrahend;
  interval_t                  divisor;
  logic                       negative;
  time_ns_t                   magnitude;

  time_ns_t                   dividend_q;
  interval_t                  divisor_q;
  interval_t                  rem_q;
  logic                       negative_q;
  logic      [CountWidth-1:0] count_q;
  logic                       load_q;  // the operands are taken in this cycle
  logic                       busy_q;
  logic                       fix_q;
  logic                       done_q;
  logic                       owner_resync_q;
  logic                       served_q;  // the held change request has its result

  // A client holds its operands in registers from the start to the next cycle, where they are
  // taken, so that no path runs from its inputs through the subtraction. The first restoring step
  // is made in that cycle, which keeps the latency of the result.
  assign resync_start = resync_req_i.start;
  assign change_start = change_req_i.start && !served_q && !load_q && !busy_q && !fix_q
                     && !resync_start;
  assign minuend = owner_resync_q ? resync_req_i.minuend : change_req_i.minuend;
  assign subtrahend = owner_resync_q ? resync_req_i.subtrahend : change_req_i.subtrahend;
  assign divisor = owner_resync_q ? resync_req_i.divisor : change_req_i.divisor;
  assign negative = minuend < subtrahend;
  assign magnitude = negative ? subtrahend - minuend : minuend - subtrahend;

  // RESTORING STEPS
  function automatic interval_t restore(interval_t partial, logic next_bit, interval_t modulus);
    logic [IntervalWidth:0] shifted;
    logic [IntervalWidth:0] reduced;
    shifted = {partial, next_bit};
    reduced = shifted - {1'b0, modulus};
    return reduced[IntervalWidth] ? shifted[IntervalWidth-1:0] : reduced[IntervalWidth-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q     <= '0;
      divisor_q      <= '0;
      rem_q          <= '0;
      negative_q     <= 1'b0;
      count_q        <= '0;
      load_q         <= 1'b0;
      busy_q         <= 1'b0;
      fix_q          <= 1'b0;
      done_q         <= 1'b0;
      owner_resync_q <= 1'b0;
      served_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (!change_req_i.start) begin
        served_q <= 1'b0;
      end

      if (resync_start || change_start) begin
        load_q         <= 1'b1;
        busy_q         <= 1'b0;
        fix_q          <= 1'b0;
        owner_resync_q <= resync_start;
      end else if (!owner_resync_q && !change_req_i.start) begin
        // dropped by a cancel or a restart of the change
        load_q <= 1'b0;
        busy_q <= 1'b0;
        fix_q  <= 1'b0;
      end else if (load_q) begin
        dividend_q <= magnitude << 1;
        divisor_q  <= divisor;
        negative_q <= negative;
        rem_q      <= restore('0, magnitude[TimeWidth-1], divisor);
        count_q    <= CountWidth'(TimeWidth - 1);
        load_q     <= 1'b0;
        busy_q     <= 1'b1;
      end else if (busy_q) begin
        dividend_q <= dividend_q << 1;
        rem_q      <= restore(rem_q, dividend_q[TimeWidth-1], divisor_q);
        count_q    <= count_q - 1'b1;
        if (count_q == CountWidth'(1)) begin
          busy_q <= 1'b0;
          fix_q  <= 1'b1;
        end
      end else if (fix_q) begin
        // A negative difference leaves the remainder of its magnitude, so it is turned around here.
        if (negative_q && rem_q != '0) begin
          rem_q <= divisor_q - rem_q;
        end
        fix_q  <= 1'b0;
        done_q <= 1'b1;
        if (!owner_resync_q) begin
          served_q <= 1'b1;
        end
      end
    end
  end

  assign resync_rsp_o.done      = done_q && owner_resync_q;
  assign resync_rsp_o.remainder = rem_q;
  assign change_rsp_o.done      = done_q && !owner_resync_q;
  assign change_rsp_o.remainder = rem_q;

  // ASSERTIONS
  `TUL_ASSERT(divisor_nonzero, load_q && (owner_resync_q || change_req_i.start) |-> divisor != '0,
              clk_i, rst_ni)
  `TUL_ASSERT(remainder_below, done_q |-> rem_q < divisor_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(busy_and_fix, busy_q && fix_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(load_and_busy, load_q && (busy_q || fix_q), clk_i, rst_ni)
  `TUL_ASSERT(change_operands_held, change_start |=> !change_req_i.start || $stable(change_req_i),
              clk_i, rst_ni)

endmodule
