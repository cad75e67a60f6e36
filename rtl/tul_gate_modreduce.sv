// Sequential remainder of a 64-bit count by a 32-bit cycle time, one bit per clock.
module tul_gate_modreduce
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         start_i,
    input time_ns_t                     dividend_i,
    input logic     [IntervalWidth-1:0] divisor_i,   // nonzero

    output logic                     done_o,
    output logic [IntervalWidth-1:0] remainder_o
);

  `include "tul_assert.svh"

  localparam int unsigned CountWidth = $clog2(TimeWidth + 1);

  time_ns_t                     dividend_q;
  logic     [IntervalWidth-1:0] divisor_q;
  logic     [IntervalWidth-1:0] rem_q;
  logic     [   CountWidth-1:0] count_q;
  logic                         busy_q;
  logic                         done_q;
  logic     [  IntervalWidth:0] shifted;
  logic     [  IntervalWidth:0] reduced;

  // Restoring step: shift in the next dividend bit and subtract the divisor when it fits.
  assign shifted = {rem_q, dividend_q[TimeWidth-1]};
  assign reduced = shifted - {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q <= '0;
      divisor_q  <= '0;
      rem_q      <= '0;
      count_q    <= '0;
      busy_q     <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        dividend_q <= dividend_i;
        divisor_q  <= divisor_i;
        rem_q      <= '0;
        count_q    <= CountWidth'(TimeWidth);
        busy_q     <= 1'b1;
      end else if (busy_q) begin
        dividend_q <= dividend_q << 1;
        rem_q <= reduced[IntervalWidth] ? shifted[IntervalWidth-1:0] : reduced[IntervalWidth-1:0];
        count_q <= count_q - 1'b1;
        if (count_q == CountWidth'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o      = done_q;
  assign remainder_o = rem_q;

  // ASSERTIONS
  `TUL_ASSERT(divisor_nonzero, start_i |-> divisor_i != '0, clk_i, rst_ni)
  `TUL_ASSERT(remainder_below, done_q |-> rem_q < divisor_q, clk_i, rst_ni)

endmodule
