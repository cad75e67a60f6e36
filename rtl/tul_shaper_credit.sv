// Credit-based shaper of one class (IEEE 802.1Q, clause 8.6.8.2).
module tul_shaper_credit
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input class_cfg_t cfg_i,
    input link_rate_e link_rate_i,
    input logic       rate_change_i,  // link_rate_i differs from the cycle before
    input logic       settling_i,     // incr_1g can still change after a change to 1 Gb/s
    input logic       gate_open_i,
    input logic       queued_i,       // head frame or preempted remainder

    // CHARGE OF THIS CLASS
    input logic                        frag_start_i,
    input logic                        charging_i,    // the shared sequence charges this class
    input logic [ShaperDebitWidth-1:0] debit_i,       // 0 unless charging_i
    input logic [ ShaperOwedWidth-1:0] owed_i,        // 0 unless charging_i

    output credit_t credit_o,
    output logic    eligible_o
);

  `include "tul_assert.svh"

  localparam int unsigned LeadGainWidth = IncrWidth + 4;
  localparam int unsigned SumWidth = CreditWidth + 1;
  localparam int unsigned LeadFactor = TxLeadCycles + 1;

  localparam credit_t CreditMax = {1'b0, {(CreditWidth - 1) {1'b1}}};
  localparam credit_t CreditMin = {1'b1, {(CreditWidth - 1) {1'b0}}};

  function automatic logic is_cbs(class_mode_e mode);
    return mode == ModeCbs || mode == ModeGatedCbs;
  endfunction

  logic transmitting;
  assign transmitting = charging_i || frag_start_i;

  // A class that sends back to back is never idle, so the start of a fragment is a boundary too.
  logic at_boundary;
  assign at_boundary = !charging_i || frag_start_i;

  // CONFIGURATION
  // Mode and slope are taken at a frame boundary only, so a frame on the wire keeps its rules.
  // Only the increment of the current rate is held. A rate change reloads it from the register
  // file in the same cycle, because the credit must rise by the new rate's increment at once.
  // While settling, the held value follows incr_1g, which still carries the slope written
  // before the change.
  class_mode_e mode_q;
  incr_t       incr_q;
  incr_t       incr_cfg;
  logic        cbs_q;
  logic        cbs_next;
  incr_t       incr_now;

  always_comb begin
    case (link_rate_i)
      Rate10G: incr_cfg = incr_t'(cfg_i.idle_slope) << 5;
      Rate5G:  incr_cfg = incr_t'(cfg_i.idle_slope) << 4;
      Rate2G5: incr_cfg = incr_t'(cfg_i.idle_slope) << 3;
      default: incr_cfg = cfg_i.incr_1g;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeStrict;
    end else if (at_boundary) begin
      mode_q <= cfg_i.mode;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      incr_q <= '0;
    end else if (at_boundary || rate_change_i || settling_i) begin
      incr_q <= incr_cfg;
    end
  end

  assign cbs_q = is_cbs(mode_q);
  assign cbs_next = at_boundary ? is_cbs(cfg_i.mode) : cbs_q;
  assign incr_now = (rate_change_i || settling_i) ? incr_cfg : incr_q;

  // CREDIT
  credit_t credit_q;
  credit_t credit_d;
  logic    gaining;
  logic    idle;
  logic [SumWidth-1:0] sum;
  credit_t limited;

  // A resumed remainder has no head frame and its start reaches the shaper a cycle late, so
  // the remainder itself counts as queued until its last fragment is done.
  assign gaining = gate_open_i && (queued_i || transmitting || credit_q[CreditWidth-1]);
  assign idle = gate_open_i && !queued_i && !transmitting;

  assign sum = {credit_q[CreditWidth-1], credit_q}
      + (gaining ? SumWidth'(incr_now) : '0) - SumWidth'(debit_i);

  always_comb begin
    limited = sum[CreditWidth-1:0];
    if (sum[SumWidth-1] != sum[SumWidth-2]) begin
      limited = sum[SumWidth-1] ? CreditMin : CreditMax;
    end

    credit_d = limited;
    if (idle && !limited[CreditWidth-1]) begin
      credit_d = '0;
    end
    if (!cbs_q || !cbs_next) begin
      credit_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  // ELIGIBILITY
  // The credit is projected to the release of a frame picked from the next selection sample,
  // TxLeadCycles + 1 cycles ahead because this result is registered, less everything still owed
  // for the fragment on the wire.
  logic [LeadGainWidth-1:0] lead_gain_q;
  logic [     SumWidth-1:0] projected;
  logic                     eligible_q;

  assign projected = {credit_q[CreditWidth-1], credit_q}
      + (gate_open_i ? SumWidth'(lead_gain_q) : '0) - SumWidth'(owed_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_gain_q <= '0;
      eligible_q  <= 1'b1;
    end else begin
      lead_gain_q <= LeadGainWidth'(incr_now) * LeadGainWidth'(LeadFactor);
      eligible_q  <= !cbs_q || !projected[SumWidth-1];
    end
  end

  assign credit_o = credit_q;

  logic unused_bits;
  assign unused_bits = ^{cfg_i.preemptable, cfg_i.cells_reserved, cfg_i.cells_max};
  assign eligible_o  = eligible_q;

  // ASSERTIONS
  `TUL_ASSERT(IdleOwesNothing, !charging_i |-> debit_i == '0 && owed_i == '0, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CreditWrapsDown,
                    credit_q[CreditWidth-1:CreditWidth-2] == 2'b01 && credit_d[CreditWidth-1],
                    clk_i, rst_ni)
  `TUL_ASSERT_NEVER(
      CreditWrapsUp,
      credit_q[CreditWidth-1:CreditWidth-2] == 2'b10 && !credit_d[CreditWidth-1] && credit_d != '0,
      clk_i, rst_ni)
  `TUL_ASSERT(CreditZeroOutsideCbs, !cbs_q |-> credit_q == '0, clk_i, rst_ni)

endmodule
