// Transmission selection of the next express and preemptable candidates.
`include "tul_assert.svh"

module tul_tx_select
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  head_info_t                head_i           [Classes],
    input  gate_info_t                gate_info_i      [Classes],
    input  logic        [Classes-1:0] shaper_eligible_i,
    input  class_cfg_t                class_cfg_i      [Classes],
    input  link_rate_e                link_rate_i,
    input  logic                      hold_i,
    input  logic                      preempt_active_i,
    input  logic        [Classes-1:0] class_busy_i,
    input  logic                      remainder_valid_i,
    input  class_t                    remainder_class_i,
    output cand_t                     express_cand_o,
    output cand_t                     preempt_cand_o,
    output logic        [Classes-1:0] head_drop_o,
    output drop_event_t               head_drop_event_o
);

  // FIT
  // A frame fits the longest window when (length + 12) x deci_ns_per_byte(rate) <= 10 x longest
  // - 33. The first sample of an opening can fall up to one time advance (3.2039 ns) after it, so
  // only such a frame fits at some sample of every opening. Both sides are divided by 2, and by 10
  // at 1 Gb/s, with the margin rounded up (17 units of 0.2 ns, 4 ns), so that the compare holds two
  // adders and a constant shift.
  localparam int unsigned FitWidth = TimeLeftWidth + 3;
  typedef logic [FitWidth-1:0] fit_t;

  function automatic logic frame_fits(time_left_t time_left, len_t length, link_rate_e rate);
    fit_t time_scaled;
    fit_t frame_bytes;
    fit_t frame_scaled;
    frame_bytes = fit_t'(length) + fit_t'(PreambleBytes + FcsBytes);
    time_scaled = (rate == Rate1G) ? fit_t'(time_left) :
        (fit_t'(time_left) << 2) + fit_t'(time_left);
    case (rate)
      Rate1G:  frame_scaled = (frame_bytes << 3) + fit_t'(DropMargin1GNs);
      Rate2G5: frame_scaled = (frame_bytes << 4) + fit_t'(DropMarginFifths);
      Rate5G:  frame_scaled = (frame_bytes << 3) + fit_t'(DropMarginFifths);
      default: frame_scaled = (frame_bytes << 2) + fit_t'(DropMarginFifths);
    endcase
    return time_scaled >= frame_scaled;
  endfunction

  // The time left is exact in tenths of a ns, because every close lies on a whole ns. At 1 Gb/s a
  // byte is 8 ns, so the whole ns of the exact time left are compared instead, which is
  // time_left - 1 when the instant has a fraction.
  localparam int unsigned TenthsFitWidth = TenthsLeftWidth + 1;
  typedef logic [TenthsFitWidth-1:0] tenths_fit_t;

  function automatic logic frame_fits_exact(time_left_t time_left, frac_tenths_t frac_tenths,
                                            tenths_left_t tenths_left, len_t length,
                                            link_rate_e rate);
    tenths_fit_t frame_bytes;
    tenths_fit_t frame_scaled;
    logic        past_ns;
    frame_bytes = tenths_fit_t'(length) + tenths_fit_t'(PreambleBytes + FcsBytes);
    past_ns = frac_tenths != '0;
    case (rate)
      Rate1G:  frame_scaled = frame_bytes << 3;
      Rate2G5: frame_scaled = frame_bytes << 5;
      Rate5G:  frame_scaled = frame_bytes << 4;
      default: frame_scaled = frame_bytes << 3;
    endcase
    if (rate == Rate1G) begin
      return past_ns ? tenths_fit_t'(time_left) > frame_scaled :
          tenths_fit_t'(time_left) >= frame_scaled;
    end
    return tenths_fit_t'(tenths_left) >= frame_scaled;
  endfunction

  // STAGE 1: ELIGIBILITY
  logic [Classes-1:0] express_elig_d;
  logic [Classes-1:0] express_elig_q;
  logic [Classes-1:0] preempt_elig_d;
  logic [Classes-1:0] preempt_elig_q;
  len_t length_q[Classes];
  logic [Classes-1:0] drop_want;
  logic [Classes-1:0] head_drop_d;
  logic [Classes-1:0] head_drop_q;
  logic [Classes-1:0] in_flight;  // picked or about to be picked, so a reservation may follow
  cand_t express_cand_q;
  cand_t preempt_cand_q;

  for (genvar c = 0; c < Classes; c++) begin : g_class
    head_info_t head;
    gate_info_t gate;
    /* verilator lint_off UNUSEDSIGNAL */
    class_cfg_t cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       fit;
    logic       fit_longest;
    logic       preempt_path;
    time_left_t window;
    logic       held;
    logic       masked;
    logic       eligible;

    assign head = head_i[c];
    assign gate = gate_info_i[c];
    assign cfg = class_cfg_i[c];

    assign fit = frame_fits_exact(
        gate.time_left, gate.frac_tenths, gate.tenths_left, head.length, link_rate_i
    );
    // A preemptable frame starts only where no hold is in force while preemption is active.
    assign preempt_path = preempt_active_i & cfg.preemptable;
    assign window = preempt_path ? gate.released : gate.longest;
    assign fit_longest = frame_fits(window, head.length, link_rate_i);
    assign held = preempt_path & hold_i;
    assign masked = remainder_valid_i & (remainder_class_i == class_t'(c));
    assign eligible = head.valid & gate.open & shaper_eligible_i[c] & fit & ~class_busy_i[c] &
        ~held & ~masked & ~head_drop_q[c];

    assign in_flight[c] = express_elig_q[c] | preempt_elig_q[c] |
        (express_cand_q.valid & (express_cand_q.tclass == class_t'(c))) |
        (preempt_cand_q.valid & (preempt_cand_q.tclass == class_t'(c)));
    assign drop_want[c] = head.valid & ~fit_longest & ~eligible & ~class_busy_i[c] &
        ~in_flight[c] & ~head_drop_q[c];

    assign express_elig_d[c] = eligible & ~preempt_path;
    assign preempt_elig_d[c] = eligible & preempt_path;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        length_q[c] <= '0;
      end else begin
        length_q[c] <= head.length;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_elig_q <= '0;
      preempt_elig_q <= '0;
    end else begin
      express_elig_q <= express_elig_d;
      preempt_elig_q <= preempt_elig_d;
    end
  end

  // STAGE 2: STRICT PRIORITY PICK
  cand_t express_cand_d;
  cand_t preempt_cand_d;

  // The highest class index wins because later iterations override earlier ones.
  always_comb begin
    express_cand_d = '0;
    preempt_cand_d = '0;
    for (int c = 0; c < Classes; c++) begin
      if (express_elig_q[c]) begin
        express_cand_d.valid  = 1'b1;
        express_cand_d.tclass = class_t'(c);
        express_cand_d.length = length_q[c];
      end
      if (preempt_elig_q[c]) begin
        preempt_cand_d.valid  = 1'b1;
        preempt_cand_d.tclass = class_t'(c);
        preempt_cand_d.length = length_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_cand_q <= '0;
      preempt_cand_q <= '0;
    end else begin
      express_cand_q <= express_cand_d;
      preempt_cand_q <= preempt_cand_d;
    end
  end

  assign express_cand_o = express_cand_q;
  assign preempt_cand_o = preempt_cand_q;

  // ASSERTIONS
  `TUL_ASSERT_NEVER(PreemptCandWhileInactive, preempt_cand_o.valid && !$past(preempt_active_i, 2),
                    clk_i, rst_ni)
  `TUL_ASSERT_NEVER(
      SameClassBothCands,
      express_cand_o.valid && preempt_cand_o.valid && express_cand_o.tclass == preempt_cand_o.tclass,
      clk_i, rst_ni)

  // HEAD DROP
  // One class at a time, the highest first. The class is masked in the cycle after its drop,
  // because head_i still shows the dropped frame until the buffer manager has registered it.
  drop_event_t head_drop_event_d;
  drop_event_t head_drop_event_q;

  always_comb begin
    head_drop_d = '0;
    head_drop_event_d = '0;
    for (int c = 0; c < Classes; c++) begin
      if (drop_want[c]) begin
        head_drop_d = '0;
        head_drop_d[c] = 1'b1;
        head_drop_event_d.valid = 1'b1;
        head_drop_event_d.tclass = class_t'(c);
        head_drop_event_d.reason = DropNoWindow;
      end
    end

    // Every class is held off in the sample after a drop, so that the chains returned to the
    // free pool never come faster than it can link them.
    if (head_drop_event_q.valid) begin
      head_drop_d = '0;
      head_drop_event_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_drop_q <= '0;
      head_drop_event_q <= '0;
    end else begin
      head_drop_q <= head_drop_d;
      head_drop_event_q <= head_drop_event_d;
    end
  end

  assign head_drop_o = head_drop_q;
  assign head_drop_event_o = head_drop_event_q;

  `TUL_ASSERT(DropOneHot, $onehot0(head_drop_o), clk_i, rst_ni)
  `TUL_ASSERT(DropEventMatches, head_drop_event_o.valid == (head_drop_o != '0), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(DropsAdjacent, head_drop_event_o.valid && $past(head_drop_event_o.valid), clk_i,
                    rst_ni)
  for (genvar c = 0; c < Classes; c++) begin : g_drop_check
    `TUL_ASSERT_NEVER(DropAndCand,
                      head_drop_o[c] && ((express_cand_o.valid && express_cand_o.tclass == class_t'(c)) ||
                                         (preempt_cand_o.valid && preempt_cand_o.tclass == class_t'(c))),
                      clk_i, rst_ni)
  end

endmodule
