// Cell buffer of the egress scheduler: allocation, class queues and the two read channels.
module tul_buffer_mgr
  import tul_pkg::*;
  import tul_buf_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    // ENQUEUE
    input  alloc_req_t alloc_req_i,
    output alloc_rsp_t alloc_rsp_o,
    input  row_wr_t    row_wr_i,
    output logic       row_wr_ready_o,
    input  commit_t    commit_i,
    input  logic       abort_i,

    // OCCUPANCY
    output cell_count_t cells_free_o,
    output cell_count_t cells_held_o [Classes],
    output head_info_t  head_o       [Classes],
    output head_info_t  shaper_head_o[Classes],

    // READ CHANNELS
    input chan_reserve_t chan_reserve_i[2],
    input logic [1:0] chan_cancel_i,
    input logic [1:0] chan_start_i,
    input logic [1:0] chan_done_i,
    input logic [1:0] chan_discard_i,  // end a started frame unsent, return its chain
    input logic [Classes-1:0] head_drop_i,  // remove an unreserved head frame unread
    output chan_word_t chan_word_o[2],
    output logic [1:0] chan_word_valid_o,
    input logic [1:0] chan_word_ready_i
);

  `include "tul_assert.svh"

  localparam int unsigned Records = 4;
  localparam int unsigned RecordPtrWidth = 2;
  localparam int unsigned OpenMax = 2;
  localparam int unsigned OpenCountWidth = 2;
  localparam int unsigned PendingDepth = 4;
  localparam int unsigned PendingPtrWidth = 2;
  localparam int unsigned ChainPorts = 4;  // both channels and both drop ports
  localparam int unsigned ReturnPorts = ChainPorts + 1;  // the abort, then the chain ports
  localparam int unsigned MaxFrameCells = 16;  // a 2044-byte frame
  localparam int unsigned ClassIndexWidth = (Classes > 1) ? $clog2(Classes) : 1;

  typedef logic [RecordPtrWidth-1:0] record_ptr_t;
  typedef logic [OpenCountWidth-1:0] open_count_t;

  // Frame on the enqueue side, from its first cell request to its commit or abort
  typedef struct packed {
    class_t       tclass;
    frame_cells_t requested;
    frame_cells_t delivered;
    cell_t        first;
    cell_t        last;
  } record_t;

  // RECORDS
  record_t [Records-1:0] record_q;
  record_t [Records-1:0] record_d;
  record_ptr_t [OpenMax-1:0] open_slot_q;  // oldest first
  record_ptr_t [OpenMax-1:0] open_slot_d;
  open_count_t open_count_q;
  open_count_t open_count_d;
  open_count_t open_left;
  logic [Records-1:0] slot_busy;
  record_ptr_t spare_slot;
  record_ptr_t oldest_slot;
  record_ptr_t newest_slot;
  record_ptr_t request_slot;
  logic opening;
  class_t commit_class;
  cell_t commit_cell;
  cell_t commit_last;
  record_t aborted;

  // PENDING REQUESTS
  record_ptr_t pending_q[PendingDepth];
  logic [PendingDepth-1:0] pending_dead_q;  // request of an aborted frame
  logic [PendingPtrWidth-1:0] pending_rd_q;
  logic [PendingPtrWidth-1:0] pending_wr_q;
  logic [PendingPtrWidth:0] pending_count_q;
  logic [PendingPtrWidth:0] pending_age_q;
  logic pending_any;
  logic serve_valid;
  record_ptr_t serve_slot;
  logic serve;
  logic serve_discard;
  logic serve_take;
  logic pending_push;
  logic pending_pop;

  // FREE LIST
  logic free_cell_valid;
  cell_t free_cell;
  logic chain_wr;
  cell_t chain_from;
  chain_t returns[ChainPorts];
  chain_t abort_return;
  link_req_t link_req[2];
  logic link_gnt[2];
  cell_t link_rdata;

  // OCCUPANCY
  cell_count_t free_q;
  cell_count_t free_d;
  cell_count_t held_q[Classes];
  cell_count_t held_d[Classes];
  alloc_rsp_t alloc_rsp_q;

  // CLASS QUEUES
  queue_push_t queue_push;
  logic queue_pop[Classes];
  head_info_t queue_head[Classes];
  cell_t head_cell[Classes];
  cell_t head_last[Classes];
  logic pop_ready[Classes];
  logic refill_read[Classes];
  logic refill_first[Classes];
  logic behind[Classes];

  // HEAD DROP
  logic [Classes-1:0] drop_pending_q;
  logic [Classes-1:0] drop_pending_d;
  logic [Classes-1:0] drop_returned_q;  // chain of the pending drop is back in the free list
  logic [Classes-1:0] drop_returned_d;
  logic [Classes-1:0] drop_request;
  logic [Classes-1:0] drop_grant;
  logic [Classes-1:0] drop_read;  // pending drop whose descriptor was read in the last cycle
  chain_t drop_read_return;
  class_t drop_read_class;
  logic [Classes-1:0] drop_popped_q;  // the last pop of the class was a head drop
  logic [Classes-1:0] start_pop;
  logic [Classes-1:0] drop_now;
  logic drop_valid;
  logic [ClassIndexWidth-1:0] drop_index;
  chain_t drop_return;
  class_t drop_class;

  // CHANNELS
  class_t start_class[2];
  head_info_t [Classes-1:0] heads;
  chan_reserve_t [1:0] reserves;
  class_t reserve_class[2];
  cell_t reserve_cell[2];
  cell_t reserve_last[2];
  len_t reserve_length[2];
  read_need_e read_need[2];
  chain_t chan_return[2];
  chain_t [1:0] done_return;
  class_t chan_return_class[2];
  row_req_t read_req[2];
  logic read_gnt[2];
  row_t read_rdata;

  // OPEN FRAMES
  // A commit closes the oldest open frame and an abort the newest one opened before this cycle.
  // The enqueue commits only after the last row write, so the next frame can be aborted first.
  assign opening = alloc_req_i.valid && alloc_req_i.first;
  assign oldest_slot = open_slot_q[0];
  assign newest_slot = (open_count_q == open_count_t'(OpenMax)) ? open_slot_q[1] : open_slot_q[0];

  always_comb begin
    slot_busy = '0;
    if (open_count_q != '0) begin
      slot_busy[open_slot_q[0]] = 1'b1;
    end
    if (open_count_q == open_count_t'(OpenMax)) begin
      slot_busy[open_slot_q[1]] = 1'b1;
    end

    spare_slot = '0;
    for (int s = Records - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        spare_slot = record_ptr_t'(s);
      end
    end
  end

  always_comb begin
    open_slot_d = open_slot_q;
    open_left   = open_count_q;
    if (commit_i.valid) begin
      open_slot_d[0] = open_slot_q[1];
      open_left = open_left - 1'b1;
    end
    if (abort_i) begin
      open_left = open_left - 1'b1;
    end

    open_count_d = open_left;
    if (opening) begin
      if (open_left == '0) begin
        open_slot_d[0] = spare_slot;
      end else begin
        open_slot_d[1] = spare_slot;
      end
      open_count_d = open_left + 1'b1;
    end
  end

  // ALLOCATION SERVICE
  // Waiting requests are served oldest first, and a request that finds none waiting is served in
  // its own cycle. Waiting requests of an aborted frame are answered without taking a cell.
  assign request_slot = alloc_req_i.first ? spare_slot : newest_slot;
  assign pending_any  = pending_count_q != '0;

  always_comb begin
    serve_valid = pending_any || alloc_req_i.valid;
    serve_slot = pending_any ? pending_q[pending_rd_q] : request_slot;
    serve_discard = pending_any && pending_dead_q[pending_rd_q];
    serve_take = serve_valid && !serve_discard && free_cell_valid;
    serve = serve_discard || serve_take;
    pending_pop = serve && pending_any;
    pending_push = alloc_req_i.valid && (pending_any || !serve);
  end

  // RECORD UPDATE
  always_comb begin
    record_t opened;
    record_t grown;
    record_t served;
    opened.tclass = alloc_req_i.tclass;
    opened.requested = frame_cells_t'(1);
    opened.delivered = '0;
    opened.first = '0;
    opened.last = '0;

    grown = record_q[request_slot];
    grown.requested = grown.requested + 1'b1;

    record_d = record_q;
    if (alloc_req_i.valid) begin
      if (alloc_req_i.first) begin
        record_d[request_slot] = opened;
      end else begin
        record_d[request_slot] = grown;
      end
    end

    chain_wr = 1'b0;
    chain_from = '0;
    served = record_d[serve_slot];
    if (serve_take) begin
      if (served.delivered == '0) begin
        served.first = free_cell;
      end else begin
        chain_wr   = 1'b1;
        chain_from = served.last;
      end
      served.last = free_cell;
      served.delivered = served.delivered + 1'b1;
      record_d[serve_slot] = served;
    end

    // A new frame always takes a spare slot, so neither read sees it
    commit_class = record_d[oldest_slot].tclass;
    commit_cell = record_d[oldest_slot].first;
    commit_last = record_d[oldest_slot].last;
    aborted = record_d[newest_slot];
  end

  // COMMIT AND ABORT
  always_comb begin
    queue_push.valid = commit_i.valid;
    queue_push.tclass = commit_class;
    queue_push.cell_id = commit_cell;
    queue_push.last_cell = commit_last;
    queue_push.length = commit_i.length;

    abort_return.valid = abort_i && (aborted.delivered != '0);
    abort_return.first = aborted.first;
    abort_return.last = aborted.last;
    abort_return.count = aborted.delivered;
    returns[0] = chan_return[0];
    returns[1] = chan_return[1];
    returns[2] = drop_return;
    returns[3] = drop_read_return;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q     <= '0;
      open_slot_q  <= '0;
      open_count_q <= '0;
    end else begin
      record_q     <= record_d;
      open_count_q <= open_count_d;
      open_slot_q  <= open_slot_d;
    end
  end

  // PENDING REQUEST QUEUE
  always_ff @(posedge clk_i) begin
    if (pending_push) begin
      pending_q[pending_wr_q] <= request_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_dead_q  <= '0;
      pending_rd_q    <= '0;
      pending_wr_q    <= '0;
      pending_count_q <= '0;
      pending_age_q   <= '0;
      alloc_rsp_q     <= '0;
    end else begin
      // Slots of open frames differ, so a match on the aborted slot is one of its requests or a
      // stale entry that the next push rewrites.
      for (int i = 0; i < PendingDepth; i++) begin
        if (abort_i && pending_q[i] == newest_slot) begin
          pending_dead_q[i] <= 1'b1;
        end
      end
      if (pending_push) begin
        pending_dead_q[pending_wr_q] <= 1'b0;
      end

      if (pending_push) begin
        pending_wr_q <= pending_wr_q + 1'b1;
      end
      if (pending_pop) begin
        pending_rd_q <= pending_rd_q + 1'b1;
      end
      pending_count_q <= pending_count_q + (PendingPtrWidth + 1)'(pending_push) -
          (PendingPtrWidth + 1)'(pending_pop);
      if (pending_any && !pending_pop) begin
        pending_age_q <= pending_age_q + 1'b1;
      end else begin
        pending_age_q <= '0;
      end
      alloc_rsp_q.valid   <= serve;
      alloc_rsp_q.cell_id <= serve_take ? free_cell : '0;
    end
  end

  assign alloc_rsp_o = alloc_rsp_q;

  // FREE CELL POOL
  tul_buf_free_list #(
      .Returns(ChainPorts),
      .Readers(2)
  ) u_free_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (serve_take),
      .cell_valid_o(free_cell_valid),
      .cell_o      (free_cell),
      .chain_wr_i  (chain_wr),
      .chain_from_i(chain_from),
      .chain_to_i  (free_cell),
      .abort_i     (abort_return),
      .return_i    (returns),
      .link_req_i  (link_req),
      .link_gnt_o  (link_gnt),
      .link_rdata_o(link_rdata)
  );

  // OCCUPANCY COUNTERS
  assign done_return[0] = chan_return[0];
  assign done_return[1] = chan_return[1];

  // The returns of a cycle are summed per class first, so each count takes a single add.
  localparam int unsigned ReturnSumWidth = FrameCellsWidth + 2;

  typedef logic [ReturnSumWidth-1:0] return_sum_t;

  return_sum_t return_cells[ReturnPorts];
  class_t      return_class[ReturnPorts];

  always_comb begin
    return_cells[0] = abort_i ? return_sum_t'(aborted.requested) : '0;
    return_class[0] = aborted.tclass;
    for (int unsigned ch = 0; ch < 2; ch++) begin
      return_cells[1+ch] = done_return[ch].valid ? return_sum_t'(done_return[ch].count) : '0;
      return_class[1+ch] = chan_return_class[ch];
    end
    return_cells[3] = drop_return.valid ? return_sum_t'(drop_return.count) : '0;
    return_class[3] = drop_class;
    return_cells[4] = drop_read_return.valid ? return_sum_t'(drop_read_return.count) : '0;
    return_class[4] = drop_read_class;
  end

  always_comb begin
    return_sum_t returned_all;
    returned_all = '0;
    for (int unsigned port = 0; port < ReturnPorts; port++) begin
      returned_all = returned_all + return_cells[port];
    end
    free_d = free_q + cell_count_t'(returned_all) - cell_count_t'(alloc_req_i.valid);

    for (int unsigned c = 0; c < Classes; c++) begin
      return_sum_t returned;
      returned = '0;
      for (int unsigned port = 0; port < ReturnPorts; port++) begin
        returned = returned + (return_class[port] == class_t'(c) ? return_cells[port] : '0);
      end
      held_d[c] = held_q[c] - cell_count_t'(returned) +
          cell_count_t'(alloc_req_i.valid && alloc_req_i.tclass == class_t'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= cell_count_t'(NumCells);
      for (int unsigned c = 0; c < Classes; c++) begin
        held_q[c] <= '0;
      end
    end else begin
      free_q <= free_d;
      for (int unsigned c = 0; c < Classes; c++) begin
        held_q[c] <= held_d[c];
      end
    end
  end

  assign cells_free_o = free_q;
  for (genvar c = 0; c < Classes; c++) begin : g_held
    assign cells_held_o[c] = held_q[c];
  end

  // HEAD DROP
  // The chain of a dropped head goes back as soon as the frame behind it is known or being read,
  // and the frame leaves its queue once its chain is back and that frame is known. A drop whose
  // descriptor was read in the last cycle has a return port of its own, so it never waits for
  // another drop. The others take turns from the class after the last one. The free list takes
  // every return in the cycle it is offered.
  // A returned cell can be handed out while its head still waits in the queue. Its descriptor has
  // been read by then, which is why no chain goes back before that read (DropCellKept).
  for (genvar c = 0; c < Classes; c++) begin : g_drop_return
    assign drop_read[c] = drop_pending_q[c] && !drop_returned_q[c] && refill_read[c];
    assign drop_request[c] = drop_pending_q[c] && !drop_returned_q[c] && !refill_read[c] &&
        pop_ready[c];
  end

  tul_rr_arbiter #(
      .Requesters(Classes)
  ) u_drop_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(drop_request),
      .enable_i (1'b1),
      .grant_o  (drop_grant),
      .valid_o  (drop_valid),
      .index_o  (drop_index)
  );

  for (genvar c = 0; c < Classes; c++) begin : g_drop_pop
    assign drop_now[c] = drop_pending_q[c] && (drop_returned_q[c] || drop_grant[c]) && pop_ready[c];
  end

  assign drop_class = class_t'(drop_index);
  assign drop_pending_d = (drop_pending_q | head_drop_i) & ~drop_now;
  assign drop_returned_d = (drop_returned_q | drop_grant | drop_read) & ~drop_now;

  assign drop_return = head_chain(
      drop_valid, head_cell[drop_class], head_last[drop_class], heads[drop_class].length
  );

  // Refill reads are one at a time, so at most one class is set here
  always_comb begin
    drop_read_class = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      if (drop_read[c]) begin
        drop_read_class = class_t'(c);
      end
    end
  end

  assign drop_read_return = head_chain(
      drop_read != '0,
      head_cell[drop_read_class],
      head_last[drop_read_class],
      heads[drop_read_class].length
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pending_q  <= '0;
      drop_returned_q <= '0;
      drop_popped_q   <= '0;
    end else begin
      drop_pending_q  <= drop_pending_d;
      drop_returned_q <= drop_returned_d;
      drop_popped_q   <= (drop_popped_q | drop_now) & ~start_pop;
    end
  end

  // REFILL ORDER
  // The frame after the head is read first for a class whose last pop was a start, so the start
  // bound holds whatever the drops do, and for a class whose new head is being dropped, which
  // cannot leave before that frame is known. A class that only dropped waits for the others.
  for (genvar c = 0; c < Classes; c++) begin : g_refill_first
    assign refill_first[c] = !drop_popped_q[c] || drop_pending_q[c] || head_drop_i[c];
  end

  // CLASS QUEUES
  for (genvar c = 0; c < Classes; c++) begin : g_pop
    assign start_pop[c] = (chan_start_i[0] && start_class[0] == class_t'(c)) ||
                          (chan_start_i[1] && start_class[1] == class_t'(c));
    assign queue_pop[c] = start_pop[c] || drop_now[c];
    head_info_t queued;
    assign queued = queue_head[c];
    assign head_o[c] = {queued.valid && !drop_pending_q[c], queued.length};
    assign shaper_head_o[c] = {queued.valid && (!drop_pending_q[c] || behind[c]), queued.length};
  end

  tul_buf_class_queues #(
      .Classes(Classes)
  ) u_class_queues (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (queue_push),
      .pop_i        (queue_pop),
      .first_i      (refill_first),
      .head_o       (queue_head),
      .head_cell_o  (head_cell),
      .head_last_o  (head_last),
      .pop_ready_o  (pop_ready),
      .behind_o     (behind),
      .refill_read_o(refill_read)
  );

  // READ CHANNELS
  for (genvar c = 0; c < Classes; c++) begin : g_head_copy
    assign heads[c] = queue_head[c];
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_reserve
    assign reserves[ch]       = chan_reserve_i[ch];
    assign reserve_class[ch]  = reserves[ch].tclass;
    assign reserve_cell[ch]   = head_cell[reserve_class[ch]];
    assign reserve_last[ch]   = head_last[reserve_class[ch]];
    assign reserve_length[ch] = heads[reserve_class[ch]].length;
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_chan
    tul_buf_read_chan u_chan (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .reserve_i       (chan_reserve_i[ch]),
        .reserve_cell_i  (reserve_cell[ch]),
        .reserve_last_i  (reserve_last[ch]),
        .reserve_length_i(reserve_length[ch]),
        .cancel_i        (chan_cancel_i[ch]),
        .start_i         (chan_start_i[ch]),
        .done_i          (chan_done_i[ch]),
        .discard_i       (chan_discard_i[ch]),
        .start_class_o   (start_class[ch]),
        .need_o          (read_need[ch]),
        .return_o        (chan_return[ch]),
        .return_class_o  (chan_return_class[ch]),
        .row_req_o       (read_req[ch]),
        .row_gnt_i       (read_gnt[ch]),
        .row_rdata_i     (read_rdata),
        .link_req_o      (link_req[ch]),
        .link_gnt_i      (link_gnt[ch]),
        .link_rdata_i    (link_rdata),
        .word_o          (chan_word_o[ch]),
        .word_valid_o    (chan_word_valid_o[ch]),
        .word_ready_i    (chan_word_ready_i[ch])
    );
  end

  tul_buf_ram_arb u_ram_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .row_wr_i      (row_wr_i),
      .row_wr_ready_o(row_wr_ready_o),
      .read_req_i    (read_req),
      .read_need_i   (read_need),
      .read_gnt_o    (read_gnt),
      .read_rdata_o  (read_rdata)
  );

  // ASSERTIONS
  logic [CellCountWidth+ClassWidth:0] cells_total;
  frame_cells_t commit_requested;
  frame_cells_t commit_delivered;

  assign commit_requested = record_d[oldest_slot].requested;
  assign commit_delivered = record_d[oldest_slot].delivered;

  always_comb begin
    cells_total = (CellCountWidth + ClassWidth + 1)'(free_q);
    for (int unsigned c = 0; c < Classes; c++) begin
      cells_total = cells_total + (CellCountWidth + ClassWidth + 1)'(held_q[c]);
    end
  end

  `TUL_ASSERT(Conservation, cells_total == (CellCountWidth + ClassWidth + 1)'(NumCells), clk_i,
              rst_ni)

  // The pool holds exactly the free cells plus one for each live request not yet served
  cell_count_t pending_live;

  always_comb begin
    pending_live = '0;
    for (int unsigned i = 0; i < PendingDepth; i++) begin
      if ((PendingPtrWidth + 1)'(i) < pending_count_q &&
          !pending_dead_q[pending_rd_q+PendingPtrWidth'(i)]) begin
        pending_live = pending_live + 1'b1;
      end
    end
  end

  `TUL_ASSERT(FreePool, free_q + pending_live == u_free_list.pool_cells, clk_i, rst_ni)
  `TUL_ASSERT(AllocNeedsCell, alloc_req_i.valid |-> free_q != '0, clk_i, rst_ni)
  `TUL_ASSERT(AllocFirstOpen, alloc_req_i.valid && !alloc_req_i.first |-> open_count_q != '0,
              clk_i, rst_ni)
  `TUL_ASSERT_NEVER(AllocIntoAbort, alloc_req_i.valid && !alloc_req_i.first && abort_i, clk_i,
                    rst_ni)
  `TUL_ASSERT(OpenBound, open_count_q <= open_count_t'(OpenMax), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(OpenOverflow, opening && open_left == open_count_t'(OpenMax), clk_i, rst_ni)
  `TUL_ASSERT(CloseOpen, commit_i.valid || abort_i |-> open_count_q != '0, clk_i, rst_ni)
  `TUL_ASSERT(CommitAndAbort, commit_i.valid && abort_i |-> open_count_q == open_count_t'(OpenMax),
              clk_i, rst_ni)
  `TUL_ASSERT(CommitDelivered, commit_i.valid |-> commit_delivered == commit_requested, clk_i,
              rst_ni)
  `TUL_ASSERT(
      CommitLength,
      commit_i.valid |-> (commit_i.length + len_t'(CellBytes - 1)) >> 7 == len_t'(commit_requested),
      clk_i, rst_ni)
  `TUL_ASSERT(
      FrameCells,
      alloc_req_i.valid |-> record_d[request_slot].requested <= frame_cells_t'(MaxFrameCells),
      clk_i, rst_ni)
  `TUL_ASSERT_NEVER(
      PendingOverflow,
      pending_push && !pending_pop && pending_count_q == (PendingPtrWidth + 1)'(PendingDepth),
      clk_i, rst_ni)
  `TUL_ASSERT(PendingLive,
              pending_any && !pending_dead_q[pending_rd_q] |-> slot_busy[pending_q[pending_rd_q]],
              clk_i, rst_ni)
  `TUL_ASSERT(AllocLatency, pending_age_q <= (PendingPtrWidth + 1)'(3), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(StartSameClass, chan_start_i == 2'b11 && start_class[0] == start_class[1],
                    clk_i, rst_ni)
  `TUL_ASSERT(ReserveHead, chan_reserve_i[0].valid |-> head_o[chan_reserve_i[0].tclass].valid,
              clk_i, rst_ni)
  `TUL_ASSERT(ReserveHeadPreempt,
              chan_reserve_i[1].valid |-> head_o[chan_reserve_i[1].tclass].valid, clk_i, rst_ni)

  for (genvar c = 0; c < Classes; c++) begin : g_drop_check
    `TUL_ASSERT(DropQueued, head_drop_i[c] |-> head_o[c].valid, clk_i, rst_ni)
    `TUL_ASSERT_NEVER(DropReserved,
                      drop_now[c] && ((chan_reserve_i[0].valid && chan_reserve_i[0].tclass == class_t'(c)) ||
                                      (chan_reserve_i[1].valid && chan_reserve_i[1].tclass == class_t'(c)) ||
                                      (chan_start_i[0] && start_class[0] == class_t'(c)) ||
                                      (chan_start_i[1] && start_class[1] == class_t'(c))),
                      clk_i, rst_ni)
  end
  `TUL_ASSERT_NEVER(DropTwice, |(head_drop_i & drop_pending_q), clk_i, rst_ni)

  // Drop bounds, counted from the first cycle a drop is pending
  localparam int unsigned DropReturnMax = 9;  // cycles to the chain return
  localparam int unsigned DropLeaveMax = 9;  // cycles to the pop
  localparam int unsigned DropWaitWidth = 4;

  logic [DropWaitWidth-1:0] drop_wait_q[Classes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Classes; c++) begin
        drop_wait_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < Classes; c++) begin
        if (!drop_pending_q[c] || drop_now[c]) begin
          drop_wait_q[c] <= '0;
        end else if (drop_wait_q[c] != '1) begin
          drop_wait_q[c] <= drop_wait_q[c] + 1'b1;
        end
      end
    end
  end

  `TUL_ASSERT(DropReadOne, $onehot0(drop_read), clk_i, rst_ni)

  for (genvar c = 0; c < Classes; c++) begin : g_drop_bound
    `TUL_ASSERT(DropReturnWait,
                drop_pending_q[c] && !drop_returned_q[c] |->
                drop_wait_q[c] <= DropWaitWidth'(DropReturnMax),
                clk_i, rst_ni)
    `TUL_ASSERT(DropLeaveWait, drop_pending_q[c] |-> drop_wait_q[c] <= DropWaitWidth'(DropLeaveMax),
                clk_i, rst_ni)
    `TUL_ASSERT_NEVER(DropCellKept,
                      u_class_queues.desc_write && drop_returned_q[c] &&
                      u_class_queues.desc_write_addr == head_cell[c],
                      clk_i, rst_ni)
  end

endmodule
