// Applies the class modes and the enable to the executor state and registers the gate outputs.
module tul_gate_output
  import tul_pkg::*;
#(
    parameter int unsigned Classes    = NumClasses,
    parameter int unsigned StepCycles = 13  // cycles step_o stays high after a step
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       gate_enabled_i,
    input class_cfg_t class_cfg_i   [Classes],

    input logic         [Classes-1:0] open_i,
    input time_left_t                 time_left_i  [   Classes],
    input time_left_t                 longest_i    [   Classes],
    input time_left_t                 released_i   [NumClasses],
    input logic                       hold_free_i,
    input logic                       leap_i,
    input frac_tenths_t               frac_tenths_i,
    input logic                       hold_i,
    input logic                       step_i,

    output gate_info_t               gate_info_o[Classes],
    output logic       [Classes-1:0] gate_now_o,
    output logic                     hold_o,
    output logic                     step_o
);

  `include "tul_assert.svh"

  // RELEASED WINDOW
  // The compiler switches it with the bank at the install, two cycles before the executor's
  // longest window reaches this stage, so it is delayed to match. A swap made by a step loads the
  // longest window without that delay, so the cycle after it takes the new bank directly and
  // refills the delay line with it.
  localparam int unsigned ReleasedDelay = 2;

  time_left_t released_delay_q[ReleasedDelay][Classes];
  logic [ReleasedDelay-1:0] hold_free_q;
  logic leap_q;
  time_left_t released_now[Classes];
  logic hold_free_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leap_q      <= 1'b0;
      hold_free_q <= '1;
      for (int i = 0; i < ReleasedDelay; i++) begin
        for (int c = 0; c < Classes; c++) begin
          released_delay_q[i][c] <= TimeLeftMax;
        end
      end
    end else begin
      leap_q <= leap_i;
      hold_free_q <= leap_q ? {ReleasedDelay{hold_free_i}} :
          {hold_free_q[ReleasedDelay-2:0], hold_free_i};
      for (int c = 0; c < Classes; c++) begin
        released_delay_q[0][c] <= released_i[c];
        for (int i = 1; i < ReleasedDelay; i++) begin
          released_delay_q[i][c] <= leap_q ? released_i[c] : released_delay_q[i-1][c];
        end
      end
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : g_released
    assign released_now[c] = leap_q ? released_i[c] : released_delay_q[ReleasedDelay-1][c];
  end
  assign hold_free_now = leap_q ? hold_free_i : hold_free_q[ReleasedDelay-1];

  // The hold also applies to a preemptable class that is not gated, which therefore has no
  // released window under a list that holds in every entry.
  time_left_t ungated_released;

  assign ungated_released = (gate_enabled_i && !hold_free_now) ? '0 : TimeLeftMax;

  // PER CLASS
  gate_info_t               info_q[Classes];
  logic       [Classes-1:0] gated;

  for (genvar c = 0; c < Classes; c++) begin : g_class
    class_cfg_t cfg;
    logic       gated_mode;

    assign cfg = class_cfg_i[c];
    assign gated_mode = cfg.mode == ModeCqf || cfg.mode == ModeGated || cfg.mode == ModeGatedCbs;
    assign gated[c] = gate_enabled_i && gated_mode;

    logic unused_cfg;
    assign unused_cfg = ^{cfg.preemptable, cfg.idle_slope, cfg.incr_1g, cfg.cells_reserved,
                          cfg.cells_max};

    gate_info_t   info_d;
    tenths_left_t tenths_open;

    // The scaled time is formed beside the mux, so the stage holds two adders.
    assign tenths_open = (tenths_left_t'(time_left_i[c]) << 3)
        + (tenths_left_t'(time_left_i[c]) << 1) - tenths_left_t'(frac_tenths_i);

    always_comb begin
      info_d.open        = !gated[c] || open_i[c];
      info_d.time_left   = !gated[c] ? TimeLeftMax : open_i[c] ? time_left_i[c] : '0;
      info_d.longest     = !gated[c] ? TimeLeftMax : longest_i[c];
      info_d.released    = !gated[c] ? ungated_released : released_now[c];
      info_d.frac_tenths = (gated[c] && open_i[c]) ? frac_tenths_i : '0;
      info_d.tenths_left = !gated[c] ? TenthsLeftMax : open_i[c] ? tenths_open : '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        info_q[c] <= {
          1'b1, TimeLeftMax, TimeLeftMax, TimeLeftMax, frac_tenths_t'(0), TenthsLeftMax
        };
      end else begin
        info_q[c] <= info_d;
      end
    end
  end

  // HOLD AND STEP
  localparam int unsigned StepWidth = $clog2(StepCycles + 1);

  logic                 hold_q;
  logic [StepWidth-1:0] step_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      step_count_q <= '0;
    end else begin
      hold_q <= gate_enabled_i && hold_i;
      if (!gate_enabled_i) begin
        step_count_q <= '0;
      end else if (step_i) begin
        step_count_q <= StepWidth'(StepCycles);
      end else if (step_count_q != '0) begin
        step_count_q <= step_count_q - 1'b1;
      end
    end
  end

  // CURRENT TIME
  // The state of the transmit instant, delayed by the lead, is the state of the current time.
  // One more stage matches the output register of gate_info_o.
  localparam int unsigned NowDelay = TxLeadCycles + 1;

  logic [Classes-1:0] open_delay_q[NowDelay];
  logic [Classes-1:0] now_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NowDelay; i++) begin
        open_delay_q[i] <= '1;
      end
    end else begin
      open_delay_q[0] <= open_i;
      for (int i = 1; i < NowDelay; i++) begin
        open_delay_q[i] <= open_delay_q[i-1];
      end
    end
  end

  assign now_open = open_delay_q[NowDelay-1];

  assign gate_now_o = ~gated | now_open;
  assign gate_info_o = info_q;

  assign hold_o = hold_q;
  assign step_o = step_count_q != '0;

  // ASSERTIONS
  for (genvar c = 0; c < Classes; c++) begin : g_check
    /* verilator lint_off UNUSEDSIGNAL */
    gate_info_t info;
    /* verilator lint_on UNUSEDSIGNAL */
    assign info = info_q[c];
    `TUL_ASSERT(closed_no_time, !info.open |-> info.time_left == '0, clk_i, rst_ni)
    `TUL_ASSERT(
        tenths_match,
        info.tenths_left == tenths_left_t'(info.time_left) * 10 - tenths_left_t'(info.frac_tenths),
        clk_i, rst_ni)
    `TUL_ASSERT(frac_in_range, info.frac_tenths <= 4'd10, clk_i, rst_ni)
    `TUL_ASSERT(released_within_longest, info.released <= info.longest, clk_i, rst_ni)
  end

endmodule
