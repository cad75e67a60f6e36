// Formal harness: the buffer manager's cell counts match the free pool and the frames it holds.
module fv_cell_conservation
  import tul_pkg::*;
  import fv_buf_pkg::*;
(
    input logic    clk_i,
    input choice_t choice_i
);

  `include "tul_assert.svh"
  `include "fv_buf_harness.svh"

  localparam int unsigned SumWidth = CellCountWidth + 2;

  // REFERENCE COUNTS
  // Cells per class from the port traffic alone: one per request, all of a frame at its abort, its
  // done or discard, and at the cycle its dropped head is handed to the free list.
  cell_count_t       ref_held_q       [Classes];
  cell_count_t       aborted_cells;
  logic        [2:0] open_requested_q;
  class_t            open_class_q;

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
      if (u_env.alloc_req.valid) begin
        open_class_q     <= u_env.alloc_req.tclass;
        open_requested_q <= u_env.alloc_req.first ? 3'd1 : open_requested_q + 1'b1;
      end
      for (int c = 0; c < Classes; c++) begin
        cell_count_t next;
        next = ref_held_q[c];
        if (u_env.alloc_req.valid && u_env.alloc_req.tclass == class_t'(c)) begin
          next = next + 1'b1;
        end
        if (u_env.abort && open_class_q == class_t'(c)) begin
          next = next - aborted_cells;
        end
        for (int ch = 0; ch < 2; ch++) begin
          if ((u_env.chan_done[ch] || u_env.chan_discard[ch]) && u_env.leave_class[ch] == class_t'(c)) begin
            next = next - cells_of(u_env.leave_length[ch]);
          end
        end
        if (u_env.dut.drop_return.valid && u_env.dut.drop_class == class_t'(c)) begin
          next = next - cells_of(u_env.head[c].length);
        end
        ref_held_q[c] <= next;
      end
    end
  end

  // PROPERTIES
  logic [SumWidth-1:0] total;

  always_comb begin
    total = SumWidth'(u_env.cells_free);
    for (int c = 0; c < Classes; c++) begin
      total = total + SumWidth'(u_env.cells_held[c]);
    end
  end

  // Every class field holds one of the four classes
  always_comb begin
    `TUL_PROVE(u_env.open_class_q < class_t'(Classes))
    for (int s = 0; s < 4; s++) begin
      `TUL_PROVE(u_env.dut.record_q[s].tclass < class_t'(Classes))
    end
    for (int s = 0; s < 2; s++) begin
      `TUL_PROVE(u_env.dut.g_chan[0].u_chan.frame_q[s].tclass < class_t'(Classes))
      `TUL_PROVE(u_env.dut.g_chan[1].u_chan.frame_q[s].tclass < class_t'(Classes))
    end
  end

  always_comb begin
    if (rst_n) begin
      `TUL_PROVE(total == SumWidth'(NumCells))
      `TUL_PROVE(u_env.dut.free_q + u_env.dut.pending_live == u_env.dut.u_free_list.pool_cells)
      for (int c = 0; c < Classes; c++) begin
        `TUL_PROVE(u_env.cells_held[c] == ref_held_q[c])
      end
    end
  end

  // REACH
  always_comb begin
    if (rst_n) begin
      cover (u_env.abort && u_env.dut.aborted.delivered != '0);
      cover (u_env.dut.drop_return.valid);
      cover (u_env.chan_done != '0);
      cover (u_env.chan_discard != '0);
      cover (u_env.chan_cancel != '0);
      cover (u_env.dut.drop_return.valid && u_env.chan_done != '0);
    end
  end

endmodule
