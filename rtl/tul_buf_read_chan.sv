// Read channel that prefetches the rows of a reserved frame and hands them out one word at a time.
module tul_buf_read_chan
  import tul_pkg::*;
  import tul_buf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONTROL
    input  chan_reserve_t reserve_i,
    input  cell_t         reserve_cell_i,
    input  cell_t         reserve_last_i,
    input  len_t          reserve_length_i,
    input  logic          cancel_i,
    input  logic          start_i,
    input  logic          done_i,
    input  logic          discard_i,         // drop the started frame unsent
    output class_t        start_class_o,
    output read_need_e    need_o,
    output chain_t        return_o,
    output class_t        return_class_o,

    // DATA MEMORY
    output row_req_t row_req_o,
    input  logic     row_gnt_i,
    input  row_t     row_rdata_i,

    // LINK MEMORY
    output link_req_t link_req_o,
    input  logic      link_gnt_i,
    input  cell_t     link_rdata_i,

    // WORD OUTPUT
    output chan_word_t word_o,
    output logic       word_valid_o,
    input  logic       word_ready_i
);

  `include "tul_assert.svh"

  localparam int unsigned Slots = 2;
  localparam int unsigned FifoRows = 2;
  localparam int unsigned FifoPtrWidth = 1;
  localparam int unsigned IdWidth = 2;

  typedef logic [IdWidth-1:0] frame_id_t;

  typedef struct packed {
    logic                      valid;
    logic                      started;
    frame_id_t                 id;
    class_t                    tclass;
    cell_t                     first_cell;
    cell_t                     last_cell;
    frame_cells_t              cells;
    frame_rows_t               rows;
    logic [WordInRowWidth-1:0] last_words_m1;     // words in the final row, minus one
    logic [KeepWidth-1:0]      last_keep;
    frame_rows_t               fetch_rows;        // rows requested so far
    cell_t                     fetch_cell;
    frame_cells_t              fetch_cell_index;
    logic [FifoPtrWidth:0]     fifo_rows;
  } frame_t;

  typedef struct packed {
    frame_id_t                 id;
    logic [WordInRowWidth-1:0] words_m1;
    logic                      last;
    logic [KeepWidth-1:0]      keep;
  } row_meta_t;

  frame_t [Slots-1:0] frame_q;
  frame_t [Slots-1:0] frame_d;
  logic front_q;
  logic front_d;
  frame_id_t next_id_q;
  frame_id_t new_id;  // skips the id of the frame already held

  // FIFO
  row_t fifo_data_q[FifoRows];
  row_meta_t fifo_meta_q[FifoRows];
  logic [FifoPtrWidth-1:0] fifo_rd_q;
  logic [FifoPtrWidth-1:0] fifo_wr_q;
  logic [FifoPtrWidth:0] fifo_count_q;
  logic [FifoPtrWidth:0] fifo_count_d;
  logic [FifoPtrWidth-1:0] fifo_wr_d;
  logic [FifoPtrWidth-1:0] fifo_rd_d;
  logic row_write;
  logic [WordInRowWidth-1:0] word_index_q;
  row_meta_t head_meta;
  logic word_pop;
  logic row_pop;

  // FETCH
  logic fetch_valid;
  logic fetch_slot;
  frame_t target;
  logic [ClassWidth+2*CellWidth+FifoPtrWidth+1:0] unused_target;
  logic crossing;
  cell_t row_cell;
  logic row_want;
  logic row_busy_q;
  row_meta_t row_meta_q;
  row_meta_t row_meta;
  logic row_accept;
  logic row_slot;  // record of the returning row
  logic head_slot;  // record of the row at the FIFO head

  // WALK
  logic next_known_q;
  cell_t next_cell_q;
  frame_id_t next_frame_q;
  logic next_here;
  logic link_busy_q;
  frame_id_t link_frame_q;
  logic link_accept;

  // EVENTS
  logic pending_valid;
  logic pending_slot;
  logic cancel_slot;
  logic slots_full;
  logic cancel;
  logic finish;  // the front frame leaves the channel, sent or discarded
  logic discard_head;  // the FIFO head row belongs to the discarded frame

  function automatic logic [KeepWidth-1:0] keep_of(logic [1:0] tail_bytes);
    unique case (tail_bytes)
      2'd1: return 4'b0001;
      2'd2: return 4'b0011;
      2'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // RESERVED FRAME
  always_comb begin
    pending_valid = 1'b0;
    pending_slot  = front_q;
    if (frame_q[front_q].valid && !frame_q[front_q].started) begin
      pending_valid = 1'b1;
    end else if (frame_q[!front_q].valid && !frame_q[!front_q].started) begin
      pending_valid = 1'b1;
      pending_slot  = !front_q;
    end
  end

  assign cancel_slot = pending_slot;
  assign cancel = cancel_i && pending_valid;
  assign finish = done_i || discard_i;

  assign start_class_o = frame_q[pending_slot].tclass;

  // FETCH TARGET
  always_comb begin
    fetch_valid = 1'b0;
    fetch_slot  = front_q;
    if (frame_q[front_q].valid && frame_q[front_q].fetch_rows != frame_q[front_q].rows) begin
      fetch_valid = 1'b1;
    end else if (frame_q[!front_q].valid &&
                 frame_q[!front_q].fetch_rows != frame_q[!front_q].rows) begin
      fetch_valid = 1'b1;
      fetch_slot  = !front_q;
    end
  end

  assign target = frame_q[fetch_slot];
  assign unused_target = {
    target.valid, target.tclass, target.first_cell, target.last_cell, target.fifo_rows
  };
  assign next_here = next_known_q && next_frame_q == target.id;
  assign crossing = (target.fetch_rows[RowInCellWidth-1:0] == '0) && (target.fetch_rows != '0);
  assign row_cell = crossing ? next_cell_q : target.fetch_cell;

  assign row_want = fetch_valid && (!crossing || next_here) && !cancel_i && !discard_i &&
      ((fifo_count_q + (FifoPtrWidth + 1)'(row_busy_q)) < (FifoPtrWidth + 1)'(FifoRows));

  assign row_req_o.valid = row_want;

  // READ NEED
  always_comb begin
    if (target.started) begin
      need_o = NeedRefill;
    end else if (target.fetch_rows == '0) begin
      need_o = NeedFirst;
    end else begin
      need_o = NeedPrefetch;
    end
  end
  assign row_req_o.addr = {row_cell, target.fetch_rows[RowInCellWidth-1:0]};

  always_comb begin
    row_meta.id       = target.id;
    row_meta.last     = (target.fetch_rows == target.rows - 1'b1);
    row_meta.words_m1 = row_meta.last ? target.last_words_m1 : '1;
    row_meta.keep     = target.last_keep;
  end

  // CHAIN WALK
  assign link_req_o.valid = fetch_valid && !next_here && !link_busy_q && !cancel_i && !discard_i &&
      (target.fetch_cell_index < target.cells - 1'b1);
  assign link_req_o.cell_id = target.fetch_cell;

  // RETURNING READS
  assign row_slot = frame_q[1].valid && frame_q[1].id == row_meta_q.id;
  assign row_accept = row_busy_q && ((frame_q[0].valid && frame_q[0].id == row_meta_q.id) ||
                                     row_slot);
  assign link_accept = link_busy_q && ((frame_q[0].valid && frame_q[0].id == link_frame_q) ||
                                       (frame_q[1].valid && frame_q[1].id == link_frame_q));
  assign head_slot = frame_q[1].valid && frame_q[1].id == head_meta.id;

  // WORD OUTPUT
  assign head_meta = fifo_meta_q[fifo_rd_q];
  assign word_valid_o = (fifo_count_q != '0);
  assign word_o.data = fifo_data_q[fifo_rd_q][word_index_q*DataWidth+:DataWidth];
  assign word_o.last = head_meta.last && (word_index_q == head_meta.words_m1);
  assign word_o.keep = word_o.last ? head_meta.keep : '1;
  assign word_pop = word_valid_o && word_ready_i;
  assign row_pop = word_pop && (word_index_q == head_meta.words_m1);

  // DONE RETURN
  always_comb begin
    return_o.valid = finish;
    return_o.first = frame_q[front_q].first_cell;
    return_o.last  = frame_q[front_q].last_cell;
    return_o.count = frame_q[front_q].cells;
    return_class_o = frame_q[front_q].tclass;
  end

  // FRAME RECORDS
  // Records are rebuilt whole through a temporary because Icarus cannot write a member of an array
  // element picked by a variable.
  always_comb begin
    frame_t [Slots-1:0] kept;
    frame_t fresh;
    logic free_slot;
    len_t words;

    for (int slot = 0; slot < Slots; slot++) begin
      frame_t frame;
      frame = frame_q[slot];

      // Row progress
      if (row_want && row_gnt_i && fetch_slot == 1'(slot)) begin
        frame.fetch_rows = frame.fetch_rows + 1'b1;
        if (crossing) begin
          frame.fetch_cell = next_cell_q;
          frame.fetch_cell_index = frame.fetch_cell_index + 1'b1;
        end
      end
      if (row_accept && row_slot == 1'(slot)) begin
        frame.fifo_rows = frame.fifo_rows + 1'b1;
      end
      if (row_pop && head_slot == 1'(slot)) begin
        frame.fifo_rows = frame.fifo_rows - 1'b1;
      end

      // Done, cancel and start
      if (finish && front_q == 1'(slot)) begin
        frame.valid = 1'b0;
      end
      if (cancel && cancel_slot == 1'(slot)) begin
        frame.valid = 1'b0;
      end
      if (start_i && pending_valid && pending_slot == 1'(slot)) begin
        frame.started = 1'b1;
      end
      kept[slot] = frame;
    end

    front_d = front_q;
    if (finish || (cancel && cancel_slot == front_q)) begin
      front_d = !front_q;
    end

    // New reservation
    slots_full = kept[0].valid && kept[1].valid;
    free_slot = kept[0].valid;
    words = (reserve_length_i >> 2) + len_t'(reserve_length_i[1:0] != '0);
    new_id = next_id_q;
    if (kept[!free_slot].valid && kept[!free_slot].id == next_id_q) begin
      new_id = next_id_q + 1'b1;
    end

    fresh.valid = 1'b1;
    fresh.started = 1'b0;
    fresh.id = new_id;
    fresh.tclass = reserve_i.tclass;
    fresh.first_cell = reserve_cell_i;
    fresh.last_cell = reserve_last_i;
    fresh.cells = frame_cells(reserve_length_i);
    fresh.rows = frame_rows_t'((reserve_length_i + len_t'(RowBytes - 1)) >> 5);
    fresh.last_words_m1 = WordInRowWidth'(words - 1'b1);
    fresh.last_keep = keep_of(reserve_length_i[1:0]);
    fresh.fetch_rows = '0;
    fresh.fetch_cell = reserve_cell_i;
    fresh.fetch_cell_index = '0;
    fresh.fifo_rows = '0;

    if (reserve_i.valid && !slots_full) begin
      kept[free_slot] = fresh;
      if (!kept[!free_slot].valid) begin
        front_d = free_slot;
      end
    end
    frame_d = kept;
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q      <= '0;
      front_q      <= 1'b0;
      next_id_q    <= '0;
      row_busy_q   <= 1'b0;
      row_meta_q   <= '0;
      link_busy_q  <= 1'b0;
      link_frame_q <= '0;
      next_known_q <= 1'b0;
      next_cell_q  <= '0;
      next_frame_q <= '0;
    end else begin
      frame_q <= frame_d;
      front_q <= front_d;
      if (reserve_i.valid && !slots_full) begin
        next_id_q <= new_id + 1'b1;
      end

      row_busy_q <= row_want && row_gnt_i;
      if (row_want && row_gnt_i) begin
        row_meta_q <= row_meta;
      end

      link_busy_q <= link_req_o.valid && link_gnt_i;
      if (link_req_o.valid && link_gnt_i) begin
        link_frame_q <= target.id;
      end

      if (row_want && row_gnt_i && crossing) begin
        next_known_q <= 1'b0;
      end
      if (cancel && next_frame_q == frame_q[cancel_slot].id) begin
        next_known_q <= 1'b0;
      end
      if (discard_i && next_frame_q == frame_q[front_q].id) begin
        next_known_q <= 1'b0;
      end
      if (link_accept && !(cancel && link_frame_q == frame_q[cancel_slot].id) &&
          !(discard_i && link_frame_q == frame_q[front_q].id)) begin
        next_known_q <= 1'b1;
        next_cell_q  <= link_rdata_i;
        next_frame_q <= link_frame_q;
      end
    end
  end

  // ROW FIFO
  // A cancelled frame is always the youngest in the FIFO, so its rows are dropped by winding the
  // write pointer back. A discarded frame is the oldest, so its rows are skipped at the read side.
  assign discard_head = discard_i && (fifo_count_q != '0) && head_meta.id == frame_q[front_q].id;

  always_comb begin
    row_write = row_accept && !(cancel && row_meta_q.id == frame_q[cancel_slot].id) &&
        !(discard_i && row_meta_q.id == frame_q[front_q].id);
    fifo_count_d = fifo_count_q;
    fifo_wr_d = fifo_wr_q;
    fifo_rd_d = fifo_rd_q;
    if (row_pop) begin
      fifo_rd_d = fifo_rd_d + 1'b1;
    end
    if (row_write) begin
      fifo_wr_d = fifo_wr_d + 1'b1;
      fifo_count_d = fifo_count_d + 1'b1;
    end
    if (row_pop) begin
      fifo_count_d = fifo_count_d - 1'b1;
    end
    if (cancel) begin
      fifo_wr_d = fifo_wr_d - FifoPtrWidth'(frame_q[cancel_slot].fifo_rows);
      fifo_count_d = fifo_count_d - frame_q[cancel_slot].fifo_rows;
      if (row_pop && head_meta.id == frame_q[cancel_slot].id) begin
        fifo_wr_d = fifo_wr_d + 1'b1;
        fifo_count_d = fifo_count_d + 1'b1;
      end
    end
    if (discard_i) begin
      fifo_rd_d = fifo_rd_d + FifoPtrWidth'(frame_q[front_q].fifo_rows);
      fifo_count_d = fifo_count_d - frame_q[front_q].fifo_rows;
      if (row_pop && head_meta.id == frame_q[front_q].id) begin
        fifo_rd_d = fifo_rd_d - 1'b1;
        fifo_count_d = fifo_count_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_write) begin
      fifo_data_q[fifo_wr_q] <= row_rdata_i;
      fifo_meta_q[fifo_wr_q] <= row_meta_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
      fifo_count_q <= '0;
      word_index_q <= '0;
    end else begin
      fifo_wr_q    <= fifo_wr_d;
      fifo_count_q <= fifo_count_d;
      fifo_rd_q    <= fifo_rd_d;

      if (discard_head) begin
        word_index_q <= '0;
      end else if (cancel && (fifo_count_q != '0) && head_meta.id == frame_q[cancel_slot].id) begin
        word_index_q <= '0;
      end else if (row_pop) begin
        word_index_q <= '0;
      end else if (word_pop) begin
        word_index_q <= word_index_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
  `TUL_ASSERT_NEVER(ReserveWhilePending, reserve_i.valid && pending_valid && !cancel_i && !start_i,
                    clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ReserveNoSlot, reserve_i.valid && slots_full, clk_i, rst_ni)
  `TUL_ASSERT(CancelPending, cancel_i |-> pending_valid, clk_i, rst_ni)
  `TUL_ASSERT(StartPending, start_i |-> pending_valid, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CancelAndStart, cancel_i && start_i, clk_i, rst_ni)
  `TUL_ASSERT(DoneStarted, done_i |-> frame_q[front_q].valid && frame_q[front_q].started, clk_i,
              rst_ni)
  `TUL_ASSERT(DiscardStarted, discard_i |-> frame_q[front_q].valid && frame_q[front_q].started,
              clk_i, rst_ni)
  `TUL_ASSERT_NEVER(DiscardAndDone, discard_i && done_i, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(DoneLastCell,
                    done_i && frame_q[front_q].fetch_cell != frame_q[front_q].last_cell, clk_i,
                    rst_ni)
  `TUL_ASSERT(DoneFetched, done_i |-> frame_q[front_q].fetch_rows == frame_q[front_q].rows, clk_i,
              rst_ni)
  `TUL_ASSERT(DoneDrained, done_i |-> frame_q[front_q].fifo_rows == '0, clk_i, rst_ni)
  `TUL_ASSERT(FifoBound, fifo_count_q <= (FifoPtrWidth + 1)'(FifoRows), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(FifoOverflow, row_accept && fifo_count_q == (FifoPtrWidth + 1)'(FifoRows),
                    clk_i, rst_ni)
  `TUL_ASSERT(RowPopTracked, row_pop |-> frame_q[head_slot].fifo_rows != '0, clk_i, rst_ni)
  `TUL_ASSERT(RowPopLive,
              row_pop |-> frame_q[head_slot].valid && frame_q[head_slot].id == head_meta.id, clk_i,
              rst_ni)
  `TUL_ASSERT(ReserveLength, reserve_i.valid |-> reserve_length_i != '0, clk_i, rst_ni)

endmodule
