// Formal harness: selection and the preemption controller at four classes with free traffic.
module fv_preempt
  import tul_pkg::*;
#(
    parameter int unsigned Classes = 4
) (
    input logic clk_i,

    // FREE EACH CYCLE
    input link_rate_e               link_rate_i,
    input logic                     mac_verified_i,
    input logic                     preempt_enable_i,
    input logic                     hold_i,
    input logic                     step_i,
    input logic                     tx_ready_i,
    input logic       [Classes-1:0] gate_open_i,
    input time_left_t               time_left_i     [Classes],
    input time_left_t               longest_i       [Classes],
    input cand_t                    express_free_i,
    input cand_t                    preempt_free_i,
    input head_info_t               head_free_i     [Classes],
    input logic       [Classes-1:0] shaper_eligible_i,
    input frac_tenths_t             frac_tenths_i   [Classes],
    input tenths_left_t             tenths_left_i   [Classes]
);

  `include "tul_assert.svh"

  localparam int unsigned MaxData = MaxFrameLimit - FcsBytes;

`ifdef CHECK_SIZE
  localparam bit CheckSize = 1'b1;
`else
  localparam bit CheckSize = 1'b0;
`endif
`ifdef CHECK_PROGRESS
  localparam bit CheckProgress = 1'b1;
`else
  localparam bit CheckProgress = 1'b0;
`endif
`ifdef CHECK_ORDER
  localparam bit CheckOrder = 1'b1;
`else
  localparam bit CheckOrder = 1'b0;
`endif

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // CONFIGURATION
  // addFragSize and the preemptable bits are picked once by the solver and then hold, because a
  // status change is refused until its class is idle and is not part of these properties.
  logic [        1:0] add_frag_size_q;
  logic [Classes-1:0] preemptable_q;
  link_rate_e         held_rate_q;

  always_ff @(posedge clk_i) begin
    add_frag_size_q <= add_frag_size_q;
    preemptable_q   <= preemptable_q;
    held_rate_q     <= held_rate_q;
  end

  global_cfg_t global_cfg;
  class_cfg_t  class_cfg  [Classes];
  gate_info_t  gate_info  [Classes];

  always_comb begin
    global_cfg                = '0;
    global_cfg.max_frame      = len_t'(MaxFrameLimit);
    global_cfg.add_frag_size  = add_frag_size_q;
    global_cfg.preempt_enable = preempt_enable_i;
    for (int c = 0; c < Classes; c++) begin
      class_cfg[c]             = '0;
      class_cfg[c].preemptable = preemptable_q[c];
      gate_info[c].open        = gate_open_i[c];
      gate_info[c].time_left   = time_left_i[c];
      gate_info[c].longest     = longest_i[c];
      gate_info[c].released    = longest_i[c];  // the free hold input may still be low anywhere
      gate_info[c].frac_tenths = frac_tenths_i[c];
      gate_info[c].tenths_left = tenths_left_i[c];
    end
  end

  // CANDIDATES
  // Free candidates of any class and length stand for selection. They follow the selector rules:
  // while preemption was active at the sample, preemptable classes come only from their own
  // selector and the others only from the express selector, and a class with a preempted frame
  // is offered by neither.
  cand_t                express_cand;
  cand_t                preempt_cand;
  logic   [Classes-1:0] class_busy;
  logic                 remainder_valid;
  class_t               remainder_class;
  logic                 preempt_active;
  logic   [        1:0] active_history_q;
  logic   [        1:0] remainder_history_q;
  class_t               remainder_class_q   [2];
  logic                 sample_active;
  logic                 sample_remainder;
  class_t               sample_class;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      active_history_q    <= '0;
      remainder_history_q <= '0;
      remainder_class_q   <= '{default: '0};
    end else begin
      active_history_q     <= {active_history_q[0], preempt_active};
      remainder_history_q  <= {remainder_history_q[0], remainder_valid};
      remainder_class_q[0] <= remainder_class;
      remainder_class_q[1] <= remainder_class_q[0];
    end
  end

  assign sample_active    = active_history_q[1];
  assign sample_remainder = remainder_history_q[1];
  assign sample_class     = remainder_class_q[1];

