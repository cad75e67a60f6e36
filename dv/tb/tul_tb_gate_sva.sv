// Gate exclusion check on the gate state and time left of the executor.
`include "tul_assert.svh"

module tul_tb_gate_sva
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses,
    parameter int unsigned SpanNs = tul_gate_pkg::MaxFrameWireNs,  // longest frame on the wire
    parameter int unsigned Latency = 3,  // time input to the outputs that describe it
    parameter int unsigned TimeBits = TimeWidth  // fewer in a proof whose time stays small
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

  typedef logic [TimeBits-1:0] instant_t;
  localparam logic [QuietWidth-1:0] QuietFull = QuietWidth'(Latency + 1);

  // INSTANT OF THE OUTPUTS
  instant_t out_time_q[Latency];

  always_ff @(posedge clk_i) begin
    out_time_q[0] <= instant_t'(time_i);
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
  instant_t promise_q[Classes];
  instant_t span     [Classes];
  instant_t reach    [Classes];

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      span[c] = instant_t'(time_left_i[c]);
      if (!exact_i && span[c] > instant_t'(SpanNs)) span[c] = instant_t'(SpanNs);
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

  // STEADY TIME LEFT
  // Between two instants d apart, a gate that was open with more than d promised is still open
  // and promises at least d less. Chained over the instants this gives the exclusion above, and
  // the proof checks this form because it spans a single step.
  logic                   last_tracking_q;
  instant_t               last_time_q;
  logic     [Classes-1:0] last_open_q;
  instant_t               last_span_q     [Classes];
  instant_t               elapsed;
  logic     [Classes-1:0] shrunk;

  assign elapsed = out_time_q[Latency-1] - last_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_tracking_q <= 1'b0;
      last_time_q     <= '0;
      last_open_q     <= '0;
      for (int c = 0; c < Classes; c++) last_span_q[c] <= '0;
    end else begin
      last_tracking_q <= tracking;
      last_time_q     <= out_time_q[Latency-1];
      last_open_q     <= open_i;
      for (int c = 0; c < Classes; c++) last_span_q[c] <= span[c];
    end
  end

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      shrunk[c] = tracking && last_tracking_q && last_open_q[c] && last_span_q[c] > elapsed
               && (!open_i[c] || span[c] < last_span_q[c] - elapsed);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < Classes; c++) begin
        `TUL_PROVE(!shrunk[c])
      end
    end
  end
`endif

  `TUL_ASSERT_NEVER(GateExclusion, broken != '0, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(TimeLeftSteady, shrunk != '0, clk_i, rst_ni)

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
