// Formal harness: the buffer manager's cell counts match the free pool and the frames it holds.
module fv_cell_conservation
  import tul_pkg::*;
(
    input logic                  clk_i,
    input logic                  open_i,
    input logic [1:0]            open_cells_i,
    input logic [6:0]            tail_bytes_i,
    input logic                  request_i,
    input logic                  commit_i,
    input logic                  abort_i,
    input logic [1:0]            reserve_i,
    input logic [1:0]            reserve_high_i,
    input logic [1:0]            start_i,
    input logic [1:0]            cancel_i,
    input logic [1:0]            ready_i,
    input logic [1:0]            done_i,
    input logic [1:0]            discard_i,
    input logic                  drop_i,
    input logic [ClassWidth-1:0] pick_i
);

  `include "tul_assert.svh"

  localparam int unsigned Classes = 4;
  localparam int unsigned SumWidth = CellCountWidth + 2;

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // BUFFER MANAGER AND ITS TRAFFIC
  alloc_req_t          alloc_req;
  alloc_rsp_t          alloc_rsp;
  row_wr_t             row_wr;
  logic                row_wr_ready;
  commit_t             commit;
  logic                abort;
  cell_count_t         cells_free;
  cell_count_t         cells_held      [Classes];
  head_info_t          head            [Classes];
  chan_reserve_t       chan_reserve    [2];
  logic          [1:0] chan_cancel;
  logic          [1:0] chan_start;
  logic          [1:0] chan_done;
  logic          [1:0] chan_discard;
  logic  [Classes-1:0] head_drop;
  chan_word_t          chan_word       [2];
  logic          [1:0] chan_word_valid;
  logic          [1:0] chan_word_ready;
  class_t              leave_class     [2];
  len_t                leave_length    [2];

  fv_buf_env #(
      .Classes(Classes)
  ) u_env (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .open_i           (open_i),
      .open_cells_i     (open_cells_i),
      .tail_bytes_i     (tail_bytes_i),
      .request_i        (request_i),
      .commit_i         (commit_i),
      .abort_i          (abort_i),
      .reserve_i        (reserve_i),
      .reserve_high_i   (reserve_high_i),
      .start_i          (start_i),
      .cancel_i         (cancel_i),
      .ready_i          (ready_i),
      .done_i           (done_i),
      .discard_i        (discard_i),
      .drop_i           (drop_i),
      .pick_i           (pick_i),
      .alloc_req_o      (alloc_req),
      .alloc_rsp_i      (alloc_rsp),
      .row_wr_o         (row_wr),
      .commit_o         (commit),
      .abort_o          (abort),
      .cells_free_i     (cells_free),
      .head_i           (head),
      .chan_reserve_o   (chan_reserve),
      .chan_cancel_o    (chan_cancel),
      .chan_start_o     (chan_start),
      .chan_done_o      (chan_done),
      .chan_discard_o   (chan_discard),
      .head_drop_o      (head_drop),
      .chan_word_valid_i(chan_word_valid),
      .chan_word_ready_o(chan_word_ready),
      .leave_class_o    (leave_class),
      .leave_length_o   (leave_length)
  );

  tul_buffer_mgr #(
      .Classes(Classes)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .alloc_req_i      (alloc_req),
      .alloc_rsp_o      (alloc_rsp),
      .row_wr_i         (row_wr),
      .row_wr_ready_o   (row_wr_ready),
      .commit_i         (commit),
      .abort_i          (abort),
      .cells_free_o     (cells_free),
      .cells_held_o     (cells_held),
      .head_o           (head),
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

  // REFERENCE COUNTS
  // Cells per class from the port traffic alone: one per request, all of a frame at its abort, its
  // done or discard, and at the cycle its dropped head is handed to the free list.
  cell_count_t ref_held_q[Classes];
  cell_count_t aborted_cells;
  logic [2:0]  open_requested_q;
  class_t      open_class_q;

  function automatic cell_count_t cells_of(len_t length);
    return cell_count_t'((length + len_t'(CellBytes - 1)) >> 7);
  endfunction

  assign aborted_cells = cell_count_t'(open_requested_q);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      open_requested_q <= '0;
      open_class_q     <= '0;
      for (int c = 0; c < Classes; c++) begin
        ref_held_q[c] <= '0;
      end
    end else begin
      if (alloc_req.valid) begin
        open_class_q     <= alloc_req.tclass;
        open_requested_q <= alloc_req.first ? 3'd1 : open_requested_q + 1'b1;
      end
      for (int c = 0; c < Classes; c++) begin
        cell_count_t next;
        next = ref_held_q[c];
        if (alloc_req.valid && alloc_req.tclass == class_t'(c)) begin
          next = next + 1'b1;
        end
        if (abort && open_class_q == class_t'(c)) begin
          next = next - aborted_cells;
        end
        for (int ch = 0; ch < 2; ch++) begin
          if ((chan_done[ch] || chan_discard[ch]) && leave_class[ch] == class_t'(c)) begin
            next = next - cells_of(leave_length[ch]);
          end
        end
        if (dut.drop_return.valid && dut.drop_class == class_t'(c)) begin
          next = next - cells_of(head[c].length);
        end
        ref_held_q[c] <= next;
      end
    end
  end

  // PROPERTIES
  logic [SumWidth-1:0] total;

  always_comb begin
    total = SumWidth'(cells_free);
    for (int c = 0; c < Classes; c++) begin
      total = total + SumWidth'(cells_held[c]);
    end
  end

  // Every class field holds one of the four classes
  always_comb begin
    `TUL_PROVE(u_env.open_class_q < class_t'(Classes))
    for (int s = 0; s < 4; s++) begin
      `TUL_PROVE(dut.record_q[s].tclass < class_t'(Classes))
    end
    for (int s = 0; s < 2; s++) begin
      `TUL_PROVE(dut.g_chan[0].u_chan.frame_q[s].tclass < class_t'(Classes))
      `TUL_PROVE(dut.g_chan[1].u_chan.frame_q[s].tclass < class_t'(Classes))
    end
  end

  always_comb begin
    if (rst_n) begin
      `TUL_PROVE(total == SumWidth'(NumCells))
      `TUL_PROVE(dut.free_q + dut.pending_live == dut.u_free_list.pool_cells)
      for (int c = 0; c < Classes; c++) begin
        `TUL_PROVE(cells_held[c] == ref_held_q[c])
      end
    end
  end

  // REACH
  always_comb begin
    if (rst_n) begin
      cover (abort && dut.aborted.delivered != '0);
      cover (dut.drop_return.valid);
      cover (chan_done != '0);
      cover (chan_discard != '0);
      cover (chan_cancel != '0);
      cover (dut.drop_return.valid && chan_done != '0);
    end
  end

endmodule