`ifdef SELECT
  // SELECTION
  // Head frames, gates and shaper eligibility are free, so every sequence of heads that the buffer
  // manager could show is presented. The reserved frame is the candidate, as in the channel model.
  logic [Classes-1:0] head_drop;
  drop_event_t        head_drop_event;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      if (rst_n && head_free_i[c].valid) begin
        `TUL_ASSUME(head_free_i[c].length >= len_t'(MinFabricBytes) &&
                    head_free_i[c].length <= len_t'(MaxData))
      end
    end
  end

  tul_tx_select #(
      .Classes(Classes)
  ) u_select (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .head_i           (head_free_i),
      .gate_info_i      (gate_info),
      .shaper_eligible_i(shaper_eligible_i),
      .class_cfg_i      (class_cfg),
      .link_rate_i      (link_rate_i),
      .hold_i           (hold_i),
      .preempt_active_i (preempt_active),
      .class_busy_i     (class_busy),
      .remainder_valid_i(remainder_valid),
      .remainder_class_i(remainder_class),
      .express_cand_o   (express_cand),
      .preempt_cand_o   (preempt_cand),
      .head_drop_o      (head_drop),
      .head_drop_event_o(head_drop_event)
  );
`else
  assign express_cand = express_free_i;
  assign preempt_cand = preempt_free_i;
`endif

  // The selector rules are proved of real selection and assumed of the stand-in
