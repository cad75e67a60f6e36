// Per-class frame queues with the head frame and the frame after it held in registers.
module tul_buf_class_queues
  import tul_pkg::*;
  import tul_buf_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    input queue_push_t push_i,
    input logic        pop_i  [Classes],
    input logic        first_i[Classes],  // refill before the classes without it

    output head_info_t head_o       [Classes],
    output cell_t      head_cell_o  [Classes],
    output cell_t      head_last_o  [Classes],
    output logic       pop_ready_o  [Classes],  // the frame after the head is known or absent
    output logic       behind_o     [Classes],  // a frame is queued behind the head
    output logic       refill_read_o[Classes]   // the head's descriptor was read last cycle
);

  `include "tul_assert.svh"

  localparam int unsigned DescWidth = 2 * CellWidth + LenWidth;
  localparam int unsigned ClassIndexWidth = (Classes > 1) ? $clog2(Classes) : 1;
  localparam int unsigned RefillAgeFirst = 2;  // cycles a refill waits before it goes first

  typedef struct packed {
    logic  known;
    cell_t cell_id;
    cell_t last_cell;
    len_t  length;
  } frame_ref_t;

  // The descriptor of frame f holds the cell and length of the frame queued after f.
  typedef struct packed {
    cell_t next_cell;
    cell_t next_last;
    len_t  next_length;
  } desc_t;

  cell_count_t count_q[Classes];
  cell_count_t count_d[Classes];
  frame_ref_t [Classes-1:0] head_q;
  frame_ref_t [Classes-1:0] head_d;
  frame_ref_t [Classes-1:0] second_q;
  frame_ref_t [Classes-1:0] second_d;
  cell_t tail_q[Classes];
  cell_t tail_d[Classes];

  logic desc_write;
  cell_t desc_write_addr;
  logic [Classes-1:0] refill_want;
  logic [Classes-1:0] refill_first;
  logic [1:0] refill_age_q[Classes];
  logic [Classes-1:0] refill_request;
  logic refill_read;
  logic [ClassIndexWidth-1:0] refill_class;
  logic [Classes-1:0] refill_grant;
  logic [Classes-1:0] refill_grant_q;  // read of the class's descriptor in flight
  desc_t desc_rdata;
  desc_t desc_wdata;
  logic desc_req;
  cell_t desc_addr;

  // QUEUE UPDATE
  always_comb begin
    frame_ref_t pushed;
    frame_ref_t refilled;
    pushed.known       = 1'b1;
    pushed.cell_id     = push_i.cell_id;
    pushed.last_cell   = push_i.last_cell;
    pushed.length      = push_i.length;
    refilled.known     = 1'b1;
    refilled.cell_id   = desc_rdata.next_cell;
    refilled.last_cell = desc_rdata.next_last;
    refilled.length    = desc_rdata.next_length;

    desc_write         = 1'b0;
    desc_write_addr    = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      cell_count_t remaining;
      frame_ref_t head;
      frame_ref_t second;
      logic push;
      head = head_q[c];
      second = second_q[c];
      tail_d[c] = tail_q[c];
      push = push_i.valid && push_i.tclass == class_t'(c);

      if (pop_i[c]) begin
        head = second_q[c];
        second.known = 1'b0;
      end
      remaining = count_q[c] - cell_count_t'(pop_i[c]);

      if (push) begin
        tail_d[c] = push_i.cell_id;
        if (remaining == '0) begin
          head = pushed;
        end else if (remaining == cell_count_t'(1)) begin
          second = pushed;
        end else begin
          desc_write      = 1'b1;
          desc_write_addr = tail_q[c];
        end
      end
      count_d[c] = remaining + cell_count_t'(push);

      if (refill_grant_q[c]) begin
        second = refilled;
      end
      head_d[c]   = head;
      second_d[c] = second;
    end
  end

  // SECOND FRAME REFILL
  // A read can start in any cycle without a descriptor write, never for a class that pops or has a
  // read in flight, so the returning descriptor belongs to the current head. The classes take turns
  // from the one after the last read, which bounds each refill whatever the other classes pop.
  // Classes flagged by first_i go ahead of the others, and so does any refill that has waited
  // RefillAgeFirst cycles. The turns apply within each group.
  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      refill_want[c] = (count_q[c] >= cell_count_t'(2)) && !second_q[c].known && !pop_i[c] &&
          !refill_grant_q[c];
      refill_first[c] = refill_want[c] && (first_i[c] || refill_age_q[c] == 2'(RefillAgeFirst));
    end
    refill_request = (refill_first != '0) ? refill_first : refill_want;
  end

  tul_rr_arbiter #(
      .Requesters(Classes)
  ) u_refill_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(refill_request),
      .enable_i (!desc_write),
      .grant_o  (refill_grant),
      .valid_o  (refill_read),
      .index_o  (refill_class)
  );

  assign desc_req = desc_write || refill_read;
  assign desc_addr = desc_write ? desc_write_addr : head_q[refill_class].cell_id;
  assign desc_wdata.next_cell = push_i.cell_id;
  assign desc_wdata.next_last = push_i.last_cell;
  assign desc_wdata.next_length = push_i.length;

  tul_ram_sp #(
      .Depth(NumCells),
      .Width(DescWidth)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .req_i  (desc_req),
      .we_i   (desc_write),
      .addr_i (desc_addr),
      .wdata_i(desc_wdata),
      .rdata_o(desc_rdata)
  );

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_grant_q <= '0;
      head_q <= '0;
      second_q <= '0;
      for (int unsigned c = 0; c < Classes; c++) begin
        count_q[c] <= '0;
        tail_q[c] <= '0;
        refill_age_q[c] <= '0;
      end
    end else begin
      refill_grant_q <= refill_grant;
      head_q <= head_d;
      second_q <= second_d;
      for (int unsigned c = 0; c < Classes; c++) begin
        count_q[c] <= count_d[c];
        tail_q[c]  <= tail_d[c];
        if (!refill_want[c] || refill_grant[c]) begin
          refill_age_q[c] <= '0;
        end else if (refill_age_q[c] != 2'(RefillAgeFirst)) begin
          refill_age_q[c] <= refill_age_q[c] + 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  for (genvar c = 0; c < Classes; c++) begin : g_head
    assign head_o[c] = {count_q[c] != '0, head_q[c].length};
    assign head_cell_o[c] = head_q[c].cell_id;
    assign head_last_o[c] = head_q[c].last_cell;
    assign pop_ready_o[c] = count_q[c] < cell_count_t'(2) || second_q[c].known;
    assign behind_o[c] = count_q[c] >= cell_count_t'(2);
    assign refill_read_o[c] = refill_grant_q[c];

    // ASSERTIONS
    `TUL_ASSERT(PopNonEmpty, pop_i[c] |-> count_q[c] != '0, clk_i, rst_ni)
    `TUL_ASSERT(PopSecondKnown, pop_i[c] && count_q[c] >= cell_count_t'(2) |-> second_q[c].known,
                clk_i, rst_ni)
    `TUL_ASSERT(HeadKnown, count_q[c] != '0 |-> head_q[c].known, clk_i, rst_ni)
    `TUL_ASSERT(CountBound, count_q[c] <= cell_count_t'(NumCells), clk_i, rst_ni)
  end

endmodule
