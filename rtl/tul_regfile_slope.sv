// 1 Gb/s credit increment of one class from its idle slope.
module tul_regfile_slope
  import tul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        start_i,
    input class_t                      class_i,
    input logic   [IdleSlopeWidth-1:0] idle_slope_i,

    output logic   valid_o,
    output class_t class_o,
    output incr_t  incr_1g_o
);

  `include "tul_assert.svh"

  // The shaper shifts the slope for the three faster rates. 3.2 = 16/5 has no finite binary
  // form, so the 1 Gb/s increment is rounded to nearest: round(16x/5) = 3x + floor((x + 2) / 5), and the division by 5 is
  // floor(n * 0x19999A / 2^23), taken as (n * 0x333333 + n) >> 24. Checked exhaustively for
  // every 20-bit x. One add per stage.
  localparam int unsigned Stages = SlopeStages;
  localparam int unsigned NWidth = IdleSlopeWidth + 1;
  localparam int unsigned ProductWidth = NWidth + 22;

  logic   [        Stages-1:0] valid_q;
  class_t                      class_q                    [    Stages];
  logic   [IdleSlopeWidth-1:0] slope_q                    [    Stages];

  logic   [IdleSlopeWidth+1:0] triple_q                   [2:Stages-1];  // 3x
  logic   [        NWidth-1:0] n_q                        [2:Stages-2];  // x + 2
  logic   [        NWidth+1:0] n3_q;  // 3n
  logic   [        NWidth+5:0] n33_q;  // n * 0x33
  logic   [       NWidth+13:0] n3333_q;  // n * 0x3333
  logic   [        NWidth+5:0] n33_hold_q;
  logic   [  ProductWidth-1:0] n333333_q;  // n * 0x333333
  logic   [IdleSlopeWidth-1:0] fifth_q;  // floor(n / 5)
  incr_t                       incr_1g_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    class_q[0] <= class_i;
    slope_q[0] <= idle_slope_i;
    for (int s = 1; s < Stages; s++) begin
      class_q[s] <= class_q[s-1];
      slope_q[s] <= slope_q[s-1];
    end
  end

  // ARITHMETIC
  always_ff @(posedge clk_i) begin
    triple_q[2] <= {2'b00, slope_q[0]} + {1'b0, slope_q[0], 1'b0};
    n_q[2] <= {1'b0, slope_q[0]} + NWidth'(2);
    for (int s = 3; s < Stages; s++) begin
      triple_q[s] <= triple_q[s-1];
    end
    for (int s = 3; s < Stages - 1; s++) begin
      n_q[s] <= n_q[s-1];
    end

    n3_q <= {2'b00, n_q[2]} + {1'b0, n_q[2], 1'b0};
    n33_q <= {4'b0000, n3_q} + {n3_q, 4'b0000};
    n33_hold_q <= n33_q;
    n3333_q <= {8'h00, n33_q} + {n33_q, 8'h00};
    n333333_q <= ProductWidth'(n33_hold_q) + {n3333_q, 8'h00};
    fifth_q <= IdleSlopeWidth'((n333333_q + ProductWidth'(n_q[Stages-2])) >> 24);
    incr_1g_q <= IncrWidth'(triple_q[Stages-1]) + IncrWidth'(fifth_q);
  end

  // OUTPUTS
  assign valid_o   = valid_q[Stages-1];
  assign class_o   = class_q[Stages-1];
  assign incr_1g_o = incr_1g_q;

  // ASSERTIONS
  // 5 * incr_1g is within 2 of 16x when the rounding is right
`ifdef TUL_SVA
  logic [31:0] five_incr_1g;
  logic [31:0] sixteen_slope;

  assign five_incr_1g  = 32'(incr_1g_o) * 32'd5;
  assign sixteen_slope = 32'(slope_q[Stages-1]) * 32'd16;
`endif

  `TUL_ASSERT(
      IncrOneGigRounded,
      valid_o |-> (five_incr_1g + 32'd2 >= sixteen_slope && five_incr_1g <= sixteen_slope + 32'd2),
      clk_i, rst_ni)

endmodule
