// Applies the class modes and the enable to the executor state and registers the gate outputs.
module tul_gate_output
  import tul_pkg::*;
  import tul_gate_pkg::EngineLatency;
  import tul_gate_pkg::ExecLatency;
  import tul_gate_pkg::FracUnitsPerNs;
#(
    parameter int unsigned Classes    = NumClasses,
    parameter int unsigned StepCycles = tul_gate_pkg::StepCycles  // cycles step_o is held
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       gate_enabled_i,
    input class_cfg_t class_cfg_i   [Classes],

    input logic [Classes-1:0] open_i,
    input time_left_t time_left_i[Classes],
    input time_left_t longest_i[Classes],
    input time_left_t released_i[NumClasses],
    input logic hold_free_i,
    input logic leap_i,  // swap made by a step
    input logic [PtpFracWidth-1:0] frac_i,  // fraction of the instant
    input logic hold_i,
    input logic step_i,  // step seen 1 cycle after the inputs
    input logic adjust_i,  // adjustment, timed as step_i

    output gate_info_t               gate_info_o[Classes],
    output logic       [Classes-1:0] gate_now_o,
    output logic                     hold_o,
    output logic                     step_o
);

  `include "tul_assert.svh"

  // FRACTION OF THE INSTANT
  // Tenths of the time base's fraction, rounded up, delayed to meet the executor output in the
  // same cycle as the time left of that instant. The time base drops the lead below one 2^-16 ns
  // unit (0.4 unit for 27 cycles), so that remainder is added back in tenths of a unit before the
  // rounding, or a fraction just above a tenth would round one tenth low.
  localparam int unsigned LeadCycles = TxLeadCycles + EngineLatency;
  localparam longint unsigned LeadMilliFrac = longint'(LeadCycles) * ClockPeriodPs * FracUnitsPerNs;
  localparam int unsigned LeadRemainderTenths = int'(((LeadMilliFrac % 1000) * 10 + 999) / 1000);
  localparam int unsigned ScaledWidth = PtpFracWidth + 4;
  localparam int unsigned FracStages = 2;
  localparam int unsigned FracDelay = ExecLatency - FracStages;

  logic         [ScaledWidth-1:0] frac_scaled_q;  // 10 x fraction, in 2^-16 ns
  frac_tenths_t                   frac_tenths_q;
  frac_tenths_t                   frac_delay_q                                 [FracDelay];
  frac_tenths_t                   frac_tenths;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_scaled_q <= '0;
      frac_tenths_q <= '0;
      for (int i = 0; i < FracDelay; i++) begin
        frac_delay_q[i] <= '0;
      end
    end else begin
      frac_scaled_q <= (ScaledWidth'(frac_i) << 3) + (ScaledWidth'(frac_i) << 1);
      frac_tenths_q <= frac_tenths_t'((frac_scaled_q
                                       + ScaledWidth'(FracUnitsPerNs - 1 + LeadRemainderTenths))
                                      >> PtpFracWidth);
      frac_delay_q[0] <= frac_tenths_q;
      for (int i = 1; i < FracDelay; i++) begin
        frac_delay_q[i] <= frac_delay_q[i-1];
      end
    end
  end

  assign frac_tenths = frac_delay_q[FracDelay-1];

  // RELEASED WINDOW
  // The compiler switches it with the bank at the install, two cycles before the executor's
  // longest window reaches this stage, so it is delayed to match. A swap made by a step loads the
  // longest window without that delay, so the two cycles after it bypass the delay too.
  localparam int unsigned ReleasedDelay = 2;

  time_left_t                     released_delay_q[ReleasedDelay][Classes];
  logic       [ReleasedDelay-1:0] hold_free_q;
  logic       [ReleasedDelay-1:0] leap_q;
  logic                           leap_bypass;

  assign leap_bypass = |leap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leap_q      <= '0;
      hold_free_q <= '1;
      for (int i = 0; i < ReleasedDelay; i++) begin
        for (int c = 0; c < Classes; c++) begin
          released_delay_q[i][c] <= TimeLeftMax;
        end
      end
    end else begin
      leap_q      <= {leap_q[ReleasedDelay-2:0], leap_i};
      hold_free_q <= {hold_free_q[ReleasedDelay-2:0], hold_free_i};
      for (int c = 0; c < Classes; c++) begin
        released_delay_q[0][c] <= released_i[c];
        for (int i = 1; i < ReleasedDelay; i++) begin
          released_delay_q[i][c] <= released_delay_q[i-1][c];
        end
      end
    end
  end

  // The hold also applies to a preemptable class that is not gated, which therefore has no
  // released window under a list that holds in every entry.
  time_left_t ungated_released;
  logic       hold_free;

  assign hold_free        = leap_bypass ? hold_free_i : hold_free_q[ReleasedDelay-1];
  assign ungated_released = (gate_enabled_i && !hold_free) ? '0 : TimeLeftMax;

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
        + (tenths_left_t'(time_left_i[c]) << 1) - tenths_left_t'(frac_tenths);

    always_comb begin
      info_d.open = !gated[c] || open_i[c];
      info_d.time_left = !gated[c] ? TimeLeftMax : open_i[c] ? time_left_i[c] : '0;
      info_d.longest = !gated[c] ? TimeLeftMax : longest_i[c];
      info_d.released    = !gated[c] ? ungated_released
                         : leap_bypass ? released_i[c] : released_delay_q[ReleasedDelay-1][c];
      info_d.frac_tenths = (gated[c] && open_i[c]) ? frac_tenths : '0;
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
  // An adjustment cancels the planned starts like a step, because those frames were selected on
  // the old time, but the executor keeps following the list without a resync.
  localparam int unsigned StepWidth = $clog2(StepCycles + 1);

  logic                 time_change;
  logic                 hold_q;
  logic [StepWidth-1:0] step_count_q;

  assign time_change = step_i || adjust_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      step_count_q <= '0;
    end else begin
      hold_q <= gate_enabled_i && hold_i;
      if (!gate_enabled_i) begin
        step_count_q <= '0;
      end else if (time_change) begin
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
  assign step_o = (time_change && gate_enabled_i) || step_count_q != '0;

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
