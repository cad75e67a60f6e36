// Row store of the enqueue: cells in flight, row gathering, row writes and the commit.
module tul_enqueue_rows
  import tul_pkg::*;
  import tul_buf_pkg::row_in_cell_t;
  import tul_buf_pkg::word_in_row_t;
(
    input logic clk_i,
    input logic rst_ni,

    // DECISION STAGE
    input logic                         frame_start_i,
    input logic                         frame_word_i,   // word of a live or starting frame
    input logic                         abort_i,
    input logic                         old_abort_i,    // abort made by a start word
    input logic                         alloc_i,
    input logic                         row_done_i,
    input word_in_row_t                 word_slot_i,
    input row_in_cell_t                 word_row_i,
    input logic                         word_last_i,
    input len_t                         word_length_i,
    input logic         [DataWidth-1:0] word_data_i,

    // BUFFER MANAGER
    input  alloc_rsp_t alloc_rsp_i,
    output row_wr_t    row_wr_o,
    input  logic       row_wr_ready_i,
    output commit_t    commit_o
);

  `include "tul_assert.svh"

  localparam int unsigned WordByteBits = $clog2(WordBytes);
  localparam int unsigned CellWordBits = $clog2(CellBytes / WordBytes);
  localparam int unsigned RowBuffers = 2;
  localparam int unsigned AllocSlots = 8;
  localparam int unsigned AllocSlotWidth = $clog2(AllocSlots);
  localparam int unsigned CellSlots = 4;
  localparam int unsigned CellSlotWidth = $clog2(CellSlots);

  typedef logic [AllocSlotWidth-1:0] alloc_slot_t;
  typedef logic [CellSlotWidth-1:0] cell_slot_t;

  typedef struct packed {
    logic                      new_cell;
    logic [RowInCellWidth-1:0] row;
    logic                      last;
    len_t                      length;
  } row_meta_t;

  // ALLOC RESPONSE TRACKING
  // Responses come back in request order. Those of a frame that was aborted meanwhile are
  // dropped here because the buffer manager has already returned their cells.
  logic        [  AllocSlots-1:0] track_cur_q;
  logic        [  AllocSlots-1:0] track_dead_q;
  alloc_slot_t                    track_head_q;
  alloc_slot_t                    track_tail_q;
  logic        [AllocSlotWidth:0] track_count_q;
  logic                           rsp_cur;
  logic                           rsp_keep;
  logic                           rsp_push_cur;

  assign rsp_cur = track_cur_q[track_head_q];
  assign rsp_keep = alloc_rsp_i.valid && !track_dead_q[track_head_q] && !(rsp_cur && abort_i);
  assign rsp_push_cur = rsp_cur && !frame_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_cur_q   <= '0;
      track_dead_q  <= '0;
      track_head_q  <= '0;
      track_tail_q  <= '0;
      track_count_q <= '0;
    end else begin
      if (abort_i) begin
        track_dead_q <= track_dead_q | track_cur_q;
      end
      if (abort_i || frame_start_i) begin
        track_cur_q <= '0;
      end
      if (alloc_i) begin
        track_cur_q[track_tail_q]  <= 1'b1;
        track_dead_q[track_tail_q] <= 1'b0;
        track_tail_q               <= track_tail_q + 1'b1;
      end
      if (alloc_rsp_i.valid) begin
        track_head_q <= track_head_q + 1'b1;
      end
      track_count_q <= track_count_q + (AllocSlotWidth + 1)'(alloc_i) -
          (AllocSlotWidth + 1)'(alloc_rsp_i.valid);
    end
  end

  // CELLS WAITING FOR THEIR FIRST ROW
  cell_t                       cell_q                                                 [CellSlots];
  logic        [CellSlots-1:0] cell_valid_q;
  logic        [CellSlots-1:0] cell_cur_q;
  cell_slot_t                  cell_head_q;
  cell_slot_t                  cell_tail_q;
  cell_t                       write_cell_q;  // cell of the rows after a cell's first
  logic                        cell_pop;
  int unsigned                 cell_cur_count;
  logic                        cell_all_cur;
  cell_slot_t                  cell_tail_kept;

  always_comb begin
    cell_cur_count = 0;
    for (int i = 0; i < CellSlots; i++) begin
      cell_cur_count += int'(cell_valid_q[i] && cell_cur_q[i]);
    end
  end

  assign cell_all_cur   = (cell_valid_q & ~cell_cur_q) == '0;
  assign cell_tail_kept = abort_i ? cell_tail_q - cell_slot_t'(cell_cur_count) : cell_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q <= '0;
      cell_cur_q   <= '0;
      cell_head_q  <= '0;
      cell_tail_q  <= '0;
      write_cell_q <= '0;
    end else begin
      if (cell_pop) begin
        cell_valid_q[cell_head_q] <= 1'b0;
        cell_head_q               <= cell_head_q + 1'b1;
        write_cell_q              <= cell_q[cell_head_q];
      end

      // The aborted frame owns the newest entries
      if (abort_i) begin
        for (int i = 0; i < CellSlots; i++) begin
          if (cell_cur_q[i]) begin
            cell_valid_q[i] <= 1'b0;
          end
        end
        if (cell_all_cur) begin
          cell_head_q <= cell_tail_kept;
        end
      end
      if (abort_i || frame_start_i) begin
        cell_cur_q <= '0;
      end

      if (rsp_keep) begin
        cell_valid_q[cell_tail_kept] <= 1'b1;
        cell_cur_q[cell_tail_kept]   <= rsp_push_cur;
      end
      cell_tail_q <= cell_tail_kept + cell_slot_t'(rsp_keep);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_keep) begin
      cell_q[cell_tail_kept] <= alloc_rsp_i.cell_id;
    end
  end

  // ROW BUFFERS
  // One row gathers words while the other waits for its cell. The data RAM takes a write in the
  // cycle it is offered, so a full row followed by a one-word last row leaves the first buffer
  // free for the next frame.
  row_t row_data_q[RowBuffers];
  row_meta_t row_meta_q[RowBuffers];
  row_meta_t gather_meta;
  logic [RowBuffers-1:0] row_full_q;
  logic [RowBuffers-1:0] row_cur_q;  // row of the frame now at the decision stage
  logic head_q;
  logic tail_q;
  row_meta_t head_meta;
  logic head_cell_ready;
  logic row_accept;
  logic [RowBuffers-1:0] row_cur;
  logic row_all_cur;
  logic tail_kept;
  logic gather_index;

  assign row_cur = row_full_q & row_cur_q;
  assign row_all_cur = row_cur == row_full_q;

  // An abort winds the tail back over the rows of the aborted frame
  assign tail_kept = abort_i && ^row_cur ? !tail_q : tail_q;

  // Only the abort by a start word can meet a stored word, so the data path avoids the grant.
  assign gather_index = old_abort_i && ^row_cur ? !tail_q : tail_q;

  assign head_meta = row_meta_q[head_q];
  assign head_cell_ready = !head_meta.new_cell || cell_valid_q[cell_head_q];
  assign cell_pop = row_accept && head_meta.new_cell;

  always_comb begin
    row_wr_o         = '0;
    row_wr_o.valid   = row_full_q[head_q] && head_cell_ready;
    row_wr_o.cell_id = head_meta.new_cell ? cell_q[cell_head_q] : write_cell_q;
    row_wr_o.row     = head_meta.row;
    row_wr_o.data    = row_data_q[head_q];
  end

  assign row_accept = row_wr_o.valid && row_wr_ready_i;

  always_comb begin
    gather_meta          = '0;
    gather_meta.new_cell = word_row_i == '0;
    gather_meta.row      = word_row_i;
    gather_meta.last     = word_last_i;
    gather_meta.length   = word_length_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RowBuffers; i++) begin
        row_meta_q[i] <= '0;
      end
      row_full_q <= '0;
      row_cur_q  <= '0;
      head_q     <= 1'b0;
      tail_q     <= 1'b0;
    end else begin
      if (row_accept) begin
        row_full_q[head_q] <= 1'b0;
        head_q             <= !head_q;
      end

      // The aborted frame owns the newest rows, and a write of one of them is withdrawn
      if (abort_i) begin
        for (int i = 0; i < RowBuffers; i++) begin
          if (row_cur_q[i]) begin
            row_full_q[i] <= 1'b0;
          end
        end
        if (row_all_cur) begin
          head_q <= tail_kept;
        end
      end
      if (abort_i || frame_start_i) begin
        row_cur_q <= '0;
      end

      if (row_done_i) begin
        row_full_q[gather_index] <= 1'b1;
        row_cur_q[gather_index]  <= 1'b1;
        row_meta_q[gather_index] <= gather_meta;
        tail_q                   <= !gather_index;
      end else begin
        tail_q <= tail_kept;
      end
    end
  end

  // Words of a dropped frame land in the gathering row too, which is simply abandoned.
  always_ff @(posedge clk_i) begin
    if (frame_word_i) begin
      row_data_q[gather_index][word_slot_i*DataWidth+:DataWidth] <= word_data_i;
    end
  end

  // COMMIT
  commit_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else begin
      commit_q.valid  <= row_accept && head_meta.last;
      commit_q.length <= head_meta.length;
    end
  end

  assign commit_o = commit_q;

  // ASSERTIONS
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RowInCellWidth-1:0] commit_row;
  len_t                      commit_last_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  assign commit_last_byte = commit_o.length - 1'b1;
  assign commit_row = commit_last_byte[CellWordBits+WordByteBits-1-:RowInCellWidth];

  `TUL_ASSERT(RowWriteTaken, row_wr_o.valid |-> row_wr_ready_i, clk_i, rst_ni)
  `TUL_ASSERT(CommitAfterLastRow, commit_o.valid |-> $past(row_wr_o.valid && row_wr_ready_i)
                                  && $past(row_wr_o.row) == commit_row, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(AllocTrackOverflow,
                    alloc_i && track_count_q == (AllocSlotWidth + 1)'(AllocSlots), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ResponseWithoutRequest, alloc_rsp_i.valid && track_count_q == '0, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CellSlotsOverflow, rsp_keep && cell_valid_q[cell_tail_kept] && !cell_pop,
                    clk_i, rst_ni)
  `TUL_ASSERT_NEVER(RowRingOverflow, frame_word_i && row_full_q[gather_index] && !old_abort_i,
                    clk_i, rst_ni)

endmodule
