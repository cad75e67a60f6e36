// Formal harness: frames of one class leave the buffer manager in the order they were queued.
module fv_class_order
  import tul_pkg::*;
  import fv_buf_pkg::*;
(
    input logic    clk_i,
    input choice_t choice_i,
    input logic    arm_i
);

  `include "tul_assert.svh"
  `include "fv_buf_harness.svh"

  // ORDER
  logic  [Classes-1:0] popped;
  cell_t               head_cell[Classes];

  for (genvar c = 0; c < Classes; c++) begin : g_pop
    assign popped[c] = u_env.dut.queue_pop[c];
    assign head_cell[c] = u_env.dut.head_cell[c];
  end

  // REACH
  always_comb begin
    if (rst_n) begin
      cover (u_watch.watching_both && u_watch.popped && u_watch.popped_cell == u_watch.second_q);
      cover (u_watch.watching_both && u_env.dut.drop_now != '0);
    end
  end

  fv_order_watch #(
      .Classes(Classes)
  ) u_watch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .arm_i       (arm_i),
      .push_i      (u_env.dut.queue_push.valid),
      .push_class_i(u_env.dut.queue_push.tclass),
      .push_cell_i (u_env.dut.queue_push.cell_id),
      .pop_i       (popped),
      .head_cell_i (head_cell)
  );

endmodule
