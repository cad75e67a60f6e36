// Behavioural model of a fakeram7 single-port macro of any depth and width.
module fakeram7_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  `include "tul_assert.svh"

  // No initial value, as in the macro
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // ASSERTIONS
  `TUL_ASSERT(AccessKnown, ce_in |-> !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
