// Fragment size, express progress and per-class order checks at the transmit port.
`include "tul_assert.svh"

module tul_tb_preempt_sva
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses,
    parameter bit CheckSize = 1'b1,
    parameter bit CheckProgress = 1'b1,
    parameter bit CheckOrder = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic preempt_enable_i,
    input logic [1:0] add_frag_size_i,
    input logic mac_verified_i,
    input link_rate_e link_rate_i,
    input logic express_eligible_i,  // express candidate, sample two cycles ago
    input logic tx_valid_i,
    input logic tx_ready_i,
    input logic [KeepWidth-1:0] tx_keep_i,
    input logic tx_last_i,
    input logic tx_express_i,
    input logic tx_start_i,
    input logic tx_final_i,
    input class_t frag_class_i,  // class of the fragment on the port
    input len_t frame_length_i,  // fabric bytes, on the first word of a frame
    input logic discard_valid_i,
    input class_t discard_class_i
);

  localparam int unsigned CountWidth = 13;
  localparam int unsigned BytesWidth = LenWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BytesWidth-1:0] bytes_t;

  function automatic bytes_t keep_bytes(logic [KeepWidth-1:0] keep);
    case (keep)
      4'b0001: return bytes_t'(1);
      4'b0011: return bytes_t'(2);
      4'b0111: return bytes_t'(3);
      default: return bytes_t'(4);
    endcase
  endfunction

  function automatic bytes_t min_fragment(logic [1:0] add_frag_size);
    return bytes_t'(MinFragDataBytes) + (bytes_t'(add_frag_size) << 6);
  endfunction

  // Whole cycles that a fragment of the given data bytes holds the wire, overhead included, as
  // ceil(10 x (bytes + 24) / units per cycle) with shifts in place of the divide
  function automatic count_t wire_cycles(bytes_t bytes, link_rate_e rate);
    logic [BytesWidth+2:0] wire_bytes;
    wire_bytes = (BytesWidth + 3)'(bytes) + (BytesWidth + 3)'(OverheadBytes);
    case (rate)
      Rate10G: return count_t'((wire_bytes + (BytesWidth + 3)'(3)) >> 2);
      Rate5G:  return count_t'((wire_bytes + 1'b1) >> 1);
      Rate2G5: return count_t'(wire_bytes);
      default: return count_t'(((wire_bytes << 2) + wire_bytes + 1'b1) >> 1);
    endcase
  endfunction

  // Express blocking bound W - 1 of the specification, in cycles
  function automatic count_t blocking_cycles(link_rate_e rate, logic [1:0] add_frag_size);
    return wire_cycles(bytes_t'(2 * MinFragDataBytes - 1) + (bytes_t'(add_frag_size) << 6), rate) -
        1'b1;
  endfunction

  // PORT TRANSFERS
  logic   transfer;
  logic   first_word;
  logic   fragment_end;
  logic   in_fragment_q;
  bytes_t bytes_q;
  bytes_t bytes_now;

  assign transfer     = tx_valid_i & tx_ready_i;
  assign first_word   = transfer & ~in_fragment_q;
  assign fragment_end = transfer & tx_last_i;
  assign bytes_now    = bytes_q + keep_bytes(tx_keep_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_fragment_q <= 1'b0;
      bytes_q       <= '0;
    end else if (transfer) begin
      in_fragment_q <= ~tx_last_i;
      bytes_q       <= tx_last_i ? '0 : bytes_now;
    end
  end

  // FRAGMENT ATTRIBUTES
  // Rate and addFragSize are taken at the first word and kept for the fragment.
  link_rate_e       rate_q;
  logic       [1:0] add_frag_size_q;
  len_t             frame_length_q;
  link_rate_e       rate;
  logic       [1:0] add_frag_size;
  len_t             frame_length;

  assign rate = link_rate_e'(first_word ? link_rate_i : rate_q);
  assign add_frag_size = first_word ? add_frag_size_i : add_frag_size_q;
  assign frame_length  = (first_word && tx_start_i && !tx_express_i) ? frame_length_i :
      frame_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q          <= Rate10G;
      add_frag_size_q <= '0;
      frame_length_q  <= '0;
    end else begin
      rate_q          <= rate;
      add_frag_size_q <= add_frag_size;
      frame_length_q  <= frame_length;
    end
  end

  // MINIMUM FRAGMENT SIZE
  logic preempt_end;
  logic cut_end;
  logic rest_end;
  logic cut_frame;

  assign preempt_end = fragment_end & ~tx_express_i;
  assign cut_end = preempt_end & ~tx_final_i;
  assign rest_end = preempt_end & tx_final_i & ~tx_start_i;
  assign cut_frame = cut_end & tx_start_i;

  if (CheckSize) begin : g_size
`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        if (cut_end) begin
          `TUL_PROVE(bytes_now >= min_fragment(add_frag_size))
        end
        if (rest_end) begin
          `TUL_PROVE(bytes_now >= bytes_t'(MinFragDataBytes))
        end
        if (cut_frame) begin
          `TUL_PROVE(bytes_t'(frame_length) >= bytes_t'(MinFragDataBytes) + min_fragment(
                         add_frag_size))
        end
      end
    end
`endif
    `TUL_ASSERT(FragmentMinimum, cut_end |-> bytes_now >= min_fragment(add_frag_size), clk_i,
                rst_ni)
    `TUL_ASSERT(FinalFragmentMinimum, rest_end |-> bytes_now >= bytes_t'(MinFragDataBytes), clk_i,
                rst_ni)
    `TUL_ASSERT(ShortFrameUncut,
                cut_frame |-> bytes_t'(frame_length) >= bytes_t'(MinFragDataBytes) + min_fragment(
                    add_frag_size
                ),
                clk_i, rst_ni)
  end

  // EXPRESS PROGRESS
  // A yield is armed in the first cycle after the first word of a preemptable fragment in which
  // an express frame is eligible while preemption is active. The fragment must then clear the
  // wire within the blocking bound of that cycle, and its last word can come no later than two
  // cycles before the wire is free.
  logic   active_q;
  logic   yield;
  logic   armed_q;
  count_t elapsed_q;  // cycles since the first word of the fragment
  count_t waited_q;  // cycles since the yield
  count_t allowed_q;  // wire cycles from the first word that the bound leaves
  count_t allowed;
  count_t waited;
  logic   armed;

  assign yield   = in_fragment_q & ~tx_express_i & express_eligible_i & active_q & ~armed_q;
  assign armed   = armed_q | yield;
  assign allowed = yield ? blocking_cycles(rate, add_frag_size) + elapsed_q : allowed_q;
  assign waited  = yield ? '0 : waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      armed_q   <= 1'b0;
      elapsed_q <= '0;
      waited_q  <= '0;
      allowed_q <= '0;
    end else begin
      active_q <= preempt_enable_i & mac_verified_i;
      if (first_word) begin
        elapsed_q <= count_t'(1);
      end else if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      armed_q   <= armed & ~fragment_end;
      allowed_q <= allowed;
      waited_q  <= (waited != '1) ? waited + 1'b1 : waited;
    end
  end

  logic slow_end;
  logic late_word;

  assign slow_end = armed & fragment_end & (wire_cycles(bytes_now, rate) > allowed);
  assign late_word = armed & ~fragment_end & (waited + count_t'(2) > blocking_cycles(
      rate, add_frag_size
  ));

  if (CheckProgress) begin : g_progress
`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        `TUL_PROVE(!slow_end)
        `TUL_PROVE(!late_word)
      end
    end
`endif
    `TUL_ASSERT_NEVER(ExpressProgress, slow_end, clk_i, rst_ni)
    `TUL_ASSERT_NEVER(ExpressProgressLastWord, late_word, clk_i, rst_ni)
  end

  // PER-CLASS ORDER
  // A frame is open from its first word to its final word or the discard of its remainder.
  logic [Classes-1:0] open_q;
  logic               overtake;
  logic               orphan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (first_word && tx_start_i && frag_class_i == class_t'(c)) begin
          open_q[c] <= 1'b1;
        end
        if (fragment_end && tx_final_i && frag_class_i == class_t'(c)) begin
          open_q[c] <= 1'b0;
        end
        if (discard_valid_i && discard_class_i == class_t'(c)) begin
          open_q[c] <= 1'b0;
        end
      end
    end
  end

  // The discard event follows the cycle in which the discard takes effect, so a frame of the
  // class may start in the cycle of the event.
  assign overtake = first_word & tx_start_i & open_q[frag_class_i] &
      ~(discard_valid_i & discard_class_i == frag_class_i);
  assign orphan = first_word & ~tx_start_i & ~open_q[frag_class_i];

  if (CheckOrder) begin : g_order
`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        `TUL_PROVE(!overtake)
        `TUL_PROVE(!orphan)
      end
    end
`endif
    `TUL_ASSERT_NEVER(ClassOvertake, overtake, clk_i, rst_ni)
    `TUL_ASSERT_NEVER(ContinuationOrphan, orphan, clk_i, rst_ni)
  end

endmodule

// The express candidate is taken as the controller accepts it, because a candidate whose class is
// still changing status is refused and is not an express frame for the transmit path.
`ifdef TUL_SVA
bind tul_preempt_ctrl tul_tb_preempt_sva #(
    .Classes(Classes)
) u_preempt_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .preempt_enable_i  (global_cfg_i.preempt_enable),
    .add_frag_size_i   (global_cfg_i.add_frag_size),
    .mac_verified_i    (mac_verified_i),
    .link_rate_i       (link_rate_i),
    .express_eligible_i(express_ok),
    .tx_valid_i        (tx_valid_o),
    .tx_ready_i        (tx_ready_i),
    .tx_keep_i         (tx_keep_o),
    .tx_last_i         (tx_last_o),
    .tx_express_i      (tx_express_o),
    .tx_start_i        (tx_start_o),
    .tx_final_i        (tx_final_o),
    .frag_class_i      (frag_class),
    .frame_length_i    (len_t'(u_output.wire_bytes_q - (LenWidth + 1)'(OverheadBytes))),
    .discard_valid_i   (tx_discard_o.valid),
    .discard_class_i   (tx_discard_o.tclass)
);
`endif
