// Transmit port stage: slot timing, sideband and transmit events.
`include "tul_assert.svh"

module tul_pc_output
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FRAGMENT ABOUT TO START
    input logic       pop_first_i,
    input chan_e      first_chan_i,
    input class_t     first_class_i,
    input len_t       first_data_bytes_i,
    input link_rate_e first_rate_i,
    input logic       first_express_i,
    input logic       first_start_i,       // first fragment of its frame
    input logic       first_final_i,       // final fragment of its frame

    // START DECISION
    input logic hazard_i,
    input logic start_i,
    input logic cancel_i,

    // READ CHANNELS
    input  chan_word_t       chan_word_i      [2],
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [1:0] chan_word_valid_i,     // assertions only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [1:0] chan_word_ready_o,
    output logic       [1:0] chan_done_o,

    // PORT
    output logic                 tx_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 tx_ready_i,      // assertions only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DataWidth-1:0] tx_data_o,
    output logic [KeepWidth-1:0] tx_keep_o,
    output logic                 tx_last_o,
    output logic                 tx_express_o,
    output logic                 tx_start_o,
    output logic [          1:0] tx_frame_cnt_o,
    output logic [          1:0] tx_frag_cnt_o,
    output logic                 tx_final_o,

    // EVENTS
    output frag_start_t  frag_start_o,
    output class_event_t tx_frame_o
);

  // FRAGMENT STATE
  logic                    tx_valid_q;
  chan_word_t              word_q;
  logic                    first_q;  // word_q is the first word, waiting for the start decision
  logic                    active_q;  // started and its last word not yet sent
  logic                    more_q;  // words left to pop
  chan_e                   chan_q;
  class_t                  class_q;
  link_rate_e              rate_q;
  logic       [       3:0] slot_q;
  logic       [       3:0] phase_q;
  logic                    final_q;
  logic       [LenWidth:0] wire_bytes_q;

  chan_word_t              express_word;
  chan_word_t              preempt_word;
  chan_word_t              first_word;
  chan_word_t              next_word;
  logic       [       3:0] phase;
  logic                    slot_next;
  logic                    pop_next;
  logic                    sent;

  assign express_word = chan_word_i[ChanExpress];
  assign preempt_word = chan_word_i[ChanPreemptable];
  assign first_word   = (first_chan_i == ChanPreemptable) ? preempt_word : express_word;
  assign next_word    = (chan_q == ChanPreemptable) ? preempt_word : express_word;

  // SLOT TIMING
  // The word after the first is popped in the start cycle before the start is known. A cancel
  // discards the whole reserved frame from the channel, so the extra pop is harmless.
  assign phase        = first_q ? '0 : phase_q;
  assign slot_next    = (phase == slot_q - 4'd1);
  assign pop_next     = (first_q | active_q) & more_q & slot_next;
  assign sent         = first_q ? start_i : tx_valid_q;

  always_comb begin
    chan_word_ready_o = '0;
    if (pop_first_i) begin
      chan_word_ready_o[first_chan_i] = 1'b1;
    end else if (pop_next) begin
      chan_word_ready_o[chan_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q   <= 1'b0;
      word_q       <= '0;
      first_q      <= 1'b0;
      active_q     <= 1'b0;
      more_q       <= 1'b0;
      chan_q       <= ChanExpress;
      class_q      <= '0;
      rate_q       <= Rate10G;
      slot_q       <= 4'd1;
      phase_q      <= '0;
      final_q      <= 1'b0;
      wire_bytes_q <= '0;
    end else begin
      phase_q <= slot_next ? '0 : phase + 4'd1;

      if (pop_first_i) begin
        tx_valid_q   <= 1'b1;
        word_q       <= first_word;
        first_q      <= 1'b1;
        more_q       <= ~first_word.last;
        chan_q       <= first_chan_i;
        class_q      <= first_class_i;
        rate_q       <= first_rate_i;
        slot_q       <= slot_cycles(first_rate_i);
        final_q      <= first_final_i;
        wire_bytes_q <= (LenWidth + 1)'(first_data_bytes_i) + (LenWidth + 1)'(OverheadBytes);
      end else begin
        first_q    <= 1'b0;
        tx_valid_q <= pop_next & ~cancel_i;
        if (pop_next) begin
          word_q <= next_word;
          more_q <= ~next_word.last;
        end
        if (cancel_i) begin
          more_q <= 1'b0;
        end
      end

      if (first_q) begin
        active_q <= start_i & ~word_q.last;
      end else if (sent && word_q.last) begin
        active_q <= 1'b0;
      end
    end
  end

  assign tx_valid_o = tx_valid_q & ~(first_q & hazard_i);
  assign tx_data_o  = word_q.data;
  assign tx_keep_o  = word_q.keep;
  assign tx_last_o  = word_q.last;

  // SIDEBAND
  // Frame and fragment counts advance when a preemptable fragment starts.
  logic       express_q;
  logic       start_q;
  logic       final_flag_q;
  logic [1:0] frame_cnt_out_q;
  logic [1:0] frag_cnt_out_q;
  logic [1:0] frame_cnt_q;
  logic [1:0] frag_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_q       <= 1'b1;
      start_q         <= 1'b1;
      final_flag_q    <= 1'b1;
      frame_cnt_out_q <= '0;
      frag_cnt_out_q  <= '0;
      frame_cnt_q     <= '0;
      frag_cnt_q      <= '0;
    end else begin
      if (pop_first_i) begin
        express_q       <= first_express_i;
        start_q         <= first_express_i | first_start_i;
        final_flag_q    <= first_express_i | first_final_i;
        frame_cnt_out_q <= first_express_i ? 2'd0 : frame_cnt_q;
        frag_cnt_out_q  <= (first_express_i | first_start_i) ? 2'd0 : frag_cnt_q;
      end

      if (first_q && start_i && !express_q) begin
        frag_cnt_q <= start_q ? 2'd0 : frag_cnt_q + 2'd1;
        if (final_flag_q) begin
          frame_cnt_q <= frame_cnt_q + 2'd1;
        end
      end
    end
  end

  assign tx_express_o   = express_q;
  assign tx_start_o     = start_q;
  assign tx_final_o     = final_flag_q;
  assign tx_frame_cnt_o = frame_cnt_out_q;
  assign tx_frag_cnt_o  = frag_cnt_out_q;

  // EVENTS
  logic [1:0] chan_done_q;
  frag_start_t frag_start_q;
  class_event_t tx_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_done_q  <= '0;
      frag_start_q <= '0;
      tx_frame_q   <= '0;
    end else begin
      chan_done_q             <= '0;
      chan_done_q[chan_q]     <= sent & word_q.last & final_q;
      frag_start_q.valid      <= first_q & start_i;
      frag_start_q.tclass     <= class_q;
      frag_start_q.wire_bytes <= wire_bytes_q;
      frag_start_q.rate       <= rate_q;
      tx_frame_q.valid        <= sent & word_q.last & final_q;
      tx_frame_q.tclass       <= class_q;
    end
  end

  assign chan_done_o  = chan_done_q;
  assign frag_start_o = frag_start_q;
  assign tx_frame_o   = tx_frame_q;

  // ASSERTIONS
  `TUL_ASSERT(TxReadyInFragment, (tx_valid_o && !first_q) |-> tx_ready_i, clk_i, rst_ni)
  `TUL_ASSERT(SidebandStable, active_q |-> $stable({tx_express_o, tx_start_o, tx_frame_cnt_o,
                                                    tx_frag_cnt_o, tx_final_o}), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(FirstPopInFragment, pop_first_i && (first_q || active_q), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PopEmptyChannel, |(chan_word_ready_o & ~chan_word_valid_i), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(DecisionWithoutFirst, (start_i || cancel_i) && !first_q, clk_i, rst_ni)

`ifdef TUL_SVA
  // Cycles since the last word sent, to check that words leave only in slot cycles
  logic [3:0] since_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_sent_q <= '0;
    end else if (sent) begin
      since_sent_q <= 4'd1;
    end else if (since_sent_q != '1) begin
      since_sent_q <= since_sent_q + 4'd1;
    end
  end

  `TUL_ASSERT(ValidInSlotOnly,
              (tx_valid_o && !first_q) |-> (active_q && since_sent_q == slot_cycles(rate_q)),
              clk_i, rst_ni)
`endif

endmodule
