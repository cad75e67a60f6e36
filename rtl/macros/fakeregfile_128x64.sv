// Behavioural model of the ASAP7 fakeregfile_128x64 macro, one read and one write port.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  `include "tul_assert.svh"

  // No initial value, as in the macro
  logic [63:0] mem[128];

  // A set mask bit writes its data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data holds until the next read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // ASSERTIONS
  `TUL_ASSERT(ReadKnown, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)
  `TUL_ASSERT(WriteKnown, wen_in |-> !$isunknown({waddr_in, wmask_in}), wclk, 1'b1)

endmodule
