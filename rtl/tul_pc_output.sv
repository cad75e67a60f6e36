// Transmit port stage: slot timing, fragment ends, sideband and transmit events.
`include "tul_assert.svh"

module tul_pc_output
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FRAGMENT ABOUT TO START
    input logic             pop_first_i,
    input chan_e            first_chan_i,
    input class_t           first_class_i,
    input len_t             first_data_bytes_i,
    input link_rate_e       first_rate_i,
    input logic             first_express_i,
    input logic             first_start_i,       // first fragment of its frame
    input logic             first_resume_i,      // continues a frame already started
    input len_t             first_end_words_i,   // words before a planned cut, 0 for none
    input logic       [1:0] first_frame_cnt_i,
    input logic       [1:0] first_frag_cnt_i,

    // START DECISION
    input logic hazard_i,
    input logic start_i,
    input logic cancel_i,

    // CUT OF THE FRAGMENT ON THE WIRE
    input logic cut_i,
    input len_t cut_words_i,

    // READ CHANNELS
    input  chan_word_t       chan_word_i      [2],
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [1:0] chan_word_valid_i,     // assertions only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [1:0] chan_word_ready_o,
    output logic       [1:0] chan_done_o,
    input  logic             drop_held_i,           // the preempted frame was discarded
    output logic             held_valid_o,          // first word of a cancelled resume is kept

    // FRAGMENT IN PROGRESS
    output logic   pop_now_o,
    output logic   pop_steady_o,     // pop of a started fragment, free of the start decision
    output len_t   popped_o,
    output logic   frag_busy_o,
    output logic   frag_preempt_o,   // the fragment is on the preemptable channel
    output class_t frag_class_o,
    output logic   frag_express_o,
    output logic   frag_started_o,
    output logic   frag_done_o,      // pulse after the last word of a fragment
    output logic   frag_frame_end_o, // with frag_done_o: that word ended the frame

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
  logic                    end_q;  // word_q ends its fragment
  logic                    first_q;  // word_q is the first word, waiting for the start decision
  logic                    active_q;  // started and its last word not yet sent
  logic                    more_q;  // words left to pop
  chan_e                   chan_q;
  class_t                  class_q;
  link_rate_e              rate_q;
  logic       [       3:0] slot_q;
  logic       [       3:0] phase_q;
  logic                    resume_q;
  len_t                    popped_q;  // words of the fragment popped so far
  len_t                    end_words_q;  // words of the fragment when it is cut, 0 for none
  logic       [LenWidth:0] wire_bytes_q;

  chan_word_t              express_word;
  chan_word_t              preempt_word;
  chan_word_t              first_word;
  chan_word_t              next_word;
  logic       [       3:0] phase;
  logic                    slot_next;
  logic                    pop_next;
  logic                    sent;
  logic                    first_end;
  logic                    next_end;

  // HELD FIRST WORD
  // A cancelled resume has already taken its first word from the channel, and the channel keeps
  // only what was not popped, so the word waits here for the next attempt.
  chan_word_t              held_word_q;
  logic                    held_valid_q;
  logic                    use_held;

  assign use_held     = first_resume_i & held_valid_q;
  assign express_word = chan_word_i[ChanExpress];
  assign preempt_word = chan_word_i[ChanPreemptable];

  always_comb begin
    first_word = express_word;
    if (use_held) begin
      first_word = held_word_q;
    end else if (first_chan_i == ChanPreemptable) begin
      first_word = preempt_word;
    end
  end

  assign next_word = (chan_q == ChanPreemptable) ? preempt_word : express_word;

  // SLOT TIMING
  // The second word is popped in the start cycle only once the start is certain, so a cancelled
  // resume leaves every later word in its channel.
  assign phase     = first_q ? '0 : phase_q;
  assign slot_next = (phase == slot_q - 4'd1);
  assign pop_next  = (first_q ? start_i : active_q) & more_q & slot_next;
  assign sent      = first_q ? start_i : tx_valid_q;

  assign first_end = first_word.last;
  assign next_end  = next_word.last | (popped_q + 1'b1 == end_words_q);

  always_comb begin
    chan_word_ready_o = '0;
    if (pop_first_i && !use_held) begin
      chan_word_ready_o[first_chan_i] = 1'b1;
    end else if (pop_next) begin
      chan_word_ready_o[chan_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q   <= 1'b0;
      word_q       <= '0;
      end_q        <= 1'b0;
      first_q      <= 1'b0;
      active_q     <= 1'b0;
      more_q       <= 1'b0;
      chan_q       <= ChanExpress;
      class_q      <= '0;
      rate_q       <= Rate10G;
      slot_q       <= 4'd1;
      phase_q      <= '0;
      resume_q     <= 1'b0;
      popped_q     <= '0;
      end_words_q  <= '0;
      wire_bytes_q <= '0;
    end else begin
      phase_q <= slot_next ? '0 : phase + 4'd1;

      if (pop_first_i) begin
        tx_valid_q   <= 1'b1;
        word_q       <= first_word;
        end_q        <= first_end;
        first_q      <= 1'b1;
        more_q       <= ~first_end;
        chan_q       <= first_chan_i;
        class_q      <= first_class_i;
        rate_q       <= first_rate_i;
        slot_q       <= slot_cycles(first_rate_i);
        resume_q     <= first_resume_i;
        popped_q     <= len_t'(1);
        end_words_q  <= first_end_words_i;
        wire_bytes_q <= (LenWidth + 1)'(first_data_bytes_i) + (LenWidth + 1)'(OverheadBytes);
      end else begin
        first_q    <= 1'b0;
        tx_valid_q <= pop_next;
        if (pop_next) begin
          word_q   <= next_word;
          end_q    <= next_end;
          more_q   <= ~next_end;
          popped_q <= popped_q + 1'b1;
        end
        if (cancel_i) begin
          more_q <= 1'b0;
        end
        if (cut_i) begin
          end_words_q <= cut_words_i;
        end
      end

      if (first_q) begin
        active_q <= start_i & ~end_q;
      end else if (sent && end_q) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_word_q  <= '0;
      held_valid_q <= 1'b0;
    end else if (first_q && cancel_i && resume_q) begin
      held_word_q  <= word_q;
      held_valid_q <= 1'b1;
    end else if ((pop_first_i && use_held) || drop_held_i) begin
      held_valid_q <= 1'b0;
    end
  end

  assign held_valid_o = held_valid_q;

  assign tx_valid_o = tx_valid_q & ~(first_q & hazard_i);
  assign tx_data_o = word_q.data;
  assign tx_keep_o = word_q.keep;
  assign tx_last_o = end_q;

  assign pop_now_o = pop_next;
  assign pop_steady_o = active_q & more_q & slot_next;
  assign popped_o = popped_q;
  assign frag_busy_o = first_q | active_q;
  assign frag_preempt_o = chan_q == ChanPreemptable;
  assign frag_class_o = class_q;
  assign frag_started_o = active_q;

  // SIDEBAND
  // Final is known only on the last word of a preemptable fragment, because a cut can still be
  // decided after the first word has left.
  logic       express_q;
  logic       start_q;
  logic [1:0] frame_cnt_out_q;
  logic [1:0] frag_cnt_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_q       <= 1'b1;
      start_q         <= 1'b1;
      frame_cnt_out_q <= '0;
      frag_cnt_out_q  <= '0;
    end else if (pop_first_i) begin
      express_q       <= first_express_i;
      start_q         <= first_express_i | first_start_i;
      frame_cnt_out_q <= first_express_i ? 2'd0 : first_frame_cnt_i;
      frag_cnt_out_q  <= (first_express_i | first_start_i) ? 2'd0 : first_frag_cnt_i;
    end
  end

  assign tx_express_o   = express_q;
  assign tx_start_o     = start_q;
  assign tx_final_o     = express_q | word_q.last;
  assign tx_frame_cnt_o = frame_cnt_out_q;
  assign tx_frag_cnt_o  = frag_cnt_out_q;
  assign frag_express_o = express_q;

  // EVENTS
  logic [1:0] chan_done_q;
  frag_start_t frag_start_q;
  class_event_t tx_frame_q;
  logic frag_done_q;
  logic frag_frame_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_done_q      <= '0;
      frag_start_q     <= '0;
      tx_frame_q       <= '0;
      frag_done_q      <= 1'b0;
      frag_frame_end_q <= 1'b0;
    end else begin
      chan_done_q             <= '0;
      chan_done_q[chan_q]     <= sent & word_q.last;
      frag_start_q.valid      <= first_q & start_i;
      frag_start_q.tclass     <= class_q;
      frag_start_q.wire_bytes <= wire_bytes_q;
      frag_start_q.rate       <= rate_q;
      frag_start_q.first      <= start_q;
      tx_frame_q.valid        <= sent & word_q.last;
      tx_frame_q.tclass       <= class_q;
      frag_done_q             <= sent & end_q;
      frag_frame_end_q        <= word_q.last;
    end
  end

  assign chan_done_o      = chan_done_q;
  assign frag_start_o     = frag_start_q;
  assign tx_frame_o       = tx_frame_q;
  assign frag_done_o      = frag_done_q;
  assign frag_frame_end_o = frag_frame_end_q;

  // ASSERTIONS
  `TUL_ASSERT(TxReadyInFragment, (tx_valid_o && !first_q) |-> tx_ready_i, clk_i, rst_ni)
  `TUL_ASSERT(SidebandStable, active_q |-> $stable({tx_express_o, tx_start_o, tx_frame_cnt_o,
                                                    tx_frag_cnt_o}), clk_i, rst_ni)
  `TUL_ASSERT(ExpressFinal, tx_valid_o && tx_express_o |-> tx_final_o, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(FirstPopInFragment, pop_first_i && (first_q || active_q), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PopEmptyChannel, |(chan_word_ready_o & ~chan_word_valid_i), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(DecisionWithoutFirst, (start_i || cancel_i) && !first_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CutPastPops, cut_i && cut_words_i <= popped_q + len_t'(pop_next), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CutExpress, cut_i && (express_q || !active_q), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(HeldOnExpress,
                    held_valid_q && pop_first_i && first_chan_i == ChanExpress && first_resume_i,
                    clk_i, rst_ni)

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
