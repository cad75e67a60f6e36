// Data memory of the buffer manager and its port arbiter.
module tul_buf_ram_arb
  import tul_pkg::*;
  import tul_buf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ENQUEUE WRITE
    input  row_wr_t row_wr_i,
    output logic    row_wr_ready_o,

    // CHANNEL READS
    input  row_req_t   read_req_i  [2],
    input  read_need_e read_need_i [2],
    output logic       read_gnt_o  [2],
    output row_t       read_rdata_o
);

  `include "tul_assert.svh"

  // Longest wait of a first row, counted in the design notes
  localparam int unsigned FirstWaitMax = 4;
  localparam int unsigned WaitWidth = 3;

  row_req_t [1:0] read_req;
  logic read_first;
  logic ready_q;
  logic write;
  logic [1:0] gnt;
  logic ram_req;
  logic [RowAddrWidth-1:0] ram_addr;

  // The enqueue has no room to hold a row, so a write is taken in the cycle it is offered and
  // ready only drops in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign row_wr_ready_o = ready_q;
  assign write = row_wr_i.valid && ready_q;

  assign read_req[0] = read_req_i[0];
  assign read_req[1] = read_req_i[1];

  // READ ORDER
  // Refill of a started frame, then the first row of a reserved frame, then the later rows of a
  // reserved frame. The express channel wins a tie.
  always_comb begin
    read_first = ChanExpress;
    if (!read_req[ChanExpress].valid) begin
      read_first = ChanPreemptable;
    end else if (read_req[ChanPreemptable].valid &&
                 read_need_i[ChanPreemptable] > read_need_i[ChanExpress]) begin
      read_first = ChanPreemptable;
    end

    gnt = '0;
    if (!write && read_req[read_first].valid) begin
      gnt[read_first] = 1'b1;
    end
  end

  assign read_gnt_o[0] = gnt[0];
  assign read_gnt_o[1] = gnt[1];

  // DATA MEMORY
  always_comb begin
    ram_req  = write || (gnt != '0);
    ram_addr = read_req[gnt[1]].addr;
    if (write) begin
      ram_addr = {row_wr_i.cell_id, row_wr_i.row};
    end
  end

  tul_ram_sp #(
      .Depth(DataMacros * MacroRows),
      .Width(RowWidth)
  ) u_data_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (write),
      .addr_i (ram_addr),
      .wdata_i(row_wr_i.data),
      .rdata_o(read_rdata_o)
  );

  // ASSERTIONS
  `TUL_ASSERT_NEVER(DoubleGrant, gnt == 2'b11, clk_i, rst_ni)
  `TUL_ASSERT(WriteKnown, row_wr_i.valid |-> !$isunknown({row_wr_i.cell_id, row_wr_i.row}), clk_i,
              rst_ni)
  `TUL_ASSERT(WriteTaken, row_wr_i.valid |-> row_wr_ready_o, clk_i, rst_ni)

  logic [WaitWidth-1:0] first_wait_q[2];

  for (genvar ch = 0; ch < 2; ch++) begin : g_first_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_wait_q[ch] <= '0;
      end else if (read_req[ch].valid && read_need_i[ch] == NeedFirst && !gnt[ch]) begin
        first_wait_q[ch] <= first_wait_q[ch] + 1'b1;
      end else begin
        first_wait_q[ch] <= '0;
      end
    end

    `TUL_ASSERT(FirstWait, first_wait_q[ch] <= WaitWidth'(FirstWaitMax), clk_i, rst_ni)
  end

endmodule
