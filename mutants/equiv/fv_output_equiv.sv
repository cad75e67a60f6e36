// Equivalence harness: the transmit port stage with and without the mutation, from reset. Every
// input is free.
module fv_output_equiv
  import tul_pkg::*;
(
    input logic             clk_i,
    input logic             pop_first_i,
    input chan_e            first_chan_i,
    input class_t           first_class_i,
    input len_t             first_data_bytes_i,
    input link_rate_e       first_rate_i,
    input logic             first_express_i,
    input logic             first_start_i,
    input logic             first_resume_i,
    input len_t             first_end_words_i,
    input logic       [1:0] first_frame_cnt_i,
    input logic       [1:0] first_frag_cnt_i,
    input logic             hazard_i,
    input logic             start_i,
    input logic             cancel_i,
    input logic             cut_i,
    input len_t             cut_words_i,
    input chan_word_t       chan_word_i       [2],
    input logic       [1:0] chan_word_valid_i,
    input logic             drop_held_i,
    input logic             tx_ready_i
);

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // GOLD
  logic         [          1:0] gold_chan_word_ready;
  logic         [          1:0] gold_chan_done;
  logic                         gold_held_valid;
  logic                         gold_pop_now;
  logic                         gold_pop_steady;
  len_t                         gold_popped;
  logic                         gold_frag_busy;
  logic                         gold_frag_preempt;
  class_t                       gold_frag_class;
  logic                         gold_frag_express;
  logic                         gold_frag_started;
  logic                         gold_frag_done;
  logic                         gold_frag_frame_end;
  logic                         gold_tx_valid;
  logic         [DataWidth-1:0] gold_tx_data;
  logic         [KeepWidth-1:0] gold_tx_keep;
  logic                         gold_tx_last;
  logic                         gold_tx_express;
  logic                         gold_tx_start;
  logic         [          1:0] gold_tx_frame_cnt;
  logic         [          1:0] gold_tx_frag_cnt;
  logic                         gold_tx_final;
  frag_start_t                  gold_frag_start;
  class_event_t                 gold_tx_frame;

  tul_pc_output u_gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .pop_first_i       (pop_first_i),
      .first_chan_i      (first_chan_i),
      .first_class_i     (first_class_i),
      .first_data_bytes_i(first_data_bytes_i),
      .first_rate_i      (first_rate_i),
      .first_express_i   (first_express_i),
      .first_start_i     (first_start_i),
      .first_resume_i    (first_resume_i),
      .first_end_words_i (first_end_words_i),
      .first_frame_cnt_i (first_frame_cnt_i),
      .first_frag_cnt_i  (first_frag_cnt_i),
      .hazard_i          (hazard_i),
      .start_i           (start_i),
      .cancel_i          (cancel_i),
      .cut_i             (cut_i),
      .cut_words_i       (cut_words_i),
      .chan_word_i       (chan_word_i),
      .chan_word_valid_i (chan_word_valid_i),
      .chan_word_ready_o (gold_chan_word_ready),
      .chan_done_o       (gold_chan_done),
      .drop_held_i       (drop_held_i),
      .held_valid_o      (gold_held_valid),
      .pop_now_o         (gold_pop_now),
      .pop_steady_o      (gold_pop_steady),
      .popped_o          (gold_popped),
      .frag_busy_o       (gold_frag_busy),
      .frag_preempt_o    (gold_frag_preempt),
      .frag_class_o      (gold_frag_class),
      .frag_express_o    (gold_frag_express),
      .frag_started_o    (gold_frag_started),
      .frag_done_o       (gold_frag_done),
      .frag_frame_end_o  (gold_frag_frame_end),
      .tx_valid_o        (gold_tx_valid),
      .tx_ready_i        (tx_ready_i),
      .tx_data_o         (gold_tx_data),
      .tx_keep_o         (gold_tx_keep),
      .tx_last_o         (gold_tx_last),
      .tx_express_o      (gold_tx_express),
      .tx_start_o        (gold_tx_start),
      .tx_frame_cnt_o    (gold_tx_frame_cnt),
      .tx_frag_cnt_o     (gold_tx_frag_cnt),
      .tx_final_o        (gold_tx_final),
      .frag_start_o      (gold_frag_start),
      .tx_frame_o        (gold_tx_frame)
  );

  // GATE
  logic         [          1:0] gate_chan_word_ready;
  logic         [          1:0] gate_chan_done;
  logic                         gate_held_valid;
  logic                         gate_pop_now;
  logic                         gate_pop_steady;
  len_t                         gate_popped;
  logic                         gate_frag_busy;
  logic                         gate_frag_preempt;
  class_t                       gate_frag_class;
  logic                         gate_frag_express;
  logic                         gate_frag_started;
  logic                         gate_frag_done;
  logic                         gate_frag_frame_end;
  logic                         gate_tx_valid;
  logic         [DataWidth-1:0] gate_tx_data;
  logic         [KeepWidth-1:0] gate_tx_keep;
  logic                         gate_tx_last;
  logic                         gate_tx_express;
  logic                         gate_tx_start;
  logic         [          1:0] gate_tx_frame_cnt;
  logic         [          1:0] gate_tx_frag_cnt;
  logic                         gate_tx_final;
  frag_start_t                  gate_frag_start;
  class_event_t                 gate_tx_frame;

  tul_pc_output_mutant u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .pop_first_i       (pop_first_i),
      .first_chan_i      (first_chan_i),
      .first_class_i     (first_class_i),
      .first_data_bytes_i(first_data_bytes_i),
      .first_rate_i      (first_rate_i),
      .first_express_i   (first_express_i),
      .first_start_i     (first_start_i),
      .first_resume_i    (first_resume_i),
      .first_end_words_i (first_end_words_i),
      .first_frame_cnt_i (first_frame_cnt_i),
      .first_frag_cnt_i  (first_frag_cnt_i),
      .hazard_i          (hazard_i),
      .start_i           (start_i),
      .cancel_i          (cancel_i),
      .cut_i             (cut_i),
      .cut_words_i       (cut_words_i),
      .chan_word_i       (chan_word_i),
      .chan_word_valid_i (chan_word_valid_i),
      .chan_word_ready_o (gate_chan_word_ready),
      .chan_done_o       (gate_chan_done),
      .drop_held_i       (drop_held_i),
      .held_valid_o      (gate_held_valid),
      .pop_now_o         (gate_pop_now),
      .pop_steady_o      (gate_pop_steady),
      .popped_o          (gate_popped),
      .frag_busy_o       (gate_frag_busy),
      .frag_preempt_o    (gate_frag_preempt),
      .frag_class_o      (gate_frag_class),
      .frag_express_o    (gate_frag_express),
      .frag_started_o    (gate_frag_started),
      .frag_done_o       (gate_frag_done),
      .frag_frame_end_o  (gate_frag_frame_end),
      .tx_valid_o        (gate_tx_valid),
      .tx_ready_i        (tx_ready_i),
      .tx_data_o         (gate_tx_data),
      .tx_keep_o         (gate_tx_keep),
      .tx_last_o         (gate_tx_last),
      .tx_express_o      (gate_tx_express),
      .tx_start_o        (gate_tx_start),
      .tx_frame_cnt_o    (gate_tx_frame_cnt),
      .tx_frag_cnt_o     (gate_tx_frag_cnt),
      .tx_final_o        (gate_tx_final),
      .frag_start_o      (gate_frag_start),
      .tx_frame_o        (gate_tx_frame)
  );

  // OUTPUTS
  always_comb begin
    if (rst_n) begin
      assert (gold_chan_word_ready == gate_chan_word_ready);
      assert (gold_chan_done == gate_chan_done);
      assert (gold_held_valid == gate_held_valid);
      assert (gold_pop_now == gate_pop_now);
      assert (gold_pop_steady == gate_pop_steady);
      assert (gold_popped == gate_popped);
      assert (gold_frag_busy == gate_frag_busy);
      assert (gold_frag_preempt == gate_frag_preempt);
      assert (gold_frag_class == gate_frag_class);
      assert (gold_frag_express == gate_frag_express);
      assert (gold_frag_started == gate_frag_started);
      assert (gold_frag_done == gate_frag_done);
      assert (gold_frag_frame_end == gate_frag_frame_end);
      assert (gold_tx_valid == gate_tx_valid);
      assert (gold_tx_data == gate_tx_data);
      assert (gold_tx_keep == gate_tx_keep);
      assert (gold_tx_last == gate_tx_last);
      assert (gold_tx_express == gate_tx_express);
      assert (gold_tx_start == gate_tx_start);
      assert (gold_tx_frame_cnt == gate_tx_frame_cnt);
      assert (gold_tx_frag_cnt == gate_tx_frag_cnt);
      assert (gold_tx_final == gate_tx_final);
      assert (gold_frag_start == gate_frag_start);
      assert (gold_tx_frame == gate_tx_frame);
    end
  end

  // STATE
  // Equal registers make the output check one-step inductive.
  always_comb begin
    if (rst_n) begin
      assert (u_gold.tx_valid_q == u_gate.tx_valid_q);
      assert (u_gold.word_q == u_gate.word_q);
      assert (u_gold.end_q == u_gate.end_q);
      assert (u_gold.first_q == u_gate.first_q);
      assert (u_gold.active_q == u_gate.active_q);
      assert (u_gold.chan_q == u_gate.chan_q);
      assert (u_gold.class_q == u_gate.class_q);
      assert (u_gold.rate_q == u_gate.rate_q);
      assert (u_gold.slot_q == u_gate.slot_q);
      assert (u_gold.phase_q == u_gate.phase_q);
      assert (u_gold.resume_q == u_gate.resume_q);
      assert (u_gold.popped_q == u_gate.popped_q);
      assert (u_gold.end_words_q == u_gate.end_words_q);
      assert (u_gold.wire_bytes_q == u_gate.wire_bytes_q);
      assert (u_gold.held_word_q == u_gate.held_word_q);
      assert (u_gold.held_valid_q == u_gate.held_valid_q);
      assert (u_gold.express_q == u_gate.express_q);
      assert (u_gold.start_q == u_gate.start_q);
      assert (u_gold.frame_cnt_out_q == u_gate.frame_cnt_out_q);
      assert (u_gold.frag_cnt_out_q == u_gate.frag_cnt_out_q);
      assert (u_gold.chan_done_q == u_gate.chan_done_q);
      assert (u_gold.frag_start_q == u_gate.frag_start_q);
      assert (u_gold.tx_frame_q == u_gate.tx_frame_q);
      assert (u_gold.frag_done_q == u_gate.frag_done_q);
      assert (u_gold.frag_frame_end_q == u_gate.frag_frame_end_q);
      // The reset value of more_q differs, and it is read only within a fragment.
      assert (u_gold.more_q == u_gate.more_q || (!u_gold.first_q && !u_gold.active_q));
    end
  end

endmodule
