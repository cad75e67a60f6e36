  // DUT CONNECTIONS
  head_info_t                     head             [Classes];
  gate_info_t                     gate_info        [Classes];
  class_cfg_t                     class_cfg        [Classes];
  global_cfg_t                    global_cfg;
  cand_t                          express_cand;
  cand_t                          preempt_cand;
  logic          [   Classes-1:0] class_busy;
  logic                           remainder_valid;
  class_t                         remainder_class;
  logic                           preempt_active;
  chan_reserve_t                  chan_reserve     [2];
  logic          [           1:0] chan_cancel;
  logic          [           1:0] chan_start;
  logic          [           1:0] chan_done;
  logic          [           1:0] chan_discard;
  chan_word_t                     chan_word        [2];
  logic          [           1:0] chan_word_valid;
  logic          [           1:0] chan_word_ready;
  logic                           tx_valid;
  logic          [ DataWidth-1:0] tx_data;
  logic          [ KeepWidth-1:0] tx_keep;
  logic                           tx_last;
  logic                           tx_express;
  logic                           tx_start;
  logic          [           1:0] tx_frame_cnt;
  logic          [           1:0] tx_frag_cnt;
  logic                           tx_final;
  frag_start_t                    frag_start;
  frag_start_t                    frag_cut;
  class_event_t                   tx_frame;
  drop_event_t                    tx_discard;
  logic          [ WireWidth-1:0] hold_advance;
  logic          [ WireWidth-1:0] release_advance;

  logic                           head_valid       [Classes];
  len_t                           head_len         [Classes];

  always_comb begin
    global_cfg = '0;
    global_cfg.preempt_enable = preempt_en;
    global_cfg.add_frag_size = add_frag_size;
  end

  for (genvar c = 0; c < Classes; c++) begin : g_class
    class_cfg_t cfg;
    always_comb begin
      cfg = '0;
      cfg.preemptable = preemptable[c];
    end
    assign class_cfg[c] = cfg;
    assign head[c] = {head_valid[c], head_len[c]};
    assign gate_info[c] = {
      gate_open[c],
      time_left[c],
      longest[c],
      released[c],
      frac_tenths_t'(0),
      tenths_left_t'(32'(time_left[c]) * 10)
    };
  end

  tul_tx_select #(
      .Classes(Classes)
  ) u_select (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .head_i           (head),
      .gate_info_i      (gate_info),
      .shaper_eligible_i(shaper_eligible),
      .class_cfg_i      (class_cfg),
      .link_rate_i      (link_rate_e'(rate)),
      .hold_i           (hold),
      .preempt_active_i (preempt_active),
      .class_busy_i     (class_busy | force_busy),
      .remainder_valid_i(remainder_valid),
      .remainder_class_i(remainder_class),
      .express_cand_o   (express_cand),
      .preempt_cand_o   (preempt_cand),
      .head_drop_o      (),
      .head_drop_event_o()
  );

  tul_preempt_ctrl #(
      .Classes(Classes)
  ) u_ctrl (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .express_cand_i   (express_cand),
      .preempt_cand_i   (preempt_cand),
      .global_cfg_i     (global_cfg),
      .class_cfg_i      (class_cfg),
      .link_rate_i      (link_rate_e'(rate)),
      .mac_verified_i   (verified),
      .gate_info_i      (gate_info),
      .hold_i           (hold),
      .step_i           (step),
      .chan_reserve_o   (chan_reserve),
      .chan_cancel_o    (chan_cancel),
      .chan_start_o     (chan_start),
      .chan_done_o      (chan_done),
      .chan_discard_o   (chan_discard),
      .chan_word_i      (chan_word),
      .chan_word_valid_i(chan_word_valid),
      .chan_word_ready_o(chan_word_ready),
      .tx_valid_o       (tx_valid),
      .tx_ready_i       (tx_ready),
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

  // Flat copies of struct array members, which Icarus cannot select
  chan_reserve_t reserve_express;
  chan_reserve_t reserve_preempt;
  logic          reserve_valid  [2];
  int            reserve_class  [2];
  assign reserve_express  = chan_reserve[ChanExpress];
  assign reserve_preempt  = chan_reserve[ChanPreemptable];
  assign reserve_valid[0] = reserve_express.valid;
  assign reserve_valid[1] = reserve_preempt.valid;
  assign reserve_class[0] = int'(reserve_express.tclass);
  assign reserve_class[1] = int'(reserve_preempt.tclass);

  // FRAMES AND CLASS QUEUES
  int frame_len  [MaxFrames];
  int frame_class[MaxFrames];
  int queue_id   [Classes][QueueDepth];
  int queue_head [Classes];
  int queue_count[Classes];

  function automatic void queue_push(input int tclass, input int id);
    queue_id[tclass][(queue_head[tclass]+queue_count[tclass])%QueueDepth] = id;
    queue_count[tclass]++;
  endfunction

  function automatic int head_id(input int tclass);
    if (queue_count[tclass] == 0) return -1;
    return queue_id[tclass][queue_head[tclass]];
  endfunction

  function automatic void drive_heads();
    for (int c = 0; c < Classes; c++) begin
      int id;
      id = head_id(c);
      head_valid[c] = (id >= 0);
      head_len[c] = (id >= 0) ? len_t'(frame_len[id]) : '0;
    end
  endfunction

  function automatic bit queues_empty();
    for (int c = 0; c < Classes; c++) if (queue_count[c] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain();
    int guard;
    guard = 0;
    while (!quiet() && guard < DrainCycles) begin
      @(negedge clk);
      guard++;
    end
    if (!quiet()) fail("queues did not drain");
    idle(SettleCycles);
  endtask

  // START AND END OF THE RUN
  task automatic start_up();
    for (int c = 0; c < Classes; c++) begin
      queue_head[c]  = 0;
      queue_count[c] = 0;
    end
    defaults();
    rate  = 2'd3;
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    idle(5);
  endtask

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d errors", errors);
    $finish;
  endtask
