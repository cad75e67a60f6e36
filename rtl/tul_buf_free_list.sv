// Free cell pool of the buffer manager, with the link memory and its port arbiter.
module tul_buf_free_list
  import tul_pkg::*;
  import tul_buf_pkg::*;
#(
    parameter int unsigned Returns = 3,
    parameter int unsigned Readers = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input  logic  take_i,
    output logic  cell_valid_o,
    output cell_t cell_o,

    // CHAIN LINKS OF FRAMES BEING RECEIVED
    input logic  chain_wr_i,
    input cell_t chain_from_i,
    input cell_t chain_to_i,

    // RETURNED CHAINS
    input  chain_t return_i     [Returns],
    output logic   return_room_o,           // every port can return a chain this cycle

    // LINK READS OF THE CHANNELS
    input  link_req_t link_req_i  [Readers],
    output logic      link_gnt_o  [Readers],
    output cell_t     link_rdata_o
);

  `include "tul_assert.svh"

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchPtrWidth = 2;
  localparam int unsigned ReturnDepth = 8;
  localparam int unsigned ReturnPtrWidth = 3;

  // PREFETCH
  cell_t prefetch_q[PrefetchDepth];
  logic [PrefetchPtrWidth-1:0] prefetch_rd_q;
  logic [PrefetchPtrWidth-1:0] prefetch_wr_q;
  logic [PrefetchPtrWidth:0] prefetch_count_q;
  logic prefetch_room;
  logic prefetch_push;
  cell_t prefetch_cell;

  // FILL COUNTER
  cell_count_t fill_q;
  logic fill_take;

  // LINKED LIST
  cell_t list_head_q;
  cell_t list_tail_q;
  cell_count_t list_count_q;
  logic head_pending_q;  // link of the popped head still being read
  logic list_pop;
  logic list_pop_read;

  // RETURN QUEUE
  chain_t return_q[ReturnDepth];
  logic [ReturnPtrWidth-1:0] return_rd_q;
  logic [ReturnPtrWidth-1:0] return_wr_q;
  logic [ReturnPtrWidth:0] return_count_q;
  logic [ReturnPtrWidth:0] return_pushes;
  logic [ReturnPtrWidth-1:0] return_slot[Returns];
  chain_t return_head;
  logic unused_return_valid;
  logic recycle;
  logic adopt;
  logic append;
  logic append_waited_q;  // the queue kept its head through the last cycle
  logic append_first;
  logic return_leave;

  // PORT COPIES
  link_req_t [Readers-1:0] link_req;
  chain_t [Returns-1:0] returned;

  // LINK MEMORY PORT
  logic ram_req;
  logic ram_we;
  cell_t ram_addr;
  cell_t ram_wdata;
  cell_t ram_rdata;
  logic ram_busy;
  logic [Readers-1:0] reader_gnt;
  logic list_read_q;

  for (genvar reader = 0; reader < Readers; reader++) begin : g_link_req
    assign link_req[reader] = link_req_i[reader];
  end

  for (genvar port = 0; port < Returns; port++) begin : g_returned
    assign returned[port] = return_i[port];
  end

  assign prefetch_room = (prefetch_count_q < (PrefetchPtrWidth + 1)'(PrefetchDepth));
  assign return_room_o = (return_count_q <= (ReturnPtrWidth + 1)'(ReturnDepth - Returns));
  assign return_head = return_q[return_rd_q];
  assign unused_return_valid = return_head.valid;

  // RETURN HANDLING
  // A single-cell chain goes straight to the prefetch, so that a burst of dropped runt frames never
  // touches the link memory.
  always_comb begin
    recycle = 1'b0;
    adopt   = 1'b0;
    if (return_count_q != '0) begin
      if (return_head.count == FrameCellsWidth'(1) && prefetch_room) begin
        recycle = 1'b1;
      end else if (list_count_q == '0) begin
        adopt = 1'b1;
      end
    end
  end

  // PREFETCH SOURCES
  assign fill_take = !recycle && prefetch_room && (fill_q < cell_count_t'(NumCells));

  // LINK MEMORY PORT
  // The chain write of a frame being received goes first, then the link reads of the channels, the
  // read of a popped list head and last an append. An append that was refused in the last cycle
  // goes ahead of the link reads and the list pop, so the queue loses a chain in at least one of
  // any three cycles and the link reads wait one cycle more at most.
  assign append_first = append_waited_q && return_count_q != '0 && !recycle && !adopt;

  always_comb begin
    reader_gnt = '0;
    for (int unsigned reader = 0; reader < Readers; reader++) begin
      if (!chain_wr_i && !append_first && reader_gnt == '0 && link_req[reader].valid) begin
        reader_gnt[reader] = 1'b1;
      end
    end
  end

  assign ram_busy = chain_wr_i || reader_gnt != '0;

  always_comb begin
    list_pop = 1'b0;
    list_pop_read = 1'b0;
    if (!recycle && !fill_take && !adopt && !append_first && prefetch_room && list_count_q != '0 &&
        !head_pending_q) begin
      if (list_count_q == cell_count_t'(1)) begin
        list_pop = 1'b1;
      end else if (!ram_busy) begin
        list_pop = 1'b1;
        list_pop_read = 1'b1;
      end
    end
  end

  assign append = return_count_q != '0 && !recycle && !adopt && !ram_busy && !list_pop;
  assign return_leave = recycle || adopt || append;

  always_comb begin
    prefetch_push = 1'b1;
    prefetch_cell = list_head_q;
    if (recycle) begin
      prefetch_cell = return_head.first;
    end else if (fill_take) begin
      prefetch_cell = cell_t'(fill_q);
    end else if (!list_pop) begin
      prefetch_push = 1'b0;
    end
  end

  // LINK MEMORY ACCESS
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = list_head_q;
    ram_wdata = chain_to_i;
    if (chain_wr_i) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = chain_from_i;
    end else if (reader_gnt != '0) begin
      ram_req = 1'b1;
      for (int unsigned reader = 0; reader < Readers; reader++) begin
        if (reader_gnt[reader]) begin
          ram_addr = link_req[reader].cell_id;
        end
      end
    end else if (list_pop_read) begin
      ram_req = 1'b1;
    end else if (append) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = list_tail_q;
      ram_wdata = return_head.first;
    end
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : g_gnt
    assign link_gnt_o[reader] = reader_gnt[reader];
  end

  tul_ram_sp #(
      .Depth(NumCells),
      .Width(CellWidth)
  ) u_link_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign link_rdata_o = ram_rdata;

  // RETURN QUEUE PUSHES
  always_comb begin
    return_pushes = '0;
    for (int unsigned port = 0; port < Returns; port++) begin
      return_slot[port] = return_wr_q + ReturnPtrWidth'(return_pushes);
      if (returned[port].valid) begin
        return_pushes = return_pushes + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Returns; port++) begin
      if (returned[port].valid) begin
        return_q[return_slot[port]] <= returned[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_rd_q     <= '0;
      return_wr_q     <= '0;
      return_count_q  <= '0;
      append_waited_q <= 1'b0;
    end else begin
      return_wr_q <= return_wr_q + ReturnPtrWidth'(return_pushes);
      if (return_leave) begin
        return_rd_q <= return_rd_q + 1'b1;
      end
      return_count_q <= return_count_q + return_pushes - (ReturnPtrWidth + 1)'(return_leave);
      append_waited_q <= return_count_q != '0 && !return_leave;
    end
  end

  // FILL COUNTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (fill_take) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // LIST STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_head_q    <= '0;
      list_tail_q    <= '0;
      list_count_q   <= '0;
      head_pending_q <= 1'b0;
      list_read_q    <= 1'b0;
    end else begin
      list_read_q <= list_pop_read;
      if (list_read_q) begin
        list_head_q    <= ram_rdata;
        head_pending_q <= 1'b0;
      end
      if (list_pop_read) begin
        head_pending_q <= 1'b1;
      end
      if (adopt) begin
        list_head_q  <= return_head.first;
        list_tail_q  <= return_head.last;
        list_count_q <= cell_count_t'(return_head.count);
      end else if (append) begin
        list_tail_q  <= return_head.last;
        list_count_q <= list_count_q + cell_count_t'(return_head.count);
      end else if (list_pop) begin
        list_count_q <= list_count_q - 1'b1;
      end
    end
  end

  // PREFETCH FIFO
  always_ff @(posedge clk_i) begin
    if (prefetch_push) begin
      prefetch_q[prefetch_wr_q] <= prefetch_cell;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_rd_q    <= '0;
      prefetch_wr_q    <= '0;
      prefetch_count_q <= '0;
    end else begin
      if (prefetch_push) begin
        prefetch_wr_q <= prefetch_wr_q + 1'b1;
      end
      if (take_i) begin
        prefetch_rd_q <= prefetch_rd_q + 1'b1;
      end
      prefetch_count_q <= prefetch_count_q + (PrefetchPtrWidth + 1)'(prefetch_push) -
          (PrefetchPtrWidth + 1)'(take_i);
    end
  end

  assign cell_valid_o = (prefetch_count_q != '0);
  assign cell_o       = prefetch_q[prefetch_rd_q];

  // POOL SIZE
  // Cells the pool holds in every form, for the conservation checks
  cell_count_t pool_cells;

  always_comb begin
    // Only the count of each entry is summed
    /* verilator lint_off UNUSEDSIGNAL */
    chain_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    pool_cells = cell_count_t'(NumCells) - fill_q + cell_count_t'(prefetch_count_q) + list_count_q;
    for (int unsigned i = 0; i < ReturnDepth; i++) begin
      entry = return_q[return_rd_q+ReturnPtrWidth'(i)];
      if ((ReturnPtrWidth + 1)'(i) < return_count_q) begin
        pool_cells = pool_cells + cell_count_t'(entry.count);
      end
    end
  end

  // QUEUE PROGRESS
  // Only a chain write can refuse an aged append, and chain writes never come in consecutive
  // cycles, so a queue that is not empty loses a chain within three cycles.
  localparam int unsigned ReturnStallMax = 2;

  logic [1:0] return_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_stall_q <= '0;
    end else if (return_count_q == '0 || return_leave) begin
      return_stall_q <= '0;
    end else if (return_stall_q != '1) begin
      return_stall_q <= return_stall_q + 1'b1;
    end
  end

  // ASSERTIONS
  `TUL_ASSERT_NEVER(TakeEmpty, take_i && !cell_valid_o, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PrefetchOverflow, prefetch_push && !prefetch_room, clk_i, rst_ni)
  `TUL_ASSERT(ReturnNoOverflow,
              return_count_q + return_pushes <= (ReturnPtrWidth + 1)'(ReturnDepth), clk_i, rst_ni)
  for (genvar port = 0; port < Returns; port++) begin : g_return_check
    `TUL_ASSERT(ReturnCount, returned[port].valid |-> returned[port].count != '0, clk_i, rst_ni)
  end
  `TUL_ASSERT(ListBound, list_count_q <= cell_count_t'(NumCells), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PopWhilePending, list_pop && head_pending_q, clk_i, rst_ni)
  `TUL_ASSERT(ReturnProgress, return_stall_q <= 2'(ReturnStallMax), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ChainWriteTwice, chain_wr_i && $past(chain_wr_i), clk_i, rst_ni)

endmodule