`ifdef SELECT
`define FV_SELECT_RULE(cond) `TUL_PROVE(cond)
`else
`define FV_SELECT_RULE(cond) `TUL_ASSUME(cond)
`endif

  always_comb begin
    if (rst_n && express_cand.valid) begin
      `FV_SELECT_RULE(express_cand.tclass < class_t'(Classes))
      `FV_SELECT_RULE(
          express_cand.length >= len_t'(MinFabricBytes) && express_cand.length <= len_t'(MaxData))
      `FV_SELECT_RULE(!(sample_active && preemptable_q[express_cand.tclass[1:0]]))
      `FV_SELECT_RULE(!(sample_remainder && express_cand.tclass == sample_class))
    end
    if (rst_n && preempt_cand.valid) begin
      `FV_SELECT_RULE(preempt_cand.tclass < class_t'(Classes))
      `FV_SELECT_RULE(
          preempt_cand.length >= len_t'(MinFabricBytes) && preempt_cand.length <= len_t'(MaxData))
      `FV_SELECT_RULE(sample_active && preemptable_q[preempt_cand.tclass[1:0]])
      `FV_SELECT_RULE(!(sample_remainder && preempt_cand.tclass == sample_class))
    end
  end

  // PREEMPTION CONTROLLER
  chan_reserve_t                 chan_reserve    [2];
  logic          [          1:0] chan_cancel;
  logic          [          1:0] chan_start;
  logic          [          1:0] chan_done;
  logic          [          1:0] chan_discard;
  chan_word_t                    chan_word       [2];
  logic          [          1:0] chan_word_valid;
  logic          [          1:0] chan_word_ready;
  logic                          tx_valid;
  logic          [DataWidth-1:0] tx_data;
  logic          [KeepWidth-1:0] tx_keep;
  logic                          tx_last;
  logic                          tx_express;
  logic                          tx_start;
  logic          [          1:0] tx_frame_cnt;
  logic          [          1:0] tx_frag_cnt;
  logic                          tx_final;
  frag_start_t                   frag_start;
  frag_start_t                   frag_cut;
  class_event_t                  tx_frame;
  drop_event_t                   tx_discard;
  logic          [WireWidth-1:0] hold_advance;
  logic          [WireWidth-1:0] release_advance;

  tul_preempt_ctrl #(
      .Classes(Classes)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .express_cand_i   (express_cand),
      .preempt_cand_i   (preempt_cand),
      .global_cfg_i     (global_cfg),
      .class_cfg_i      (class_cfg),
      .link_rate_i      (link_rate_i),
      .mac_verified_i   (mac_verified_i),
      .gate_info_i      (gate_info),
      .hold_i           (hold_i),
      .step_i           (step_i),
      .chan_reserve_o   (chan_reserve),
      .chan_cancel_o    (chan_cancel),
      .chan_start_o     (chan_start),
      .chan_done_o      (chan_done),
      .chan_discard_o   (chan_discard),
      .chan_word_i      (chan_word),
      .chan_word_valid_i(chan_word_valid),
      .chan_word_ready_o(chan_word_ready),
      .tx_valid_o       (tx_valid),
      .tx_ready_i       (tx_ready_i),
      .tx_data_o        (tx_data),
      .tx_keep_o        (tx_keep),
      .tx_last_o        (tx_last),
      .tx_express_o     (tx_express),
      .tx_start_o       (tx_start),
      .tx_frame_cnt_o   (tx_frame_cnt),
      .tx_frag_cnt_o    (tx_frag_cnt),
      .tx_final_o       (tx_final),
      .class_busy_o     (class_busy),
      .remainder_valid_o(remainder_valid),
      .remainder_class_o(remainder_class),
      .preempt_active_o (preempt_active),
      .frag_start_o     (frag_start),
      .frag_cut_o       (frag_cut),
      .tx_frame_o       (tx_frame),
      .tx_discard_o     (tx_discard),
      .hold_advance_o   (hold_advance),
      .release_advance_o(release_advance)
  );

  // READ CHANNELS
  // Each channel holds the frame that is being sent and one reserved frame behind it. Every word
  // carries its class, its index in the frame and the frame length, so the checks read them at
  // the port. Words are available from the cycle after the reservation pulse, which is earlier
  // than the buffer manager promises.
  typedef struct packed {
    logic   valid;
    class_t tclass;
    len_t   length;
    len_t   index;   // words popped
  } chan_frame_t;

  function automatic len_t words_of(len_t length);
    return (length + len_t'(WordBytes - 1)) >> 2;
  endfunction

  function automatic chan_word_t make_word(chan_frame_t frame);
    chan_word_t word;
    logic       last;
    last      = frame.index + 1'b1 == words_of(frame.length);
    word.data = {8'd0, frame.length, frame.index[8:0], frame.tclass};
    word.last = last;
    word.keep = 4'b1111;
    if (last) begin
      case (frame.length[1:0])
        2'd1:    word.keep = 4'b0001;
        2'd2:    word.keep = 4'b0011;
        2'd3:    word.keep = 4'b0111;
        default: word.keep = 4'b1111;
      endcase
    end
    return word;
  endfunction

  chan_frame_t current_q [2];
  chan_frame_t reserved_q[2];
  cand_t       cand_q    [2];

  // The reservation pulse follows the reserving cycle, so the frame is the previous candidate.
  always_ff @(posedge clk_i) begin
    cand_q[ChanExpress]     <= express_cand;
    cand_q[ChanPreemptable] <= preempt_cand;
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_chan
    logic        current_more;
    logic        reserved_more;
    chan_frame_t current;
    chan_frame_t reserved;

    assign current_more = current_q[ch].valid && current_q[ch].index != words_of(
        current_q[ch].length
    );
    assign reserved_more = reserved_q[ch].valid && reserved_q[ch].index != words_of(
        reserved_q[ch].length
    );
    assign chan_word[ch] = current_more ? make_word(current_q[ch]) : make_word(reserved_q[ch]);
    assign chan_word_valid[ch] = current_more | reserved_more;

    always_comb begin
      current  = current_q[ch];
      reserved = reserved_q[ch];
      if (chan_word_ready[ch]) begin
        if (current_more) current.index = current.index + 1'b1;
        else reserved.index = reserved.index + 1'b1;
      end
      if (chan_discard[ch]) current.valid = 1'b0;
      if (chan_cancel[ch]) reserved.valid = 1'b0;
      if (chan_start[ch]) begin
        current        = reserved;
        reserved.valid = 1'b0;
      end
      if (chan_reserve[ch].valid) begin
        reserved.valid  = 1'b1;
        reserved.tclass = chan_reserve[ch].tclass;
        reserved.length = cand_q[ch].length;
        reserved.index  = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_n) begin
        current_q[ch]  <= '0;
        reserved_q[ch] <= '0;
      end else begin
        current_q[ch]  <= current;
        reserved_q[ch] <= reserved;
      end
    end
  end

  // INTERFACE RULES
  // The encoder holds tx_ready_i high in every slot of a fragment after its first word. With
  // NO_REACTIVATION preemption never becomes active again once it has stopped.
  logic in_fragment_q;
  logic stopped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (preempt_active && !(preempt_enable_i && mac_verified_i)) begin
      stopped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      in_fragment_q <= 1'b0;
    end else if (tx_valid && tx_ready_i) begin
      in_fragment_q <= !tx_last;
    end
  end

  always_comb begin
    if (rst_n && tx_valid && in_fragment_q) begin
      `TUL_ASSUME(tx_ready_i)
    end
`ifdef FIXED_10G
    `TUL_ASSUME(link_rate_i == Rate10G)
`endif
`ifdef LINK_RATE
    `TUL_ASSUME(link_rate_i == link_rate_e'(`LINK_RATE))
