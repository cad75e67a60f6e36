// Legal enqueue and transmit-side traffic for the buffer manager, driven by free inputs.
module fv_buf_env
  import tul_pkg::*;
#(
    parameter int unsigned Classes = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // FREE CHOICES
    input logic         open_i,
    input logic [1:0]   open_cells_i,
    input logic [6:0]   tail_bytes_i,
    input logic         request_i,
    input logic         commit_i,
    input logic         abort_i,
    input logic [1:0]   reserve_i,
    input logic [1:0]   reserve_high_i,
    input logic [1:0]   start_i,
    input logic [1:0]   cancel_i,
    input logic [1:0]   ready_i,
    input logic [1:0]   done_i,
    input logic [1:0]   discard_i,
    input logic         drop_i,
    input logic [ClassWidth-1:0] pick_i,

    // BUFFER MANAGER PORTS
    output alloc_req_t          alloc_req_o,
    input  alloc_rsp_t          alloc_rsp_i,
    output row_wr_t             row_wr_o,
    output commit_t             commit_o,
    output logic                abort_o,
    input  cell_count_t         cells_free_i,
    input  head_info_t          head_i           [Classes],
    output chan_reserve_t       chan_reserve_o   [2],
    output logic          [1:0] chan_cancel_o,
    output logic          [1:0] chan_start_o,
    output logic          [1:0] chan_done_o,
    output logic          [1:0] chan_discard_o,
    output logic  [Classes-1:0] head_drop_o,
    input  logic          [1:0] chan_word_valid_i,
    output logic          [1:0] chan_word_ready_o,

    // FRAMES LEAVING A CHANNEL
    output class_t              leave_class_o    [2],
    output len_t                leave_length_o   [2]
);

  localparam int unsigned Cooldown = 3;  // start or cancel until the new head is shown

  // ENQUEUE SIDE
  // One frame is open at a time. Responses to requests of an aborted frame still arrive, oldest
  // first, and are not counted for the next frame.
  logic       open_q;
  class_t     open_class_q;
  logic [2:0] target_q;
  logic [2:0] requested_q;
  logic [2:0] answered_q;
  logic [2:0] dead_q;
  logic       opening;
  logic       requesting;
  logic       committing;
  logic       aborting;
  logic       answer_live;

  assign opening = !open_q && open_i && open_cells_i != '0 && cells_free_i != '0;
  assign requesting = open_q && request_i && requested_q != target_q && cells_free_i != '0 &&
      !abort_i;
  assign committing = open_q && commit_i && requested_q == target_q &&
      answered_q == requested_q;
  assign aborting = open_q && abort_i && !committing;
  assign answer_live = alloc_rsp_i.valid && dead_q == '0;

  always_comb begin
    alloc_req_o = '0;
    if (opening) begin
      alloc_req_o = '{valid: 1'b1, first: 1'b1, tclass: class_t'(pick_i[1:0])};
    end else if (requesting) begin
      alloc_req_o = '{valid: 1'b1, first: 1'b0, tclass: open_class_q};
    end
    commit_o.valid = committing;
    commit_o.length = len_t'({target_q - 1'b1, 7'd0}) + len_t'(tail_bytes_i) + 1'b1;
    abort_o = aborting;
  end

  assign row_wr_o = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_class_q <= '0;
      target_q     <= '0;
      requested_q  <= '0;
      answered_q   <= '0;
      dead_q       <= '0;
    end else begin
      if (alloc_rsp_i.valid && dead_q != '0) begin
        dead_q <= dead_q - 1'b1;
      end
      if (opening) begin
        open_q       <= 1'b1;
        open_class_q <= class_t'(pick_i[1:0]);
        target_q     <= {1'b0, open_cells_i};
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
      head_info_t head;
      front = slot_q[ch][0];
      back = slot_q[ch][1];
      pending = (front.valid && !front.started) || (back.valid && !back.started);
      pending_back = back.valid && !back.started;

      chan_reserve_o[ch] = '0;
      chan_start_o[ch] = 1'b0;
      chan_cancel_o[ch] = 1'b0;
      chan_done_o[ch] = 1'b0;
      chan_discard_o[ch] = 1'b0;
      chan_word_ready_o[ch] = 1'b0;

      // Done once the last word has gone, discard while words remain
      if (front.valid && front.started && front.drained && done_i[ch]) begin
        chan_done_o[ch] = 1'b1;
      end else if (front.valid && front.started && !front.drained && discard_i[ch]) begin
        chan_discard_o[ch] = 1'b1;
      end else if (front.valid && front.started && !front.drained && ready_i[ch]) begin
        chan_word_ready_o[ch] = 1'b1;
        if (chan_word_valid_i[ch]) begin
          front.popped = front.popped + 1'b1;
          front.drained = front.popped == front.words;
        end
      end
      leave_class_o[ch] = front.tclass;
      leave_length_o[ch] = front.length;
      if (chan_done_o[ch] || chan_discard_o[ch]) begin
        front = back;
        back = '0;
        pending_back = 1'b0;
      end

      // Start or cancel the reserved frame
      if (pending && start_i[ch]) begin
        chan_start_o[ch] = 1'b1;
        if (pending_back) begin
          cooldown_d[back.tclass] = 2'(Cooldown);
          back.started = 1'b1;
        end else begin
          cooldown_d[front.tclass] = 2'(Cooldown);
          front.started = 1'b1;
        end
      end else if (pending && cancel_i[ch]) begin
        chan_cancel_o[ch] = 1'b1;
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
      reserve_class[ch] = {1'b0, ch == 0, reserve_high_i[ch]};
      head = head_i[reserve_class[ch]];
      reserving[ch] = reserve_i[ch] && !pending && !(front.valid && back.valid) &&
          head.valid && cooldown_q[reserve_class[ch]] == '0 && !head_drop_o[reserve_class[ch]];
      if (reserving[ch]) begin
        chan_reserve_o[ch] = '{valid: 1'b1, tclass: reserve_class[ch]};
        if (!front.valid) begin
          front = '{valid: 1'b1, started: 1'b0, tclass: reserve_class[ch], length: head.length,
                    words: words_of(head.length), popped: '0, drained: 1'b0};
        end else begin
          back = '{valid: 1'b1, started: 1'b0, tclass: reserve_class[ch], length: head.length,
                   words: words_of(head.length), popped: '0, drained: 1'b0};
        end
      end
      slot_d[ch][0] = front;
      slot_d[ch][1] = back;
    end
  end

  // HEAD DROP
  // Only a head that is shown, not reserved and not just started or cancelled
  assign dropping = drop_i && head_i[pick_i[1:0]].valid && !reserved[pick_i[1:0]] &&
      cooldown_q[pick_i[1:0]] == '0 && pick_i[ClassWidth-1] == 1'b0;

  always_comb begin
    head_drop_o = '0;
    if (dropping) begin
      head_drop_o[pick_i[1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q     <= '0;
      cooldown_q <= '0;
    end else begin
      slot_q     <= slot_d;
      cooldown_q <= cooldown_d;
    end
  end

endmodule
