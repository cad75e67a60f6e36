// Converts the 1588 time to a nanosecond count at the transmit instant and detects steps.
module tul_gate_timebase
  import tul_pkg::*;
  import tul_gate_pkg::*;
#(
    parameter int unsigned LeadCycles = TxLeadCycles  // lead added to the sampled time
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ PtpSecWidth-1:0] ptp_sec_i,
    input logic [PtpNsecWidth-1:0] ptp_nsec_i,
    input logic [PtpFracWidth-1:0] ptp_frac_i,

    output logic                         valid_o,       // pipeline filled since reset
    output time_ns_t                     time_o,        // whole ns of sample + lead
    output logic     [ PtpFracWidth-1:0] frac_o,        // fraction of the instant in time_o
    output logic     [IntervalWidth-1:0] delta_o,       // whole-ns advance since the last sample
    output logic                         step_o,
    output logic                         step_early_o,  // step seen 1 cycle after the inputs
    output logic                         adjust_o       // adjustment, timed as step_early_o
);

  `include "tul_assert.svh"

  localparam longint unsigned LeadTotal = lead_frac_units(LeadCycles);
  localparam logic [PtpFracWidth-1:0] LeadFrac = PtpFracWidth'(LeadTotal % FracUnitsPerNs);
  localparam logic [IntervalWidth-1:0] LeadNs = IntervalWidth'(LeadTotal / FracUnitsPerNs);
  localparam int unsigned MulStages = 6;
  localparam int unsigned Stages = 12;
  localparam int unsigned DiffWidth = TimeWidth + PtpFracWidth;
  localparam int unsigned HalfWidth = DiffWidth / 2;

  // INPUT REGISTERS
  logic [ PtpSecWidth-1:0] sec_q;
  logic [PtpNsecWidth-1:0] nsec_q;
  logic [PtpFracWidth-1:0] frac_q;
  logic [      Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q   <= '0;
      nsec_q  <= '0;
      frac_q  <= '0;
      valid_q <= '0;
    end else begin
      sec_q   <= ptp_sec_i;
      nsec_q  <= ptp_nsec_i;
      frac_q  <= ptp_frac_i;
      valid_q <= {valid_q[Stages-2:0], 1'b1};
    end
  end

  // SECONDS TIMES 10^9
  // Three multiplies by 1000 = 1024 - 16 - 8, one subtraction per stage.
  time_ns_t mul_q [MulStages];
  time_ns_t base_q[MulStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MulStages; i++) begin
        mul_q[i]  <= '0;
        base_q[i] <= '0;
      end
    end else begin
      mul_q[0]  <= (TimeWidth'(sec_q) << 10) - (TimeWidth'(sec_q) << 4);
      base_q[0] <= TimeWidth'(sec_q);
      for (int i = 1; i < MulStages; i++) begin
        if (i % 2 == 1) begin
          mul_q[i]  <= mul_q[i-1] - (base_q[i-1] << 3);
          base_q[i] <= base_q[i-1];
        end else begin
          mul_q[i]  <= (mul_q[i-1] << 10) - (mul_q[i-1] << 4);
          base_q[i] <= mul_q[i-1];
        end
      end
    end
  end

  // NANOSECONDS PLUS LEAD
  logic [ IntervalWidth:0] small_q  [MulStages];
  logic [PtpFracWidth-1:0] sfrac_q  [MulStages];
  logic [  PtpFracWidth:0] frac_sum;

  assign frac_sum = {1'b0, frac_q} + {1'b0, LeadFrac};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MulStages; i++) begin
        small_q[i] <= '0;
        sfrac_q[i] <= '0;
      end
    end else begin
      small_q[0] <= (IntervalWidth + 1)'(nsec_q) + (IntervalWidth + 1)'(LeadNs)
                  + (IntervalWidth + 1)'(frac_sum[PtpFracWidth]);
      sfrac_q[0] <= frac_sum[PtpFracWidth-1:0];
      for (int i = 1; i < MulStages; i++) begin
        small_q[i] <= small_q[i-1];
        sfrac_q[i] <= sfrac_q[i-1];
      end
    end
  end

  // INSTANT
  time_ns_t                    time_q;
  logic     [PtpFracWidth-1:0] tfrac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q  <= '0;
      tfrac_q <= '0;
    end else begin
      time_q  <= mul_q[MulStages-1] + TimeWidth'(small_q[MulStages-1]);
      tfrac_q <= sfrac_q[MulStages-1];
    end
  end

  // STEP DETECTION
  // The 80-bit difference to the previous sample is split over two stages.
  time_ns_t                     prev_time_q;
  logic     [ PtpFracWidth-1:0] prev_frac_q;
  logic     [      HalfWidth:0] diff_low_q;
  logic     [    HalfWidth-1:0] diff_high_q;
  logic     [    HalfWidth-1:0] diff_low_d1_q;
  logic     [    HalfWidth-1:0] high_now_q;
  logic     [    HalfWidth-1:0] high_prev_q;
  logic     [IntervalWidth-1:0] delta_q       [2];
  time_ns_t                     time_d1_q;
  time_ns_t                     time_d2_q;
  logic                         step_q;
  logic     [    DiffWidth-1:0] now_full;
  logic     [    DiffWidth-1:0] prev_full;
  logic                         diff_ready;
  logic                         too_far;

  assign now_full = {time_q, tfrac_q};
  assign prev_full = {prev_time_q, prev_frac_q};
  assign diff_ready = valid_q[Stages-1];
  assign too_far = diff_high_q[HalfWidth-1]
                || (|{diff_high_q[HalfWidth-2:0], diff_low_d1_q[HalfWidth-1:20]})
                || (diff_low_d1_q[19:0] > 20'(StepLimitFrac));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_time_q   <= '0;
      prev_frac_q   <= '0;
      diff_low_q    <= '0;
      diff_high_q   <= '0;
      diff_low_d1_q <= '0;
      high_now_q    <= '0;
      high_prev_q   <= '0;
      delta_q[0]    <= '0;
      delta_q[1]    <= '0;
      time_d1_q     <= '0;
      time_d2_q     <= '0;
      step_q        <= 1'b0;
    end else begin
      prev_time_q   <= time_q;
      prev_frac_q   <= tfrac_q;

      diff_low_q    <= {1'b0, now_full[HalfWidth-1:0]} - {1'b0, prev_full[HalfWidth-1:0]};
      high_now_q    <= now_full[DiffWidth-1:HalfWidth];
      high_prev_q   <= prev_full[DiffWidth-1:HalfWidth];
      delta_q[0]    <= time_q[IntervalWidth-1:0] - prev_time_q[IntervalWidth-1:0];
      time_d1_q     <= time_q;

      diff_high_q   <= high_now_q - high_prev_q - HalfWidth'(diff_low_q[HalfWidth]);
      diff_low_d1_q <= diff_low_q[HalfWidth-1:0];
      delta_q[1]    <= delta_q[0];
      time_d2_q     <= time_d1_q;

      step_q        <= diff_ready && too_far;
    end
  end

  // EARLY STEP AND ADJUSTMENT DETECTION
  // The same rule is checked on the 1588 ports against bounds taken from the previous cycle's
  // inputs, so the step is registered at the end of the cycle it arrives in. A change of second
  // passes when the nanoseconds wrap by exactly one second. Each bound is a compare of the port
  // value with a register, to keep the input path to one carry chain. A change that is not a
  // step but lies outside the advance window around one clock period is an adjustment.
  localparam int unsigned RawWidth = PtpNsecWidth + PtpFracWidth + 2;
  localparam longint unsigned RawSecondFrac = 64'd1000000000 * FracUnitsPerNs;
  localparam longint unsigned PeriodMilliFrac = longint'(ClockPeriodPs) * FracUnitsPerNs;
  localparam longint unsigned ToleranceMilliFrac = longint'(AdjustToleranceFrac) * 1000;
  localparam longint unsigned AdvanceLowFrac = (PeriodMilliFrac - ToleranceMilliFrac + 999) / 1000;
  localparam longint unsigned AdvanceHighFrac = (PeriodMilliFrac + ToleranceMilliFrac) / 1000;
  localparam logic signed [RawWidth-1:0] RawLimit = RawWidth'(StepLimitFrac);
  localparam logic signed [RawWidth-1:0] RawSecond = RawWidth'(RawSecondFrac);
  localparam logic signed [RawWidth-1:0] RawAdvanceLow = RawWidth'(AdvanceLowFrac);
  localparam logic signed [RawWidth-1:0] RawAdvanceHigh = RawWidth'(AdvanceHighFrac);

  logic signed [   RawWidth-1:0] raw_in;
  logic signed [   RawWidth-1:0] raw_last;
  logic signed [   RawWidth-1:0] raw_high_q;  // previous input plus the limit
  logic signed [   RawWidth-1:0] wrap_low_q;  // previous input less one second
  logic signed [   RawWidth-1:0] wrap_high_q;
  logic        [PtpSecWidth-1:0] sec_next_q;
  logic                          same_second;
  logic                          next_second;
  logic                          in_range;
  logic                          in_wrap;
  logic                          step_early_q;
  logic signed [   RawWidth-1:0] advance_low_q;  // previous input plus the advance window
  logic signed [   RawWidth-1:0] advance_high_q;
  logic signed [   RawWidth-1:0] wrap_advance_low_q;  // the same less one second
  logic signed [   RawWidth-1:0] wrap_advance_high_q;
  logic                          in_advance;
  logic                          in_wrap_advance;
  logic                          step_early;
  logic                          adjust;
  logic                          adjust_q;

  assign raw_in = RawWidth'({ptp_nsec_i, ptp_frac_i});
  assign raw_last = RawWidth'({nsec_q, frac_q});
  assign same_second = ptp_sec_i == sec_q;
  assign next_second = ptp_sec_i == sec_next_q;
  assign in_range = raw_in >= raw_last && raw_in <= raw_high_q;
  assign in_wrap = raw_in >= wrap_low_q && raw_in <= wrap_high_q;
  assign in_advance = raw_in >= advance_low_q && raw_in <= advance_high_q;
  assign in_wrap_advance = raw_in >= wrap_advance_low_q && raw_in <= wrap_advance_high_q;
  assign step_early = !(same_second && in_range) && !(next_second && in_wrap);
  assign adjust = !step_early && !(same_second && in_advance) && !(next_second && in_wrap_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_high_q          <= '0;
      wrap_low_q          <= '0;
      wrap_high_q         <= '0;
      sec_next_q          <= '0;
      step_early_q        <= 1'b0;
      advance_low_q       <= '0;
      advance_high_q      <= '0;
      wrap_advance_low_q  <= '0;
      wrap_advance_high_q <= '0;
      adjust_q            <= 1'b0;
    end else begin
      raw_high_q          <= raw_in + RawLimit;
      wrap_low_q          <= raw_in - RawSecond;
      wrap_high_q         <= raw_in - (RawSecond - RawLimit);
      sec_next_q          <= ptp_sec_i + 1'b1;
      step_early_q        <= valid_q[0] && step_early;

      advance_low_q       <= raw_in + RawAdvanceLow;
      advance_high_q      <= raw_in + RawAdvanceHigh;
      wrap_advance_low_q  <= raw_in - (RawSecond - RawAdvanceLow);
      wrap_advance_high_q <= raw_in - (RawSecond - RawAdvanceHigh);
      adjust_q            <= valid_q[0] && adjust;
    end
  end

  // OUTPUTS
  time_ns_t                     time_out_q;
  logic     [IntervalWidth-1:0] delta_out_q;
  logic     [ PtpFracWidth-1:0] frac_d1_q;
  logic     [ PtpFracWidth-1:0] frac_d2_q;
  logic     [ PtpFracWidth-1:0] frac_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_out_q  <= '0;
      delta_out_q <= '0;
      frac_d1_q   <= '0;
      frac_d2_q   <= '0;
      frac_out_q  <= '0;
    end else begin
      time_out_q  <= time_d2_q;
      delta_out_q <= delta_q[1];
      frac_d1_q   <= tfrac_q;
      frac_d2_q   <= frac_d1_q;
      frac_out_q  <= frac_d2_q;
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign time_o = time_out_q;
  assign frac_o = frac_out_q;
  assign delta_o = delta_out_q;
  assign step_o = step_q;
  assign step_early_o = step_early_q;
  assign adjust_o = adjust_q;

  // ASSERTIONS
  `TUL_ASSERT(step_needs_valid, step_q |-> valid_q[Stages-1], clk_i, rst_ni)
  `TUL_ASSERT_NEVER(step_and_adjust, step_early_q && adjust_q, clk_i, rst_ni)

endmodule
