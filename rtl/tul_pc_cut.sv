// Earliest legal cut of the preemptable fragment on the wire.
`include "tul_assert.svh"

module tul_pc_cut
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] add_frag_size_i,
    input logic begin_i,  // first word of a preemptable fragment popped
    input wire_t planned_units_i,  // wire units of the fragment as planned, gap included
    input len_t rest_bytes_i,  // bytes of the frame still to send, this fragment included
    input logic pop_i,  // next word of the fragment popped this cycle
    input logic pop_steady_i,  // the same once the fragment has started
    input logic enable_i,
    input logic request_i,
    output logic cut_o,
    output len_t cut_words_o,
    output len_t cut_rest_o,  // bytes of the frame left after the cut
    output wire_t freed_o  // wire units a cut decided now gives back
);

  localparam int unsigned UnitsWidth = WireWidth + 1;
  localparam int unsigned RestWidth = LenWidth + 1;
  localparam int unsigned WordUnits = WordBytes * WireUnitsPerByte;

  typedef logic signed [UnitsWidth-1:0] units_t;
  typedef logic signed [RestWidth-1:0] rest_t;

  // Words of the shortest non-final fragment for addFragSize
  function automatic len_t min_words(logic [1:0] add_frag_size);
    return len_t'(MinFragDataBytes / WordBytes) + (len_t'(add_frag_size) << 4);
  endfunction

  // A cut after a given number of words: its word count, the wire units it gives back and the
  // bytes it leaves in the frame
  typedef struct packed {
    len_t   words;
    units_t freed;
    rest_t  rest;
  } point_t;

  function automatic point_t grow(point_t point);
    point_t next;
    next.words = point.words + 1'b1;
    next.freed = point.freed - units_t'(WordUnits);
    next.rest  = point.rest - rest_t'(WordBytes);
    return next;
  endfunction

  function automatic logic legal(units_t freed, rest_t rest);
    return freed > 0 && rest >= rest_t'(MinFragDataBytes);
  endfunction

  // CUT POINTS
  // Point A applies when no word is popped in the decision cycle, point B when one is, so that
  // the word that ends the fragment is never one already taken from the channel.
  point_t a_q;
  point_t b_q;
  point_t first;
  point_t chosen;
  len_t   popped_q;
  len_t   minimum_q;
  logic   grow_q;
  logic   done_q;
  len_t   minimum;
  units_t minimum_units;

  assign minimum = min_words(add_frag_size_i);
  assign minimum_units = units_t'(minimum) * units_t'(WordUnits) +
      units_t'(OverheadBytes * WireUnitsPerByte);

  always_comb begin
    first.words = minimum;
    first.freed = units_t'(planned_units_i) - minimum_units;
    first.rest  = rest_t'(rest_bytes_i) - rest_t'({minimum, 2'b00});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q       <= '0;
      b_q       <= '0;
      popped_q  <= '0;
      minimum_q <= '0;
      grow_q    <= 1'b0;
      done_q    <= 1'b0;
    end else if (begin_i) begin
      a_q       <= first;
      b_q       <= first;
      popped_q  <= len_t'(1);
      minimum_q <= minimum;
      grow_q    <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      if (pop_i) begin
        a_q      <= b_q;
        b_q      <= grow_q ? grow(b_q) : b_q;
        popped_q <= popped_q + 1'b1;
        grow_q   <= popped_q + len_t'(3) >= minimum_q;
      end
      if (cut_o) begin
        done_q <= 1'b1;
      end
    end
  end

  // DECISION
  // Only a started fragment can be cut, so the choice never waits for the start decision.
  assign chosen = pop_steady_i ? b_q : a_q;
  assign cut_o = enable_i & request_i & ~done_q & legal(chosen.freed, chosen.rest);
  assign cut_words_o = chosen.words;
  assign cut_rest_o = len_t'(chosen.rest);
  assign freed_o = wire_t'(chosen.freed);

  // ASSERTIONS
  `TUL_ASSERT_NEVER(CutBelowMinimum, cut_o && chosen.words < minimum_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CutBehindPops, cut_o && chosen.words <= popped_q + len_t'(pop_i), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CutLeavesShortRest, cut_o && chosen.rest < rest_t'(MinFragDataBytes), clk_i,
                    rst_ni)

endmodule
