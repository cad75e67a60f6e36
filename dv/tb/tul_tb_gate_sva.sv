// Gate exclusion check on the gate state and time left of the executor.
`include "tul_assert.svh"

module tul_tb_gate_sva
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses,
    parameter int unsigned SpanNs = tul_gate_pkg::MaxFrameWireNs,  // longest frame on the wire
    parameter int unsigned Latency = 3  // time input to the outputs that describe it
) (
    input logic clk_i,
    input logic rst_ni,
    input logic time_valid_i,
    input time_ns_t time_i,
    input logic step_i,
    input logic enabled_i,
    input logic exact_i,  // no later change can come, promise the whole time left
    input logic [Classes-1:0] open_i,
    input time_left_t time_left_i[Classes]
);

  localparam int unsigned QuietWidth = $clog2(Latency + 2);
  localparam logic [QuietWidth-1:0] QuietFull = QuietWidth'(Latency + 1);

  // INSTANT OF THE OUTPUTS
  time_ns_t out_time_q[Latency];

  always_ff @(posedge clk_i) begin
    out_time_q[0] <= time_i;
    for (int i = 1; i < Latency; i++) out_time_q[i] <= out_time_q[i-1];
  end

  // QUIET HISTORY
  // A time step, a disable or invalid time lets the gates close at once, which the specification
  // allows, so promises are dropped and tracking waits until the outputs describe settled instants.
  logic [QuietWidth-1:0] quiet_q;
  logic                  tracking;

  assign tracking = quiet_q == QuietFull;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (!time_valid_i || step_i || !enabled_i) begin
      quiet_q <= '0;
    end else if (!tracking) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // PROMISES
  time_ns_t promise_q[Classes];
  time_ns_t span     [Classes];
  time_ns_t reach    [Classes];

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      span[c] = time_ns_t'(time_left_i[c]);
      if (!exact_i && span[c] > time_ns_t'(SpanNs)) span[c] = time_ns_t'(SpanNs);
      reach[c] = out_time_q[Latency-1] + span[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Classes; c++) promise_q[c] <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (!tracking) begin
          promise_q[c] <= '0;
        end else if (open_i[c] && reach[c] > promise_q[c]) begin
          promise_q[c] <= reach[c];
        end
      end
    end
  end

  // GATE EXCLUSION
  logic [Classes-1:0] broken;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      broken[c] = tracking && out_time_q[Latency-1] < promise_q[c] && !open_i[c];
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < Classes; c++) begin
        `TUL_PROVE(!broken[c])
      end
    end
  end
`endif

  `TUL_ASSERT_NEVER(GateExclusion, broken != '0, clk_i, rst_ni)

endmodule

`ifdef TUL_SVA
bind tul_gate_executor tul_tb_gate_sva #(
    .Classes(Classes)
) u_gate_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .time_valid_i(time_valid_i),
    .time_i      (time_i),
    .step_i      (step_i),
    .enabled_i   (enabled_i),
    .exact_i     (1'b0),
    .open_i      (open_o),
    .time_left_i (time_left_o)
);
`endif
