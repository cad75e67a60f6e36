// Free cell pool of the buffer manager, with the link memory and its port arbiter.
module tul_buf_free_list
  import tul_pkg::*;
  import tul_buf_pkg::*;
#(
    parameter int unsigned Returns = 4,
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
    input chain_t abort_i,           // chain of an aborted frame
    input chain_t return_i[Returns],

    // LINK READS OF THE CHANNELS
    input  link_req_t link_req_i  [Readers],
    output logic      link_gnt_o  [Readers],
    output cell_t     link_rdata_o
);

  `include "tul_assert.svh"

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchPtrWidth = 2;
  localparam int unsigned SpareDepth = 2;
  localparam int unsigned SpareCountWidth = 2;
  localparam int unsigned QueuePorts = Returns + 1;
  localparam int unsigned ReturnDepth = 9;
  localparam int unsigned ReturnPtrWidth = 4;
  localparam int unsigned ReturnCountWidth = 4;

  typedef logic [ReturnPtrWidth-1:0] return_ptr_t;
  typedef logic [ReturnCountWidth-1:0] return_count_t;

  // SPARE STACK
  cell_t spare_q[SpareDepth];
  logic [SpareCountWidth-1:0] spare_count_q;
  logic spare_push;
  logic spare_take;
  logic spare_slot;
  cell_t spare_top;

  // PREFETCH
  cell_t prefetch_q[PrefetchDepth];
  logic [PrefetchPtrWidth-1:0] prefetch_rd_q;
  logic [PrefetchPtrWidth-1:0] prefetch_wr_q;
  logic [PrefetchPtrWidth:0] prefetch_count_q;
  logic prefetch_room;
  logic prefetch_push;
  logic prefetch_take;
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
  logic list_read_q;

  // RETURN QUEUE
  chain_t return_q[ReturnDepth];
  return_ptr_t return_rd_q;
  return_ptr_t return_wr_q;
  return_count_t return_count_q;
  return_count_t return_pushes;
  return_ptr_t return_slot[QueuePorts];
  chain_t return_head;
  logic unused_return_valid;
  logic recycle;
  logic adopt;
  logic append;
  logic return_leave;

  // PORT COPIES
  link_req_t [Readers-1:0] link_req;
  chain_t [QueuePorts-1:0] queued;

  // LINK MEMORY PORTS
  logic [Readers-1:0] reader_gnt;
  logic ram_rd_en;
  cell_t ram_rd_addr;
  cell_t ram_rd_data;
  logic ram_wr_en;
  cell_t ram_wr_addr;
  cell_t ram_wr_data;

  function automatic return_ptr_t return_wrap(input logic [ReturnPtrWidth:0] position);
    return (position >= (ReturnPtrWidth + 1)'(ReturnDepth)) ?
        return_ptr_t'(position - (ReturnPtrWidth + 1)'(ReturnDepth)) : return_ptr_t'(position);
  endfunction

  for (genvar reader = 0; reader < Readers; reader++) begin : g_link_req
    assign link_req[reader] = link_req_i[reader];
  end

  // A one-cell abort goes to the spare stack and never enters the queue
  assign spare_push = abort_i.valid && abort_i.count == FrameCellsWidth'(1);

  always_comb begin
    queued[0] = abort_i;
    queued[0].valid = abort_i.valid && !spare_push;
    for (int unsigned port = 0; port < Returns; port++) begin
      queued[1+port] = return_i[port];
    end
  end

  assign prefetch_room = (prefetch_count_q < (PrefetchPtrWidth + 1)'(PrefetchDepth));
  assign return_head = return_q[return_rd_q];
  assign unused_return_valid = return_head.valid;

  // SPARE STACK
  // A take uses a spare cell first. Open frames holding one cell and spare cells together never
  // number more than the two frames that can be open, so the stack never overflows.
  assign spare_take = take_i && spare_count_q != '0;
  assign prefetch_take = take_i && spare_count_q == '0;
  assign spare_top = spare_q[spare_count_q[1]];
  assign spare_slot = spare_take ? spare_count_q[1] : spare_count_q[0];

  always_ff @(posedge clk_i) begin
    if (spare_push) begin
      spare_q[spare_slot] <= abort_i.first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_count_q <= '0;
    end else begin
      spare_count_q <= spare_count_q + SpareCountWidth'(spare_push) -
          SpareCountWidth'(spare_take);
    end
  end

  // RETURN HANDLING
  // A single-cell chain goes straight to the prefetch and a chain that finds the list empty, or
  // emptied by this cycle's pop, becomes the list, so neither needs the write port.
  always_comb begin
    recycle = 1'b0;
    if (return_count_q != '0 && return_head.count == FrameCellsWidth'(1) && prefetch_room) begin
      recycle = 1'b1;
    end
  end

  assign fill_take = !recycle && prefetch_room && (fill_q < cell_count_t'(NumCells));

  // READ PORT
  // The link reads of the channels go first, then the read of a popped list head.
  always_comb begin
    reader_gnt = '0;
    for (int unsigned reader = 0; reader < Readers; reader++) begin
      if (reader_gnt == '0 && link_req[reader].valid) begin
        reader_gnt[reader] = 1'b1;
      end
    end
  end

  always_comb begin
    list_pop = 1'b0;
    list_pop_read = 1'b0;
    if (!recycle && !fill_take && prefetch_room && list_count_q != '0 && !head_pending_q) begin
      if (list_count_q == cell_count_t'(1)) begin
        list_pop = 1'b1;
      end else if (reader_gnt == '0) begin
        list_pop = 1'b1;
        list_pop_read = 1'b1;
      end
    end
  end

  // WRITE PORT
  // The chain write of a frame being received goes first, then an append to the list tail.
  assign adopt = return_count_q != '0 && !recycle &&
      (list_count_q == '0 || (list_pop && !list_pop_read));
  assign append = return_count_q != '0 && !recycle && !adopt && !chain_wr_i;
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
    ram_rd_en   = reader_gnt != '0 || list_pop_read;
    ram_rd_addr = list_head_q;
    for (int unsigned reader = 0; reader < Readers; reader++) begin
      if (reader_gnt[reader]) begin
        ram_rd_addr = link_req[reader].cell_id;
      end
    end

    ram_wr_en   = chain_wr_i || append;
    ram_wr_addr = chain_wr_i ? chain_from_i : list_tail_q;
    ram_wr_data = chain_wr_i ? chain_to_i : return_head.first;
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : g_gnt
    assign link_gnt_o[reader] = reader_gnt[reader];
  end

  tul_ram_2p #(
      .Depth(NumCells),
      .Width(CellWidth)
  ) u_link_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  assign link_rdata_o = ram_rd_data;

  // RETURN QUEUE PUSHES
  always_comb begin
    return_pushes = '0;
    for (int unsigned port = 0; port < QueuePorts; port++) begin
      return_slot[port] = return_wrap({1'b0, return_wr_q} + (ReturnPtrWidth + 1)'(return_pushes));
      if (queued[port].valid) begin
        return_pushes = return_pushes + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < QueuePorts; port++) begin
      if (queued[port].valid) begin
        return_q[return_slot[port]] <= queued[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_rd_q    <= '0;
      return_wr_q    <= '0;
      return_count_q <= '0;
    end else begin
      return_wr_q <= return_wrap({1'b0, return_wr_q} + (ReturnPtrWidth + 1)'(return_pushes));
      if (return_leave) begin
        return_rd_q <= return_wrap({1'b0, return_rd_q} + 1'b1);
      end
      return_count_q <= return_count_q + return_pushes - return_count_t'(return_leave);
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
        list_head_q    <= ram_rd_data;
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
        list_count_q <= list_count_q + cell_count_t'(return_head.count) - cell_count_t'(list_pop);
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
      if (prefetch_take) begin
        prefetch_rd_q <= prefetch_rd_q + 1'b1;
      end
      prefetch_count_q <= prefetch_count_q + (PrefetchPtrWidth + 1)'(prefetch_push) -
          (PrefetchPtrWidth + 1)'(prefetch_take);
    end
  end

  assign cell_valid_o = spare_count_q != '0 || prefetch_count_q != '0;
  assign cell_o       = (spare_count_q != '0) ? spare_top : prefetch_q[prefetch_rd_q];

  // POOL SIZE
  // Cells the pool holds in every form, for the conservation checks
  cell_count_t pool_cells;

  always_comb begin
    // Only the count of each entry is summed
    /* verilator lint_off UNUSEDSIGNAL */
    chain_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    pool_cells = cell_count_t'(NumCells) - fill_q + cell_count_t'(prefetch_count_q) +
        cell_count_t'(spare_count_q) + list_count_q;
    for (int unsigned i = 0; i < ReturnDepth; i++) begin
      entry = return_q[return_wrap({1'b0, return_rd_q} + (ReturnPtrWidth + 1)'(i))];
      if (return_count_t'(i) < return_count_q) begin
        pool_cells = pool_cells + cell_count_t'(entry.count);
      end
    end
  end

  // ASSERTIONS
  `TUL_ASSERT_NEVER(TakeEmpty, take_i && !cell_valid_o, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PrefetchOverflow, prefetch_push && !prefetch_room, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(SpareOverflow,
                    spare_push && !spare_take && spare_count_q == SpareCountWidth'(SpareDepth),
                    clk_i, rst_ni)
  `TUL_ASSERT(ReturnNoOverflow, return_count_q + return_pushes <= return_count_t'(ReturnDepth),
              clk_i, rst_ni)
  for (genvar port = 0; port < QueuePorts; port++) begin : g_return_check
    `TUL_ASSERT(ReturnCount, queued[port].valid |-> queued[port].count != '0, clk_i, rst_ni)
  end
  `TUL_ASSERT(ListBound, list_count_q <= cell_count_t'(NumCells), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PopWhilePending, list_pop && head_pending_q, clk_i, rst_ni)
  `TUL_ASSERT(ReturnService, return_count_q != '0 && !chain_wr_i |-> return_leave, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ChainWriteTwice, chain_wr_i && $past(chain_wr_i), clk_i, rst_ni)

endmodule
