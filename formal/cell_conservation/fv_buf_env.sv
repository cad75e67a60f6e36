// Buffer manager of the proofs with its reset and legal enqueue and transmit traffic.
module fv_buf_env
  import tul_pkg::*;
  import fv_buf_pkg::*;
#(
    parameter int unsigned Classes = 4
) (
    input  logic    clk_i,
    input  choice_t choice_i,
    output logic    rst_no
);

  // RESET
  logic [1:0] reset_q = '0;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_no = reset_q[1];

  // BUFFER MANAGER
  alloc_req_t                  alloc_req;
  alloc_rsp_t                  alloc_rsp;
  row_wr_t                     row_wr;
  logic                        row_wr_ready;
  commit_t                     commit;
  logic                        abort;
  cell_count_t                 cells_free;
  cell_count_t                 cells_held      [Classes];
  head_info_t                  head            [Classes];
  head_info_t                  shaper_head     [Classes];
  chan_reserve_t               chan_reserve    [      2];
  logic          [        1:0] chan_cancel;
  logic          [        1:0] chan_start;
  logic          [        1:0] chan_done;
  logic          [        1:0] chan_discard;
  logic          [Classes-1:0] head_drop;
  chan_word_t                  chan_word       [      2];
  logic          [        1:0] chan_word_valid;
  logic          [        1:0] chan_word_ready;
  class_t                      leave_class     [      2];  // front frame of each channel
  len_t                        leave_length    [      2];

  tul_buffer_mgr #(
      .Classes(Classes)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_no),
      .alloc_req_i      (alloc_req),
      .alloc_rsp_o      (alloc_rsp),
      .row_wr_i         (row_wr),
      .row_wr_ready_o   (row_wr_ready),
      .commit_i         (commit),
      .abort_i          (abort),
      .cells_free_o     (cells_free),
      .cells_held_o     (cells_held),
      .head_o           (head),
      .shaper_head_o    (shaper_head),
      .chan_reserve_i   (chan_reserve),
      .chan_cancel_i    (chan_cancel),
      .chan_start_i     (chan_start),
      .chan_done_i      (chan_done),
      .chan_discard_i   (chan_discard),
      .head_drop_i      (head_drop),
      .chan_word_o      (chan_word),
      .chan_word_valid_o(chan_word_valid),
      .chan_word_ready_i(chan_word_ready)
  );

  localparam int unsigned Cooldown = 3;  // start or cancel until the new head is shown

  // ENQUEUE SIDE
  // One frame is open at a time. Responses to requests of an aborted frame still arrive, oldest
  // first, and are not counted for the next frame.
  logic         open_q;
  class_t       open_class_q;
  logic   [2:0] target_q;
  logic   [2:0] requested_q;
  logic   [2:0] answered_q;
  logic   [2:0] dead_q;
  logic         opening;
  logic         requesting;
  logic         committing;
  logic         aborting;
  logic         answer_live;

  assign opening = !open_q && choice_i.open && choice_i.open_cells != '0 && cells_free != '0;
  assign requesting = open_q && choice_i.request && requested_q != target_q && cells_free != '0 &&
      !choice_i.abort;
  assign committing = open_q && choice_i.commit && requested_q == target_q &&
      answered_q == requested_q;
  assign aborting = open_q && choice_i.abort && !committing;
  assign answer_live = alloc_rsp.valid && dead_q == '0;

  always_comb begin
    alloc_req = '0;
    if (opening) begin
      alloc_req = '{valid: 1'b1, first: 1'b1, tclass: class_t'(choice_i.pick[1:0])};
    end else if (requesting) begin
      alloc_req = '{valid: 1'b1, first: 1'b0, tclass: open_class_q};
    end
    commit.valid = committing;
    commit.length = len_t'({target_q - 1'b1, 7'd0}) + len_t'(choice_i.tail_bytes) + 1'b1;
    abort = aborting;
  end

  assign row_wr = '0;

  always_ff @(posedge clk_i or negedge rst_no) begin
    if (!rst_no) begin
      open_q       <= 1'b0;
      open_class_q <= '0;
      target_q     <= '0;
      requested_q  <= '0;
      answered_q   <= '0;
      dead_q       <= '0;
    end else begin
      if (alloc_rsp.valid && dead_q != '0) begin
        dead_q <= dead_q - 1'b1;
      end
      if (opening) begin
        open_q       <= 1'b1;
        open_class_q <= class_t'(choice_i.pick[1:0]);
        target_q     <= {1'b0, choice_i.open_cells};
        requested_q  <= 3'd1;
        answered_q   <= '0;
      end else begin
        if (requesting) begin
          requested_q <= requested_q + 1'b1;
        end
        if (answer_live) begin
          answered_q <= answered_q + 1'b1;
        end
        if (committing) begin
          open_q <= 1'b0;
        end
        if (aborting) begin
          open_q <= 1'b0;
          dead_q <= dead_q + requested_q - answered_q - 3'(answer_live);
        end
      end
    end
  end

  // TRANSMIT SIDE
  // Channel 0 serves classes 2 and 3, channel 1 classes 0 and 1. Each holds a started frame and a
  // reserved one behind it at most.
  typedef struct packed {
    logic   valid;
    logic   started;
    class_t tclass;
    len_t   length;
    len_t   words;
    len_t   popped;
    logic   drained;
  } slot_t;

  slot_t [1:0][1:0] slot_q;
  slot_t [1:0][1:0] slot_d;
  logic [Classes-1:0][1:0] cooldown_q;
  logic [Classes-1:0][1:0] cooldown_d;
  logic [Classes-1:0] reserved;
  logic [1:0] reserving;
  class_t reserve_class[2];
  logic dropping;

  function automatic len_t words_of(len_t length);
    return (length >> 2) + len_t'(length[1:0] != '0);
  endfunction

  always_comb begin
    reserved = '0;
    for (int ch = 0; ch < 2; ch++) begin
      for (int s = 0; s < 2; s++) begin
        if (slot_q[ch][s].valid && !slot_q[ch][s].started) begin
          reserved[slot_q[ch][s].tclass] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    slot_d = slot_q;
    cooldown_d = cooldown_q;
    for (int c = 0; c < Classes; c++) begin
      if (cooldown_q[c] != '0) begin
        cooldown_d[c] = cooldown_q[c] - 1'b1;
      end
    end

    for (int ch = 0; ch < 2; ch++) begin
      slot_t front;
      slot_t back;
      logic pending;
      logic pending_back;
      head_info_t shown;
      front = slot_q[ch][0];
      back = slot_q[ch][1];
      pending = (front.valid && !front.started) || (back.valid && !back.started);
      pending_back = back.valid && !back.started;

      chan_reserve[ch] = '0;
      chan_start[ch] = 1'b0;
      chan_cancel[ch] = 1'b0;
      chan_done[ch] = 1'b0;
      chan_discard[ch] = 1'b0;
      chan_word_ready[ch] = 1'b0;

      // Done once the last word has gone, discard while words remain
      if (front.valid && front.started && front.drained && choice_i.done[ch]) begin
        chan_done[ch] = 1'b1;
      end else if (front.valid && front.started && !front.drained && choice_i.discard[ch]) begin
        chan_discard[ch] = 1'b1;
      end else if (front.valid && front.started && !front.drained && choice_i.ready[ch]) begin
        chan_word_ready[ch] = 1'b1;
        if (chan_word_valid[ch]) begin
          front.popped  = front.popped + 1'b1;
          front.drained = front.popped == front.words;
        end
      end
      leave_class[ch]  = front.tclass;
      leave_length[ch] = front.length;
      if (chan_done[ch] || chan_discard[ch]) begin
        front = back;
        back = '0;
        pending_back = 1'b0;
      end

      // Start or cancel the reserved frame
      if (pending && choice_i.start[ch]) begin
        chan_start[ch] = 1'b1;
        if (pending_back) begin
          cooldown_d[back.tclass] = 2'(Cooldown);
          back.started = 1'b1;
        end else begin
          cooldown_d[front.tclass] = 2'(Cooldown);
          front.started = 1'b1;
        end
      end else if (pending && choice_i.cancel[ch]) begin
        chan_cancel[ch] = 1'b1;
        if (pending_back) begin
          cooldown_d[back.tclass] = 2'(Cooldown);
          back = '0;
        end else begin
          cooldown_d[front.tclass] = 2'(Cooldown);
          front = back;
          back = '0;
        end
      end

      // New reservation behind a started frame or on an empty channel
      reserve_class[ch] = {1'b0, ch == 0, choice_i.reserve_high[ch]};
      shown = head[reserve_class[ch]];
      reserving[ch] = choice_i.reserve[ch] && !pending && !(front.valid && back.valid) &&
          shown.valid && cooldown_q[reserve_class[ch]] == '0 && !head_drop[reserve_class[ch]];
      if (reserving[ch]) begin
        chan_reserve[ch] = '{valid: 1'b1, tclass: reserve_class[ch]};
        if (!front.valid) begin
          front = '{
              valid: 1'b1,
              started: 1'b0,
              tclass: reserve_class[ch],
              length: shown.length,
              words: words_of(shown.length),
              popped: '0,
              drained: 1'b0
          };
        end else begin
          back = '{
              valid: 1'b1,
              started: 1'b0,
              tclass: reserve_class[ch],
              length: shown.length,
              words: words_of(shown.length),
              popped: '0,
              drained: 1'b0
          };
        end
      end
      slot_d[ch][0] = front;
      slot_d[ch][1] = back;
    end
  end

  // HEAD DROP
  // Only a head that is shown, not reserved and not just started or cancelled, and never in the
  // cycle after another drop
  logic dropped_q;

  assign dropping = choice_i.drop && head[choice_i.pick[1:0]].valid && !reserved[choice_i.pick[1:0]] &&
      cooldown_q[choice_i.pick[1:0]] == '0 && choice_i.pick[ClassWidth-1] == 1'b0 && !dropped_q;

  always_comb begin
    head_drop = '0;
    if (dropping) begin
      head_drop[choice_i.pick[1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_no) begin
    if (!rst_no) begin
      slot_q     <= '0;
      cooldown_q <= '0;
      dropped_q  <= 1'b0;
    end else begin
      slot_q     <= slot_d;
      cooldown_q <= cooldown_d;
      dropped_q  <= dropping;
    end
  end

endmodule
