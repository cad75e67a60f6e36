// Preemption controller and transmit path of the egress port.
`include "tul_assert.svh"

module tul_preempt_ctrl
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cand_t                         express_cand_i,
    input  cand_t                         preempt_cand_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                   global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  class_cfg_t                    class_cfg_i      [Classes],
    input  link_rate_e                    link_rate_i,
    input  logic                          mac_verified_i,
    input  gate_info_t                    gate_info_i      [Classes],
    input  logic                          hold_i,
    input  logic                          step_i,
    output chan_reserve_t                 chan_reserve_o   [      2],
    output logic          [          1:0] chan_cancel_o,
    output logic          [          1:0] chan_start_o,
    output logic          [          1:0] chan_done_o,
    output logic          [          1:0] chan_discard_o,
    input  chan_word_t                    chan_word_i      [      2],
    input  logic          [          1:0] chan_word_valid_i,
    output logic          [          1:0] chan_word_ready_o,
    output logic                          tx_valid_o,
    input  logic                          tx_ready_i,
    output logic          [DataWidth-1:0] tx_data_o,
    output logic          [KeepWidth-1:0] tx_keep_o,
    output logic                          tx_last_o,
    output logic                          tx_express_o,
    output logic                          tx_start_o,
    output logic          [          1:0] tx_frame_cnt_o,
    output logic          [          1:0] tx_frag_cnt_o,
    output logic                          tx_final_o,
    output logic          [  Classes-1:0] class_busy_o,
    output logic                          remainder_valid_o,
    output class_t                        remainder_class_o,
    output logic                          preempt_active_o,
    output frag_start_t                   frag_start_o,
    output frag_start_t                   frag_cut_o,
    output class_event_t                  tx_frame_o,
    output drop_event_t                   tx_discard_o,
    output logic          [WireWidth-1:0] hold_advance_o,
    output logic          [WireWidth-1:0] release_advance_o
);

  localparam int unsigned SelectStages = 2;
  localparam int unsigned LeadCycles = TxLeadCycles - SelectStages;

  // Busy covers the start or cancel pulse and two cycles after it, until head_o has moved on.
  localparam logic [1:0] BusyTail = 2'd3;

  // HOLD AND RELEASE ADVANCE
  // The worst case is the longest frame that cannot be cut, 119 + 64 x addFragSize bytes, started
  // one cycle before the hold takes effect. The table is built at elaboration.
  localparam int unsigned TableEntries = 16;

  function automatic logic [WireWidth-1:0] hold_ns(link_rate_e rate, logic [1:0] add_frag_size);
    int unsigned total_units;
    int unsigned per_cycle;
    int unsigned cycles;
    per_cycle = 32'(wire_units_per_cycle(rate));
    total_units = (2 * MinFragDataBytes - 1 + FragStepBytes * 32'(add_frag_size) + OverheadBytes) *
        WireUnitsPerByte;
    cycles = (total_units + per_cycle - 1) / per_cycle - 1;
    return WireWidth'((cycles * ClockPeriodPs + 999) / 1000);
  endfunction

  function automatic logic [TableEntries*WireWidth-1:0] hold_table();
    logic [TableEntries*WireWidth-1:0] table_bits;
    for (int rate = 0; rate < 4; rate++) begin
      for (int size = 0; size < 4; size++) begin
        table_bits[(rate*4+size)*WireWidth+:WireWidth] = hold_ns(link_rate_e'(rate), 2'(size));
      end
    end
    return table_bits;
  endfunction

  localparam logic [TableEntries*WireWidth-1:0] HoldTable = hold_table();

  logic [WireWidth-1:0] hold_advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_advance_q <= '0;
    end else begin
      hold_advance_q <= HoldTable[{link_rate_i, global_cfg_i.add_frag_size}*WireWidth+:WireWidth];
    end
  end

  // Selection sees the hold at the transmit instant, so a preemptable frame may start at the
  // instant the hold is released.
  assign hold_advance_o    = hold_advance_q;
  assign release_advance_o = '0;

  // PREEMPTION STATUS
  // Candidates are checked against the activity and link rate of their own selection sample.
  logic       active_q;
  logic       active_d1_q;
  logic       sample_active_q;
  link_rate_e rate_d1_q;
  link_rate_e sample_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      active_d1_q     <= 1'b0;
      sample_active_q <= 1'b0;
      rate_d1_q       <= Rate10G;
      sample_rate_q   <= Rate10G;
    end else begin
      active_q        <= global_cfg_i.preempt_enable & mac_verified_i;
      active_d1_q     <= active_q;
      sample_active_q <= active_d1_q;
      rate_d1_q       <= link_rate_i;
      sample_rate_q   <= rate_d1_q;
    end
  end

  assign preempt_active_o = active_q;

  // CHANNEL RESERVATIONS
  cand_t                    chan_cand                                              [2];
  logic       [        1:0] reserve;
  logic       [        1:0] reserved;
  logic       [        1:0] resuming;
  logic       [        1:0] pop_first;
  logic       [        1:0] hazard;
  logic       [        1:0] start;
  logic       [        1:0] cancel;
  logic       [        1:0] word_valid;
  class_t                   reserved_class                                         [2];
  len_t                     reserved_length                                        [2];
  link_rate_e               reserved_rate                                          [2];
  wire_t                    reserved_units                                         [2];
  logic                     lead_free;

  logic       [Classes-1:0] status_q;  // preemptable as seen by this controller
  logic                     express_ok;
  logic                     express_refused;  // class has a preemptable frame open
  logic                     preempt_ok;
  logic                     reserve_resume;
  logic                     cut;
  logic                     remainder;
  class_t                   remainder_class;
  len_t                     left_bytes;
  logic                     resume_valid;
  len_t                     resume_bytes;
  logic                     resume_final;
  logic                     held_valid;
  logic                     remainder_d1_q;
  logic                     remainder_d2_q;

  // A candidate whose class has changed status since the selection sample is refused until the
  // class is idle and this controller has taken up the new status.
  assign express_ok = express_cand_i.valid & ~(sample_active_q & status_q[express_cand_i.tclass]);
  assign preempt_ok = preempt_cand_i.valid & sample_active_q & status_q[preempt_cand_i.tclass] &
      ~remainder & ~remainder_d1_q & ~remainder_d2_q & ~cut;

  assign reserve[ChanExpress] = express_ok & ~express_refused & ~reserved[ChanExpress] & lead_free;
  assign reserve_resume = ~reserve[ChanExpress] & resume_valid & ~reserved[ChanPreemptable] &
      lead_free;
  assign reserve[ChanPreemptable] = reserve_resume | (~reserve[ChanExpress] & ~resume_valid &
      preempt_ok & ~reserved[ChanPreemptable] & lead_free);

  cand_t resume_cand;

  always_comb begin
    resume_cand = preempt_cand_i;
    if (resume_valid) begin
      resume_cand.valid  = 1'b1;
      resume_cand.tclass = remainder_class;
      resume_cand.length = resume_bytes;
    end
  end

  assign chan_cand[ChanExpress]     = express_cand_i;
  assign chan_cand[ChanPreemptable] = resume_cand;

  logic [1:0] resume_request;

  assign resume_request              = {reserve_resume, 1'b0};

  assign word_valid[ChanExpress]     = chan_word_valid_i[ChanExpress];
  assign word_valid[ChanPreemptable] = chan_word_valid_i[ChanPreemptable] | held_valid;

  for (genvar ch = 0; ch < 2; ch++) begin : g_chan
    tul_pc_chan #(
        .LeadCycles(LeadCycles)
    ) u_chan (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .reserve_i     (reserve[ch]),
        .resume_i      (resume_request[ch]),
        .cand_i        (chan_cand[ch]),
        .link_rate_i   (link_rate_i),
        .sample_rate_i (sample_rate_q),
        .step_i        (step_i),
        .tx_ready_i    (tx_ready_i),
        .word_valid_i  (word_valid[ch]),
        .reserved_o    (reserved[ch]),
        .resume_o      (resuming[ch]),
        .class_o       (reserved_class[ch]),
        .length_o      (reserved_length[ch]),
        .rate_o        (reserved_rate[ch]),
        .wire_units_o  (reserved_units[ch]),
        .pop_first_o   (pop_first[ch]),
        .hazard_o      (hazard[ch]),
        .start_o       (start[ch]),
        .cancel_o      (cancel[ch]),
        .chan_reserve_o(chan_reserve_o[ch]),
        .chan_start_o  (chan_start_o[ch]),
        .chan_cancel_o (chan_cancel_o[ch])
    );
  end

  // Only one channel is booked on the wire at a time, so a plain select is enough.
  chan_e first_chan;
  chan_e start_chan;
  logic  first_resume;
  logic  first_express;
  len_t  planned_end_words_q;

  assign first_chan = chan_e'(pop_first[ChanPreemptable]);
  assign start_chan = chan_e'(start[ChanPreemptable]);
  assign first_resume = pop_first[ChanPreemptable] & resuming[ChanPreemptable];

  // A new preemptable frame whose first word is taken while preemption is inactive goes express.
  assign first_express = ~pop_first[ChanPreemptable] | (~first_resume & ~active_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      planned_end_words_q <= '0;
    end else if (reserve_resume) begin
      planned_end_words_q <= resume_final ? '0 : resume_bytes >> 2;
    end
  end

  // WIRE
  wire_t freed;

  tul_pc_wire #(
      .LeadCycles(LeadCycles)
  ) u_wire (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .book_i     (|reserve),
      .unbook_i   (|(start | cancel)),
      .start_i    (|start),
      .units_i    (reserved_units[start_chan]),
      .rate_i     (reserved_rate[start_chan]),
      .cut_i      (cut),
      .freed_i    (freed),
      .lead_free_o(lead_free)
  );

  // OUTPUT STAGE
  logic pop_now;
  logic pop_steady;
  len_t popped;
  logic frag_busy;
  logic frag_preempt;
  class_t frag_class;
  logic frag_express;
  logic frag_started;
  logic frag_done;
  logic frag_frame_end;
  len_t cut_words;
  len_t cut_rest;
  logic discard;
  logic [1:0] frame_cnt;
  logic [1:0] frag_cnt;

  tul_pc_output u_output (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pop_first_i       (|pop_first),
      .first_chan_i      (first_chan),
      .first_class_i     (reserved_class[first_chan]),
      .first_data_bytes_i(reserved_length[first_chan]),
      .first_rate_i      (reserved_rate[first_chan]),
      .first_express_i   (first_express),
      .first_start_i     (~first_resume),
      .first_resume_i    (first_resume),
      .first_end_words_i (first_resume ? planned_end_words_q : '0),
      .first_frame_cnt_i (frame_cnt),
      .first_frag_cnt_i  (frag_cnt),
      .hazard_i          (|hazard),
      .start_i           (|start),
      .cancel_i          (|cancel),
      .cut_i             (cut),
      .cut_words_i       (cut_words),
      .chan_word_i       (chan_word_i),
      .chan_word_valid_i (chan_word_valid_i),
      .chan_word_ready_o (chan_word_ready_o),
      .chan_done_o       (chan_done_o),
      .drop_held_i       (discard),
      .held_valid_o      (held_valid),
      .pop_now_o         (pop_now),
      .pop_steady_o      (pop_steady),
      .popped_o          (popped),
      .frag_busy_o       (frag_busy),
      .frag_preempt_o    (frag_preempt),
      .frag_class_o      (frag_class),
      .frag_express_o    (frag_express),
      .frag_started_o    (frag_started),
      .frag_done_o       (frag_done),
      .frag_frame_end_o  (frag_frame_end),
      .tx_valid_o        (tx_valid_o),
      .tx_ready_i        (tx_ready_i),
      .tx_data_o         (tx_data_o),
      .tx_keep_o         (tx_keep_o),
      .tx_last_o         (tx_last_o),
      .tx_express_o      (tx_express_o),
      .tx_start_o        (tx_start_o),
      .tx_frame_cnt_o    (tx_frame_cnt_o),
      .tx_frag_cnt_o     (tx_frag_cnt_o),
      .tx_final_o        (tx_final_o),
      .frag_start_o      (frag_start_o),
      .tx_frame_o        (tx_frame_o)
  );

  // CUT DECISION
  // A step, like an express frame or a hold, makes the fragment on the wire yield.
  logic preempt_on_wire;
  logic step_pending_q;
  logic held;
  logic yield;

  assign preempt_on_wire = frag_busy & frag_preempt & ~frag_express;
  assign yield = express_ok | held | step_i | step_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_pending_q <= 1'b0;
    end else begin
      step_pending_q <= (step_pending_q | step_i) & preempt_on_wire;
    end
  end

  tul_pc_cut u_cut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .add_frag_size_i(global_cfg_i.add_frag_size),
      .begin_i        (pop_first[ChanPreemptable]),
      .planned_units_i(reserved_units[ChanPreemptable]),
      .rest_bytes_i   (resuming[ChanPreemptable] ? left_bytes : reserved_length[ChanPreemptable]),
      .pop_i          (pop_now),
      .pop_steady_i   (pop_steady),
      .enable_i       (active_q & frag_started & frag_preempt & ~frag_express),
      .request_i      (yield),
      .cut_o          (cut),
      .cut_words_o    (cut_words),
      .cut_rest_o     (cut_rest),
      .freed_o        (freed)
  );

  // PREEMPTED FRAME
  logic preempt_done;

  assign preempt_done = frag_done & frag_preempt & ~frag_express;

  tul_pc_frag #(
      .Classes(Classes)
  ) u_frag (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (active_q),
      .add_frag_size_i  (global_cfg_i.add_frag_size),
      .gate_info_i      (gate_info_i),
      .hold_i           (hold_i),
      .link_rate_i      (link_rate_i),
      .frame_begin_i    (start[ChanPreemptable] & ~resuming[ChanPreemptable] & ~frag_express),
      .frame_class_i    (reserved_class[ChanPreemptable]),
      .frame_length_i   (reserved_length[ChanPreemptable]),
      .cut_i            (cut),
      .cut_rest_i       (cut_rest),
      .resume_book_i    (reserve_resume),
      .resume_start_i   (start[ChanPreemptable] & resuming[ChanPreemptable]),
      .resume_cancel_i  (cancel[ChanPreemptable] & resuming[ChanPreemptable]),
      .frag_done_i      (preempt_done),
      .frame_end_i      (frag_frame_end),
      .remainder_valid_o(remainder),
      .remainder_class_o(remainder_class),
      .left_bytes_o     (left_bytes),
      .resume_valid_o   (resume_valid),
      .resume_bytes_o   (resume_bytes),
      .resume_final_o   (resume_final),
      .discard_o        (discard),
      .held_o           (held),
      .frame_cnt_o      (frame_cnt),
      .frag_cnt_o       (frag_cnt)
  );

  assign remainder_valid_o = remainder;

  // EXPRESS CANDIDATE OF AN OPEN CLASS
  // A sample taken while preemption was inactive can offer, as express, a class whose preemptable
  // frame is reserved, on the wire or preempted. That candidate is refused so that it never passes
  // the frame, but it still counts for the yield, which keeps the cut timing of the yield rule.
  assign express_refused = express_cand_i.valid &
      ((reserved[ChanPreemptable] & reserved_class[ChanPreemptable] == express_cand_i.tclass) |
       (preempt_on_wire & frag_class == express_cand_i.tclass) |
       (remainder & remainder_class == express_cand_i.tclass));

  // A preemptable candidate sampled while a remainder was masked could pass the remainder's own
  // class, so candidates from the two samples after the mask ends are refused too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_d1_q <= 1'b0;
      remainder_d2_q <= 1'b0;
    end else begin
      remainder_d1_q <= remainder;
      remainder_d2_q <= remainder_d1_q;
    end
  end
  assign remainder_class_o = remainder_class;

  // EVENTS TO THE BUFFER MANAGER, SHAPER AND COUNTERS
  logic        discard_q;
  drop_event_t tx_discard_q;
  frag_start_t frag_cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q    <= 1'b0;
      tx_discard_q <= '0;
      frag_cut_q   <= '0;
    end else begin
      discard_q <= discard;
      tx_discard_q.valid <= discard;
      tx_discard_q.tclass <= remainder_class;
      tx_discard_q.reason <= DropRemainder;
      frag_cut_q.valid <= cut;
      frag_cut_q.tclass <= frag_class;
      frag_cut_q.wire_bytes <= (LenWidth + 1)'({cut_words, 2'b00}) + (LenWidth + 1)'(OverheadBytes);
      frag_cut_q.rate <= reserved_rate[ChanPreemptable];
      frag_cut_q.first <= tx_start_o;
    end
  end

  assign chan_discard_o = {discard_q, 1'b0};
  assign tx_discard_o   = tx_discard_q;
  assign frag_cut_o     = frag_cut_q;

  // CLASS BUSY AND STATUS
  for (genvar c = 0; c < Classes; c++) begin : g_busy
    logic       [1:0] tail_q;
    logic             held_class;
    logic             ending;
    logic             idle;
    /* verilator lint_off UNUSEDSIGNAL */
    class_cfg_t       cfg;  // only the status is taken here
    /* verilator lint_on UNUSEDSIGNAL */

    assign cfg = class_cfg_i[c];

    always_comb begin
      held_class = 1'b0;
      ending     = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        if (reserved_class[ch] == class_t'(c)) begin
          held_class = held_class | reserved[ch];
          ending     = ending | start[ch] | cancel[ch];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q <= '0;
      end else if (ending) begin
        tail_q <= BusyTail;
      end else if (tail_q != '0) begin
        tail_q <= tail_q - 2'd1;
      end
    end

    assign class_busy_o[c] = held_class | (tail_q != '0);

    assign idle = ~class_busy_o[c] & ~(frag_busy & frag_class == class_t'(c)) &
        ~(remainder & remainder_class == class_t'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[c] <= 1'b0;
      end else if (idle) begin
        status_q[c] <= cfg.preemptable;
      end
    end
  end

  // ASSERTIONS
  `TUL_ASSERT_NEVER(TwoFirstPops, &pop_first, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(TwoStarts, &(start | cancel), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ReserveBusyWire, |reserve && !lead_free, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(NewFrameBeforeRemainder,
                    reserve[ChanPreemptable] && !reserve_resume && remainder, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CutWhileInactive, cut && !active_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ExpressResume, pop_first[ChanExpress] && resuming[ChanExpress], clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PoppedPastFrame, frag_busy && popped > len_t'(MaxFrameLimit / WordBytes),
                    clk_i, rst_ni)

`ifdef TUL_SVA
  // Started frames not yet done or discarded, per channel
  logic [1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q | chan_start_o) & ~chan_done_o & ~chan_discard_o;
    end
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_pulse_check
    `TUL_ASSERT(DoneAfterStart, chan_done_o[ch] |-> (open_q[ch] || chan_start_o[ch]), clk_i, rst_ni)
    `TUL_ASSERT(DiscardAfterStart, chan_discard_o[ch] |-> open_q[ch], clk_i, rst_ni)
    `TUL_ASSERT_NEVER(StartWhileOpen, chan_start_o[ch] && open_q[ch] && !chan_done_o[ch], clk_i,
                      rst_ni)
  end

  // A channel ends at most one frame in 15 cycles, a gap that the free list's return queue depth
  // rests on. A frame carries at least 15 words, and a discarded remainder follows a fragment of
  // as many.
  localparam int unsigned ChanEndGap = 15;
  localparam int unsigned EndGapWidth = 5;

  logic [EndGapWidth-1:0] end_gap_q[2];

  for (genvar ch = 0; ch < 2; ch++) begin : g_end_spacing
    logic frame_end;
    assign frame_end = chan_done_o[ch] || chan_discard_o[ch];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        end_gap_q[ch] <= '1;
      end else if (frame_end) begin
        end_gap_q[ch] <= EndGapWidth'(1);
      end else if (end_gap_q[ch] != '1) begin
        end_gap_q[ch] <= end_gap_q[ch] + 1'b1;
      end
    end

    `TUL_ASSERT(ChanEndSpacing, frame_end |-> end_gap_q[ch] >= EndGapWidth'(ChanEndGap), clk_i,
                rst_ni)
  end
`endif

endmodule