`endif
`ifdef HELD_RATE
    `TUL_ASSUME(link_rate_i == held_rate_q)
`endif
`ifdef COVER_FINAL
    // One preemptable class and one express class on an open, ready link, so that the solver
    // spends its depth on the wire time of the cut frame
    `TUL_ASSUME(tx_ready_i && mac_verified_i && preempt_enable_i && !hold_i && !step_i)
    `TUL_ASSUME(add_frag_size_q == '0 && preemptable_q == 4'b0001)
    `TUL_ASSUME(gate_open_i == '1 && shaper_eligible_i == '1)
    for (int c = 0; c < Classes; c++) begin
      `TUL_ASSUME(time_left_i[c] == '1 && longest_i[c] == '1 && frac_tenths_i[c] == '0)
      `TUL_ASSUME(tenths_left_i[c] == TenthsLeftMax)
      `TUL_ASSUME(head_free_i[c].valid == (c == 0) || c == Classes - 1)
    end
    `TUL_ASSUME(head_free_i[0].length >= len_t'(124) && head_free_i[0].length <= len_t'(200))
    `TUL_ASSUME(head_free_i[Classes-1].length == len_t'(MinFabricBytes))
`endif
`ifdef NO_REACTIVATION
    `TUL_ASSUME(!(stopped_q && preempt_enable_i && mac_verified_i))
`endif
  end

  // CHECKS
  class_t port_class;
  len_t   port_length;
  len_t   port_index;

  assign port_class  = tx_data[2:0];
  assign port_index  = len_t'(tx_data[11:3]);
  assign port_length = tx_data[23:12];

  tul_tb_preempt_sva #(
      .Classes      (Classes),
      .CheckSize    (CheckSize),
      .CheckProgress(CheckProgress),
      .CheckOrder   (CheckOrder)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .preempt_enable_i  (preempt_enable_i),
      .add_frag_size_i   (add_frag_size_q),
      .mac_verified_i    (mac_verified_i),
      .link_rate_i       (link_rate_i),
      .express_eligible_i(express_cand.valid),
      .tx_valid_i        (tx_valid),
      .tx_ready_i        (tx_ready_i),
      .tx_keep_i         (tx_keep),
      .tx_last_i         (tx_last),
      .tx_express_i      (tx_express),
      .tx_start_i        (tx_start),
      .tx_final_i        (tx_final),
      .frag_class_i      (port_class),
      .frame_length_i    (port_length),
      .discard_valid_i   (tx_discard.valid),
      .discard_class_i   (tx_discard.tclass)
  );

  // WORD ORDER
  // Within a class the words at the port follow each other by index, so no word of a preempted
  // frame is lost, repeated or sent after a later frame of its class.
  len_t next_index_q[Classes];
  logic transfer;

  assign transfer = tx_valid && tx_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int c = 0; c < Classes; c++) next_index_q[c] <= '0;
    end else if (transfer) begin
      next_index_q[port_class[1:0]] <= tx_last && tx_final ? '0 : port_index + 1'b1;
    end
  end

`ifdef CHECK_ORDER
  always_comb begin
    if (rst_n && transfer) begin
      `TUL_PROVE(port_class < class_t'(Classes))
      if (!(tx_start && !in_fragment_q)) begin
        `TUL_PROVE(port_index == next_index_q[port_class[1:0]])
      end else begin
        `TUL_PROVE(port_index == '0)
      end
      `TUL_PROVE(!(tx_last && tx_final) || port_index + 1'b1 == words_of(port_length))
    end
  end
`endif

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      cover (transfer && tx_last && tx_final && !tx_start && !tx_express);
`ifndef COVER_FINAL
      cover (transfer && tx_last && !tx_final && !tx_express);
      cover (u_check.armed_q && transfer && tx_last);
      cover (tx_discard.valid);
`endif
    end
  end

`ifdef SELECT
  logic unused_select;
  assign unused_select = ^{head_drop, head_drop_event, express_free_i, preempt_free_i};
`endif

  logic unused;
  assign unused = ^{chan_done, class_busy, tx_frame_cnt, tx_frag_cnt, frag_start, frag_cut,
                    tx_frame, hold_advance, release_advance, tx_data[31:24]};

endmodule
