// Equivalence harness: one read channel with and without the mutation, each copy feeding its own
// wire and cut stages as tul_preempt_ctrl feeds them from the preemptable channel, from reset.
// Every input is free.
module fv_chan_equiv
  import tul_pkg::*;
(
    input logic             clk_i,
    input logic             reserve_i,
    input logic             resume_i,
    input cand_t            cand_i,
    input link_rate_e       link_rate_i,
    input link_rate_e       sample_rate_i,
    input logic             step_i,
    input logic             tx_ready_i,
    input logic             word_valid_i,
    input logic       [1:0] add_frag_size_i,
    input len_t             left_bytes_i,
    input logic             pop_i,
    input logic             pop_steady_i,
    input logic             enable_i,
    input logic             request_i
);

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // GOLD
  logic          gold_reserved;
  logic          gold_resume;
  class_t        gold_class;
  len_t          gold_length;
  link_rate_e    gold_rate;
  wire_t         gold_wire_units;
  logic          gold_pop_first;
  logic          gold_hazard;
  logic          gold_start;
  logic          gold_cancel;
  chan_reserve_t gold_chan_reserve;
  logic          gold_chan_start;
  logic          gold_chan_cancel;
  logic          gold_lead_free;
  logic          gold_cut;
  len_t          gold_cut_words;
  len_t          gold_cut_rest;
  wire_t         gold_freed;

  tul_pc_chan u_gold_chan (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .reserve_i     (reserve_i),
      .resume_i      (resume_i),
      .cand_i        (cand_i),
      .link_rate_i   (link_rate_i),
      .sample_rate_i (sample_rate_i),
      .step_i        (step_i),
      .tx_ready_i    (tx_ready_i),
      .word_valid_i  (word_valid_i),
      .reserved_o    (gold_reserved),
      .resume_o      (gold_resume),
      .class_o       (gold_class),
      .length_o      (gold_length),
      .rate_o        (gold_rate),
      .wire_units_o  (gold_wire_units),
      .pop_first_o   (gold_pop_first),
      .hazard_o      (gold_hazard),
      .start_o       (gold_start),
      .cancel_o      (gold_cancel),
      .chan_reserve_o(gold_chan_reserve),
      .chan_start_o  (gold_chan_start),
      .chan_cancel_o (gold_chan_cancel)
  );

  tul_pc_wire u_gold_wire (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .book_i     (reserve_i),
      .unbook_i   (gold_start | gold_cancel),
      .start_i    (gold_start),
      .units_i    (gold_wire_units),
      .rate_i     (gold_rate),
      .cut_i      (gold_cut),
      .freed_i    (gold_freed),
      .lead_free_o(gold_lead_free)
  );

  tul_pc_cut u_gold_cut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .add_frag_size_i(add_frag_size_i),
      .begin_i        (gold_pop_first),
      .planned_units_i(gold_wire_units),
      .rest_bytes_i   (gold_resume ? left_bytes_i : gold_length),
      .pop_i          (pop_i),
      .pop_steady_i   (pop_steady_i),
      .enable_i       (enable_i),
      .request_i      (request_i),
      .cut_o          (gold_cut),
      .cut_words_o    (gold_cut_words),
      .cut_rest_o     (gold_cut_rest),
      .freed_o        (gold_freed)
  );

  // GATE
  logic          gate_reserved;
  logic          gate_resume;
  class_t        gate_class;
  len_t          gate_length;
  link_rate_e    gate_rate;
  wire_t         gate_wire_units;
  logic          gate_pop_first;
  logic          gate_hazard;
  logic          gate_start;
  logic          gate_cancel;
  chan_reserve_t gate_chan_reserve;
  logic          gate_chan_start;
  logic          gate_chan_cancel;
  logic          gate_lead_free;
  logic          gate_cut;
  len_t          gate_cut_words;
  len_t          gate_cut_rest;
  wire_t         gate_freed;

  tul_pc_chan_mutant u_gate_chan (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .reserve_i     (reserve_i),
      .resume_i      (resume_i),
      .cand_i        (cand_i),
      .link_rate_i   (link_rate_i),
      .sample_rate_i (sample_rate_i),
      .step_i        (step_i),
      .tx_ready_i    (tx_ready_i),
      .word_valid_i  (word_valid_i),
      .reserved_o    (gate_reserved),
      .resume_o      (gate_resume),
      .class_o       (gate_class),
      .length_o      (gate_length),
      .rate_o        (gate_rate),
      .wire_units_o  (gate_wire_units),
      .pop_first_o   (gate_pop_first),
      .hazard_o      (gate_hazard),
      .start_o       (gate_start),
      .cancel_o      (gate_cancel),
      .chan_reserve_o(gate_chan_reserve),
      .chan_start_o  (gate_chan_start),
      .chan_cancel_o (gate_chan_cancel)
  );

  tul_pc_wire u_gate_wire (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .book_i     (reserve_i),
      .unbook_i   (gate_start | gate_cancel),
      .start_i    (gate_start),
      .units_i    (gate_wire_units),
      .rate_i     (gate_rate),
      .cut_i      (gate_cut),
      .freed_i    (gate_freed),
      .lead_free_o(gate_lead_free)
  );

  tul_pc_cut u_gate_cut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .add_frag_size_i(add_frag_size_i),
      .begin_i        (gate_pop_first),
      .planned_units_i(gate_wire_units),
      .rest_bytes_i   (gate_resume ? left_bytes_i : gate_length),
      .pop_i          (pop_i),
      .pop_steady_i   (pop_steady_i),
      .enable_i       (enable_i),
      .request_i      (request_i),
      .cut_o          (gate_cut),
      .cut_words_o    (gate_cut_words),
      .cut_rest_o     (gate_cut_rest),
      .freed_o        (gate_freed)
  );

  // OUTPUTS
  // wire_units_o is not compared itself. tul_preempt_ctrl reads it only in the wire stage, which
  // takes the units of the channel that starts, and in the cut stage, so their outputs stand in.
  always_comb begin
    if (rst_n) begin
      assert (gold_reserved == gate_reserved);
      assert (gold_resume == gate_resume);
      assert (gold_class == gate_class);
      assert (gold_length == gate_length);
      assert (gold_rate == gate_rate);
      assert (gold_pop_first == gate_pop_first);
      assert (gold_hazard == gate_hazard);
      assert (gold_start == gate_start);
      assert (gold_cancel == gate_cancel);
      assert (gold_chan_reserve == gate_chan_reserve);
      assert (gold_chan_start == gate_chan_start);
      assert (gold_chan_cancel == gate_chan_cancel);
      assert (gold_lead_free == gate_lead_free);
      assert (gold_cut == gate_cut);
      assert (gold_cut_words == gate_cut_words);
      assert (gold_cut_rest == gate_cut_rest);
      assert (gold_freed == gate_freed);
    end
  end

  // STATE
  // Equal registers make the output check one-step inductive.
  always_comb begin
    if (rst_n) begin
      assert (u_gold_chan.reserved_q == u_gate_chan.reserved_q);
      assert (u_gold_chan.resume_q == u_gate_chan.resume_q);
      assert (u_gold_chan.class_q == u_gate_chan.class_q);
      assert (u_gold_chan.length_q == u_gate_chan.length_q);
      assert (u_gold_chan.rate_q == u_gate_chan.rate_q);
      assert (u_gold_chan.lead_q == u_gate_chan.lead_q);
      assert (u_gold_chan.launch_q == u_gate_chan.launch_q);
      assert (u_gold_chan.step_seen_q == u_gate_chan.step_seen_q);
      assert (u_gold_chan.first_missing_q == u_gate_chan.first_missing_q);
      assert (u_gold_chan.chan_reserve_q == u_gate_chan.chan_reserve_q);
      assert (u_gold_chan.chan_start_q == u_gate_chan.chan_start_q);
      assert (u_gold_chan.chan_cancel_q == u_gate_chan.chan_cancel_q);
      assert (u_gold_wire.booked_q == u_gate_wire.booked_q);
      assert (u_gold_wire.wire_q == u_gate_wire.wire_q);
      assert (u_gold_wire.drain_rate_q == u_gate_wire.drain_rate_q);
      assert (u_gold_cut.a_q == u_gate_cut.a_q);
      assert (u_gold_cut.b_q == u_gate_cut.b_q);
      assert (u_gold_cut.popped_q == u_gate_cut.popped_q);
      assert (u_gold_cut.minimum_q == u_gate_cut.minimum_q);
      assert (u_gold_cut.grow_q == u_gate_cut.grow_q);
      assert (u_gold_cut.done_q == u_gate_cut.done_q);
      // The reset value of wire_units_q differs. The cut stage reads it at the first-word pop,
      // the wire stage at the start, and both fall within the reservation or its launch.
      assert (u_gold_chan.wire_units_q == u_gate_chan.wire_units_q
              || (!u_gold_chan.reserved_q && !u_gold_chan.launch_q));
    end
  end

endmodule
