// Credit-based shaper of one class (IEEE 802.1Q, clause 8.6.8.2).
module tul_shaper_credit
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input class_cfg_t cfg_i,
    input link_rate_e link_rate_i,
    input logic       rate_change_i,  // link_rate_i differs from the cycle before
    input logic       gate_open_i,
    input logic       head_valid_i,

    // FRAGMENT STARTS OF THIS CLASS
    input logic                    frag_start_i,
    input logic       [LenWidth:0] frag_bytes_i,  // wire bytes, overhead included
    input link_rate_e              frag_rate_i,
    input logic                    frag_cut_i,    // the fragment on the wire was cut
    input logic       [LenWidth:0] cut_bytes_i,   // its wire bytes after the cut

    output credit_t credit_o,
    output logic    eligible_o
);

  `include "tul_assert.svh"

  // DEBIT AMOUNTS
  // Credit is in bits with CreditFracBits fraction bits. A byte is worth 8 bits, and the debit
  // per cycle is the port bits per cycle of the fragment's rate.
  localparam int unsigned DebitWidth = IncrWidth;
  localparam int unsigned CountWidth = LenWidth + 3;
  localparam int unsigned ByteShift = CreditFracBits + 3;
  localparam int unsigned RemWidth = LenWidth + 1 + ByteShift;
  localparam int unsigned LeadGainWidth = IncrWidth + 4;
  localparam int unsigned SumWidth = CreditWidth + 1;
  localparam int unsigned LeadFactor = TxLeadCycles + 1;

  typedef logic [DebitWidth-1:0] debit_t;

  localparam debit_t Debit10G = debit_t'(32) << CreditFracBits;
  localparam debit_t Debit5G = debit_t'(16) << CreditFracBits;
  localparam debit_t Debit2G5 = debit_t'(8) << CreditFracBits;

  // At 1 Gb/s a cycle is 3.2 bits, which is not a whole number of credit units. Five cycles
  // make exactly 16 bits, so the first cycle of every five carries the extra unit, and a
  // fragment of an odd number of bytes ends with a partial cycle of 1.6 bits less that unit.
  localparam debit_t Debit1GFirst = debit_t'(3355444);
  localparam debit_t Debit1GOther = debit_t'(3355443);
  localparam debit_t Debit1GTail = debit_t'(1677721);

  localparam credit_t CreditMax = {1'b0, {(CreditWidth - 1) {1'b1}}};
  localparam credit_t CreditMin = {1'b1, {(CreditWidth - 1) {1'b0}}};

  function automatic logic is_cbs(class_mode_e mode);
    return mode == ModeCbs || mode == ModeGatedCbs;
  endfunction

  // FRAGMENT LENGTH IN CYCLES
  typedef logic [LenWidth:0] wire_bytes_t;
  typedef logic [CountWidth-1:0] count_t;

  // At 1 Gb/s a byte takes 2.5 cycles
  function automatic count_t cycles_of(wire_bytes_t bytes, link_rate_e rate);
    case (rate)
      Rate10G: return count_t'(bytes[LenWidth:2]);
      Rate5G:  return count_t'(bytes[LenWidth:1]);
      Rate2G5: return count_t'(bytes);
      default: return count_t'({bytes, 1'b0}) + count_t'(bytes[LenWidth:1]);
    endcase
  endfunction

  function automatic debit_t tail_of(logic [1:0] low_bits, link_rate_e rate);
    case (rate)
      Rate10G: return debit_t'(low_bits) << ByteShift;
      Rate5G:  return debit_t'(low_bits[0]) << ByteShift;
      Rate2G5: return '0;
      default: return low_bits[0] ? Debit1GTail : '0;
    endcase
  endfunction

  count_t start_count;
  debit_t start_tail;
  count_t cut_count;
  debit_t cut_tail;

  assign start_count = cycles_of(frag_bytes_i, frag_rate_i);
  assign start_tail  = tail_of(frag_bytes_i[1:0], frag_rate_i);

  // DEBIT SEQUENCE
  logic        [CountWidth-1:0] count_q;  // full cycles left
  debit_t                       tail_q;  // partial last cycle, 0 when none
  link_rate_e                   rate_q;
  logic        [           2:0] phase_q;  // cycle within five at 1 Gb/s
  logic        [  RemWidth-1:0] rem_q;  // debit not yet applied
  wire_bytes_t                  planned_q;  // wire bytes of the fragment being charged
  count_t                       planned_count_q;
  debit_t                       debit;
  logic                         debiting;
  logic                         transmitting;

  assign debiting = count_q != '0 || tail_q != '0;
  assign transmitting = debiting || frag_start_i;

  // A class that sends back to back is never idle, so the start of a fragment is a boundary too.
  logic at_boundary;
  assign at_boundary = !debiting || frag_start_i;

  always_comb begin
    debit = tail_q;
    if (count_q != '0) begin
      case (rate_q)
        Rate10G: debit = Debit10G;
        Rate5G:  debit = Debit5G;
        Rate2G5: debit = Debit2G5;
        default: debit = (phase_q == 3'd0) ? Debit1GFirst : Debit1GOther;
      endcase
    end
  end

  // A cut fragment keeps its schedule up to the cut and drops the rest, so from then on it is
  // charged exactly like a fragment that was started with the cut length.
  // A start and a cut never meet, so one signed term carries either into rem_q.
  logic signed [LenWidth+1:0] cut_change;
  logic        [RemWidth-1:0] rem_adjust;

  assign cut_change = signed'({1'b0, cut_bytes_i}) - signed'({1'b0, planned_q});

  always_comb begin
    rem_adjust = '0;
    if (frag_start_i) begin
      rem_adjust = RemWidth'(frag_bytes_i) << ByteShift;
    end else if (frag_cut_i) begin
      rem_adjust = RemWidth'(cut_change) << ByteShift;
    end
  end

  assign cut_count = cycles_of(cut_bytes_i, rate_q);
  assign cut_tail  = tail_of(cut_bytes_i[1:0], rate_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tail_q <= '0;
      rate_q <= Rate10G;
      phase_q <= '0;
      rem_q <= '0;
      planned_q <= '0;
      planned_count_q <= '0;
    end else begin
      rem_q <= rem_q - RemWidth'(debit) + rem_adjust;
      if (frag_start_i) begin
        count_q <= start_count;
        tail_q <= start_tail;
        rate_q <= frag_rate_i;
        phase_q <= '0;
        planned_q <= frag_bytes_i;
        planned_count_q <= start_count;
      end else if (frag_cut_i) begin
        count_q <= count_q - 1'b1 - (planned_count_q - cut_count);
        tail_q <= cut_tail;
        phase_q <= (phase_q == 3'd4) ? 3'd0 : phase_q + 3'd1;
        planned_q <= cut_bytes_i;
        planned_count_q <= cut_count;
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
        phase_q <= (phase_q == 3'd4) ? 3'd0 : phase_q + 3'd1;
      end else begin
        tail_q <= '0;
      end
    end
  end

  // CONFIGURATION
  // Mode and slope are taken at a frame boundary only, so a frame on the wire keeps its rules.
  // Only the increment of the current rate is held. A rate change reloads it from the register
  // file in the same cycle, because the credit must rise by the new rate's increment at once.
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
    end else if (at_boundary || rate_change_i) begin
      incr_q <= incr_cfg;
    end
  end

  assign cbs_q = is_cbs(mode_q);
  assign cbs_next = at_boundary ? is_cbs(cfg_i.mode) : cbs_q;
  assign incr_now = rate_change_i ? incr_cfg : incr_q;

  // CREDIT
  credit_t credit_q;
  credit_t credit_d;
  logic    gaining;
  logic    idle;
  logic [SumWidth-1:0] sum;
  credit_t limited;

  assign gaining = gate_open_i && (head_valid_i || transmitting || credit_q[CreditWidth-1]);
  assign idle = gate_open_i && !head_valid_i && !transmitting;

  assign sum = {credit_q[CreditWidth-1], credit_q}
      + (gaining ? SumWidth'(incr_now) : '0) - SumWidth'(debit);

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
      + (gate_open_i ? SumWidth'(lead_gain_q) : '0) - SumWidth'(rem_q);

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
  // An idle debit sequence has charged exactly 8 bits for every wire byte.
  `TUL_ASSERT(DebitExact, !debiting |-> rem_q == '0, clk_i, rst_ni)
  `TUL_ASSERT(
      CutLeavesCycles,
      frag_cut_i |-> !frag_start_i && cut_bytes_i < planned_q && count_q > planned_count_q - cut_count,
      clk_i, rst_ni)
  `TUL_ASSERT(FragmentAfterWire,
              frag_start_i |-> (count_q == '0 || (count_q == 1 && tail_q == '0)), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CreditWrapsDown,
                    credit_q[CreditWidth-1:CreditWidth-2] == 2'b01 && credit_d[CreditWidth-1],
                    clk_i, rst_ni)
  `TUL_ASSERT_NEVER(
      CreditWrapsUp,
      credit_q[CreditWidth-1:CreditWidth-2] == 2'b10 && !credit_d[CreditWidth-1] && credit_d != '0,
      clk_i, rst_ni)
  `TUL_ASSERT(CreditZeroOutsideCbs, !cbs_q |-> credit_q == '0, clk_i, rst_ni)

  // DEBIT STILL OWED
  // The debit left in the sequence is worked out from the cycle count again, for the invariants
  // only. At 1 Gb/s the count of cycles that carry the extra unit, n, is checked through
  // 5n <= count + m < 5n + 5 rather than by a division, which the solvers handle poorly. The
  // check is also scaled by 5 there, with 5 x (rem - tail) + count = 16 bits per cycle left
  // + 5n, because the solvers do not finish an induction step that multiplies the count by
  // Debit1GOther.
`ifdef FORMAL
  `define TUL_SHAPER_OWED
`elsif TUL_SVA
  `define TUL_SHAPER_OWED
`endif
`ifdef TUL_SHAPER_OWED
  // Wide enough that the product never wraps, so the checks also bound the count.
  localparam int unsigned OwedWidth = RemWidth + CountWidth;

  logic [OwedWidth-1:0] rem_wide;
  logic [OwedWidth-1:0] full_cycles;  // debit of the full cycles, 16 bits each at 1 Gb/s
  logic [OwedWidth-1:0] fifths;  // 5 x (rem - tail) + count
  logic [OwedWidth-1:0] reach;  // count + m, m = 4 at phase 0, else phase - 1
  logic                 owed_ok;
  logic                 tail_legal;

  always_comb begin
    rem_wide = OwedWidth'(rem_q);
    reach = OwedWidth'(count_q) + ((phase_q == 3'd0) ? OwedWidth'(4) : OwedWidth'(phase_q - 3'd1));
    case (rate_q)
      Rate10G: begin
        full_cycles = OwedWidth'(count_q) * OwedWidth'(Debit10G);
        tail_legal  = tail_q[ByteShift-1:0] == '0 && tail_q <= (debit_t'(3) << ByteShift);
      end
      Rate5G: begin
        full_cycles = OwedWidth'(count_q) * OwedWidth'(Debit5G);
        tail_legal  = tail_q == '0 || tail_q == (debit_t'(1) << ByteShift);
      end
      Rate2G5: begin
        full_cycles = OwedWidth'(count_q) * OwedWidth'(Debit2G5);
        tail_legal  = tail_q == '0;
      end
      default: begin
        full_cycles = OwedWidth'(count_q) << (ByteShift + 1);
        tail_legal  = tail_q == '0 || tail_q == Debit1GTail;
      end
    endcase
    fifths = (rem_wide - OwedWidth'(tail_q)) * 5 + OwedWidth'(count_q);
    if (rate_q == Rate1G) begin
      owed_ok = rem_wide >= OwedWidth'(tail_q) && fifths >= full_cycles
          && fifths - full_cycles <= reach && reach < fifths - full_cycles + 5;
    end else begin
      owed_ok = rem_wide == full_cycles + OwedWidth'(tail_q);
    end
  end

  `TUL_ASSERT(RemainingDebit, owed_ok, clk_i, rst_ni)
  `TUL_ASSERT(DebitTailLegal, tail_legal && phase_q <= 3'd4, clk_i, rst_ni)

  always_comb begin
    if (rst_ni) begin
      `TUL_PROVE(owed_ok)
      `TUL_PROVE(tail_legal && phase_q <= 3'd4)
    end
  end
  `undef TUL_SHAPER_OWED
`endif

endmodule
