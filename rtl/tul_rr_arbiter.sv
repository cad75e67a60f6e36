// Round-robin arbiter that starts each search from the requester after the last one granted.
module tul_rr_arbiter #(
    parameter  int unsigned Requesters = 8,
    localparam int unsigned IndexWidth = (Requesters > 1) ? $clog2(Requesters) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Requesters-1:0] request_i,
    input  logic                  enable_i,   // a grant may be given this cycle
    output logic [Requesters-1:0] grant_o,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  `include "tul_assert.svh"

  logic [IndexWidth-1:0] next_q;  // first requester offered the next grant
  logic [IndexWidth-1:0] next_d;

  // PICK
  always_comb begin
    grant_o = '0;
    valid_o = 1'b0;
    index_o = '0;
    for (int unsigned step = 0; step < Requesters; step++) begin
      int unsigned r;
      r = int'(next_q) + step;
      r = (r >= Requesters) ? r - Requesters : r;
      if (enable_i && !valid_o && request_i[r]) begin
        grant_o[r] = 1'b1;
        valid_o = 1'b1;
        index_o = IndexWidth'(r);
      end
    end

    next_d = next_q;
    if (valid_o) begin
      next_d = (int'(index_o) == Requesters - 1) ? '0 : index_o + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else begin
      next_q <= next_d;
    end
  end

  // ASSERTIONS
  `TUL_ASSERT(GrantOneHot, $onehot0(grant_o), clk_i, rst_ni)
  `TUL_ASSERT(GrantRequested, (grant_o & ~request_i) == '0, clk_i, rst_ni)
  `TUL_ASSERT(GrantValid, valid_o == (grant_o != '0), clk_i, rst_ni)
  `TUL_ASSERT(GrantWhenAsked, enable_i && request_i != '0 |-> valid_o, clk_i, rst_ni)
  `TUL_ASSERT(NextInRange, int'(next_q) < Requesters, clk_i, rst_ni)

endmodule
