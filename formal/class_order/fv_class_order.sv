// Formal harness: frames of one class leave the buffer manager in the order they were queued.
module fv_class_order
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
    input logic [ClassWidth-1:0] pick_i,
    input logic                  arm_i
);

  `include "tul_assert.svh"

  localparam int unsigned Classes = 4;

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

  // ORDER
  logic  [Classes-1:0] popped;
  cell_t               head_cell[Classes];

  for (genvar c = 0; c < Classes; c++) begin : g_pop
    assign popped[c] = dut.queue_pop[c];
    assign head_cell[c] = dut.head_cell[c];
  end

  // REACH
  always_comb begin
    if (rst_n) begin
      cover (u_watch.watching_both && u_watch.popped && u_watch.popped_cell == u_watch.second_q);
      cover (u_watch.watching_both && dut.drop_now != '0);
    end
  end

  fv_order_watch #(
      .Classes(Classes)
  ) u_watch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .arm_i       (arm_i),
      .push_i      (dut.queue_push.valid),
      .push_class_i(dut.queue_push.tclass),
      .push_cell_i (dut.queue_push.cell_id),
      .pop_i       (popped),
      .head_cell_i (head_cell)
  );

endmodule
