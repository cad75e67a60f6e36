// Debit sequence of the fragment on the wire, shared by every class.
module tul_shaper_debit
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input frag_start_t frag_start_i,
    input frag_start_t frag_cut_i,    // wire_bytes is the length after the cut

    output logic                          busy_o,   // a fragment of class_o is being charged
    output class_t                        class_o,
    output logic   [ShaperDebitWidth-1:0] debit_o,  // charge of this cycle to class_o
    output logic   [ ShaperOwedWidth-1:0] owed_o    // charge of class_o not yet applied
);

  `include "tul_assert.svh"

  // DEBIT AMOUNTS
  // Credit is in bits with CreditFracBits fraction bits. A byte is worth 8 bits, and the debit
  // per cycle is the port bits per cycle of the fragment's rate.
  localparam int unsigned CountWidth = LenWidth + 3;
  localparam int unsigned ByteShift = CreditFracBits + 3;
  localparam int unsigned RemWidth = ShaperOwedWidth;

  typedef logic [ShaperDebitWidth-1:0] debit_t;

  localparam debit_t Debit10G = debit_t'(32) << CreditFracBits;
  localparam debit_t Debit5G = debit_t'(16) << CreditFracBits;
  localparam debit_t Debit2G5 = debit_t'(8) << CreditFracBits;

  // At 1 Gb/s a cycle is 3.2 bits, which is not a whole number of credit units. Five cycles
  // make exactly 16 bits, so the first cycle of every five carries the extra unit, and a
  // fragment of an odd number of bytes ends with a partial cycle of 1.6 bits less that unit.
  localparam debit_t Debit1GFirst = debit_t'(3355444);
  localparam debit_t Debit1GOther = debit_t'(3355443);
  localparam debit_t Debit1GTail = debit_t'(1677721);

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

  logic        frag_start;
  logic        frag_cut;
  wire_bytes_t frag_bytes;
  wire_bytes_t cut_bytes;
  count_t      start_count;
  debit_t      start_tail;
  count_t      cut_count;
  debit_t      cut_tail;

  // CHARGED BYTES
  // A continuation fragment is charged for its data only. Its preamble, mCRC and gap exist only
  // because of preemption, and IEEE 802.1Q keeps that overhead out of the reserved bandwidth.
  localparam wire_bytes_t ResumeOverhead = wire_bytes_t'(OverheadBytes);

  assign frag_start  = frag_start_i.valid;
  assign frag_cut    = frag_cut_i.valid;
  assign frag_bytes  = frag_start_i.wire_bytes - (frag_start_i.first ? '0 : ResumeOverhead);
  assign cut_bytes   = frag_cut_i.wire_bytes - (frag_cut_i.first ? '0 : ResumeOverhead);
  assign start_count = cycles_of(frag_bytes, frag_start_i.rate);
  assign start_tail  = tail_of(frag_bytes[1:0], frag_start_i.rate);

  // DEBIT SEQUENCE
  // A start may meet the last debit of the fragment before. That debit still goes to the class
  // held in class_q, and the new fragment is loaded behind it.
  count_t                     count_q;  // full cycles left
  debit_t                     tail_q;  // partial last cycle, 0 when none
  link_rate_e                 rate_q;
  logic        [         2:0] phase_q;  // cycle within five at 1 Gb/s
  logic        [RemWidth-1:0] rem_q;  // debit not yet applied
  wire_bytes_t                planned_q;  // bytes charged for the fragment
  count_t                     planned_count_q;
  class_t                     class_q;
  debit_t                     debit;
  logic                       debiting;

  assign debiting = count_q != '0 || tail_q != '0;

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

  assign cut_change = signed'({1'b0, cut_bytes}) - signed'({1'b0, planned_q});

  always_comb begin
    rem_adjust = '0;
    if (frag_start) begin
      rem_adjust = RemWidth'(frag_bytes) << ByteShift;
    end else if (frag_cut) begin
      rem_adjust = RemWidth'(cut_change) << ByteShift;
    end
  end

  assign cut_count = cycles_of(cut_bytes, rate_q);
  assign cut_tail  = tail_of(cut_bytes[1:0], rate_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tail_q <= '0;
      rate_q <= Rate10G;
      phase_q <= '0;
      rem_q <= '0;
      planned_q <= '0;
      planned_count_q <= '0;
      class_q <= '0;
    end else begin
      rem_q <= rem_q - RemWidth'(debit) + rem_adjust;
      if (frag_start) begin
        count_q <= start_count;
        tail_q <= start_tail;
        rate_q <= frag_start_i.rate;
        phase_q <= '0;
        planned_q <= frag_bytes;
        planned_count_q <= start_count;
        class_q <= frag_start_i.tclass;
      end else if (frag_cut) begin
        count_q <= count_q - 1'b1 - (planned_count_q - cut_count);
        tail_q <= cut_tail;
        phase_q <= (phase_q == 3'd4) ? 3'd0 : phase_q + 3'd1;
        planned_q <= cut_bytes;
        planned_count_q <= cut_count;
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
        phase_q <= (phase_q == 3'd4) ? 3'd0 : phase_q + 3'd1;
      end else begin
        tail_q <= '0;
      end
    end
  end

  assign busy_o  = debiting;
  assign class_o = class_q;
  assign debit_o = debit;
  assign owed_o  = rem_q;

  logic unused_cut;
  assign unused_cut = ^{frag_cut_i.rate};

  // ASSERTIONS
  // An idle debit sequence has charged exactly 8 bits for every charged byte.
  `TUL_ASSERT(DebitExact, !debiting |-> rem_q == '0, clk_i, rst_ni)
  `TUL_ASSERT(StartCutApart, !(frag_start && frag_cut), clk_i, rst_ni)
  `TUL_ASSERT(
      CutLeavesCycles,
      frag_cut |-> frag_cut_i.tclass == class_q && cut_bytes < planned_q && count_q > planned_count_q - cut_count,
      clk_i, rst_ni)
  `TUL_ASSERT(FragmentAfterWire, frag_start |-> (count_q == '0 || (count_q == 1 && tail_q == '0)),
              clk_i, rst_ni)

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
