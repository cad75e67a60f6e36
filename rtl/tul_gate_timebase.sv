// Converts the 1588 time to a nanosecond count at the transmit instant and detects steps.
module tul_gate_timebase
  import tul_pkg::*;
  import tul_gate_pkg::*;
#(
    parameter int unsigned LeadCycles = TxLeadCycles + EngineLatency  // lead added to each sample
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ PtpSecWidth-1:0] ptp_sec_i,
    input logic [PtpNsecWidth-1:0] ptp_nsec_i,
    input logic [PtpFracWidth-1:0] ptp_frac_i,

    output logic                         valid_o,       // time_o is a converted sample
    output time_ns_t                     time_o,        // whole ns of sample + lead
    output logic     [ PtpFracWidth-1:0] frac_o,        // fraction of the instant in time_o
    output logic     [IntervalWidth-1:0] delta_o,       // whole-ns advance since the last sample
    output logic                         step_o,        // step, or time invalid until now
    output logic                         step_early_o,  // step seen 1 cycle after the inputs
    output logic                         adjust_o       // adjustment, timed as step_early_o
);

  `include "tul_assert.svh"

  localparam longint unsigned LeadTotal = lead_frac_units(LeadCycles);
  localparam logic [PtpFracWidth-1:0] LeadFrac = PtpFracWidth'(LeadTotal % FracUnitsPerNs);
  localparam logic [IntervalWidth-1:0] LeadNs = IntervalWidth'(LeadTotal / FracUnitsPerNs);
  localparam time_ns_t NsPerSecond = 64'd1_000_000_000;
  localparam int unsigned CountWidth = $clog2(PtpSecWidth);
  localparam int unsigned Stages = 9;  // sum to time_o, for 11 cycles from the inputs

  // INPUT REGISTERS
  logic [ PtpSecWidth-1:0] sec_q;
  logic [PtpNsecWidth-1:0] nsec_q;
  logic [PtpFracWidth-1:0] frac_q;
  logic                    started_q;  // sec_q and nsec_q hold a sample

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q     <= '0;
      nsec_q    <= '0;
      frac_q    <= '0;
      started_q <= 1'b0;
    end else begin
      sec_q     <= ptp_sec_i;
      nsec_q    <= ptp_nsec_i;
      frac_q    <= ptp_frac_i;
      started_q <= 1'b1;
    end
  end

  // STEP AND ADJUSTMENT DETECTION
  // The step rule is checked on the 1588 ports against bounds taken from the previous cycle's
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
  logic                          port_same_second;
  logic                          port_next_second;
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
  assign port_same_second = ptp_sec_i == sec_q;
  assign port_next_second = ptp_sec_i == sec_next_q;
  assign in_range = raw_in >= raw_last && raw_in <= raw_high_q;
  assign in_wrap = raw_in >= wrap_low_q && raw_in <= wrap_high_q;
  assign in_advance = raw_in >= advance_low_q && raw_in <= advance_high_q;
  assign in_wrap_advance = raw_in >= wrap_advance_low_q && raw_in <= wrap_advance_high_q;
  assign step_early = !(port_same_second && in_range) && !(port_next_second && in_wrap);
  assign adjust = !step_early && !(port_same_second && in_advance)
               && !(port_next_second && in_wrap_advance);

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
      step_early_q        <= started_q && step_early;

      advance_low_q       <= raw_in + RawAdvanceLow;
      advance_high_q      <= raw_in + RawAdvanceHigh;
      wrap_advance_low_q  <= raw_in - (RawSecond - RawAdvanceLow);
      wrap_advance_high_q <= raw_in - (RawSecond - RawAdvanceHigh);
      adjust_q            <= started_q && adjust;
    end
  end

  // SECONDS TIMES 10^9
  // The product is compared with the seconds it stands for, not with the previous sample, so a
  // second that passes while the multiply runs is added once it ends.
  time_ns_t                   product_q;
  logic     [PtpSecWidth-1:0] product_sec_q;
  logic                       busy_q;
  logic     [ CountWidth-1:0] bits_left_q;
  logic                       product_ok_q;  // product_q stands for the sample in small_q
  logic                       same_second;
  logic                       next_second;

  assign same_second = sec_q == product_sec_q;
  assign next_second = sec_q == product_sec_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q     <= '0;
      product_sec_q <= '0;
      busy_q        <= 1'b0;
      bits_left_q   <= '0;
      product_ok_q  <= 1'b0;
    end else begin
      product_ok_q <= 1'b0;
      if (busy_q) begin
        // Shift-add from the top second bit. The seconds turn once round and end as they started.
        product_q     <= (product_q << 1) + (product_sec_q[PtpSecWidth-1] ? NsPerSecond : '0);
        product_sec_q <= {product_sec_q[PtpSecWidth-2:0], product_sec_q[PtpSecWidth-1]};
        bits_left_q   <= bits_left_q - 1'b1;
        busy_q        <= bits_left_q != '0;
      end else if (same_second) begin
        product_ok_q <= started_q;
      end else if (next_second) begin
        product_q     <= product_q + NsPerSecond;
        product_sec_q <= sec_q;
        product_ok_q  <= started_q;
      end else begin
        product_q     <= '0;
        product_sec_q <= sec_q;
        bits_left_q   <= CountWidth'(PtpSecWidth - 1);
        busy_q        <= 1'b1;
      end
    end
  end

  // NANOSECONDS PLUS LEAD
  logic [ IntervalWidth:0] small_q;
  logic [PtpFracWidth-1:0] small_frac_q;
  logic [  PtpFracWidth:0] frac_sum;
  logic                    step_early_d1_q;

  assign frac_sum = {1'b0, frac_q} + {1'b0, LeadFrac};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      small_q         <= '0;
      small_frac_q    <= '0;
      step_early_d1_q <= 1'b0;
    end else begin
      small_q <= (IntervalWidth + 1)'(nsec_q) + (IntervalWidth + 1)'(LeadNs)
               + (IntervalWidth + 1)'(frac_sum[PtpFracWidth]);
      small_frac_q <= frac_sum[PtpFracWidth-1:0];
      step_early_d1_q <= step_early_q;
    end
  end

  // INSTANT
  // The sum is delayed to keep the latency that the lead counts on.
  time_ns_t                     time_q     [Stages];
  logic     [ PtpFracWidth-1:0] time_frac_q[Stages];
  logic     [       Stages-1:0] valid_q;
  logic     [       Stages-1:0] jump_q;
  logic     [IntervalWidth-1:0] delta_q;
  logic                         step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Stages; i++) begin
        time_q[i]      <= '0;
        time_frac_q[i] <= '0;
      end
      valid_q <= '0;
      jump_q  <= '0;
      delta_q <= '0;
      step_q  <= 1'b1;
    end else begin
      time_q[0]      <= product_q + TimeWidth'(small_q);
      time_frac_q[0] <= small_frac_q;
      for (int i = 1; i < Stages; i++) begin
        time_q[i]      <= time_q[i-1];
        time_frac_q[i] <= time_frac_q[i-1];
      end
      valid_q <= {valid_q[Stages-2:0], product_ok_q};
      jump_q  <= {jump_q[Stages-2:0], step_early_d1_q};

      // Samples without a valid time, and the first valid one after them, count as steps.
      delta_q <= time_q[Stages-2][IntervalWidth-1:0] - time_q[Stages-1][IntervalWidth-1:0];
      step_q  <= jump_q[Stages-2] || !valid_q[Stages-2] || !valid_q[Stages-1];
    end
  end

  // OUTPUTS
  assign valid_o = valid_q[Stages-1];
  assign time_o = time_q[Stages-1];
  assign frac_o = time_frac_q[Stages-1];
  assign delta_o = delta_q;
  assign step_o = step_q;
  assign step_early_o = step_early_q;
  assign adjust_o = adjust_q;

  // ASSERTIONS
  `TUL_ASSERT(product_exact, !busy_q |-> product_q == TimeWidth'(product_sec_q) * NsPerSecond,
              clk_i, rst_ni)
  `TUL_ASSERT(no_time_is_step, !valid_o |-> step_o, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(step_and_adjust, step_early_q && adjust_q, clk_i, rst_ni)

endmodule
