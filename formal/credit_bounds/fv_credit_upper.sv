// Formal harness: credit of the highest CBS class stays at or below hiCredit.
module fv_credit_upper
  import tul_pkg::*;
#(
    parameter int unsigned Classes = 4,
    parameter int unsigned Slope   = 1 << 18  // idle slope of the class under test, Q0.20
) (
    input logic clk_i,

    // FREE EACH CYCLE
    input logic head_valid_i,  // head frame of the class under test
    input len_t own_bytes_i,   // data bytes of a frame of the class under test
    input logic lower_pick_i,  // a lower class offers a frame
    input len_t lower_bytes_i, // data bytes of that frame

    // FREE DURING RESET, THEN HELD
    input len_t max_data_i
);

  `include "tul_assert.svh"

  localparam int unsigned Lead = TxLeadCycles;
  localparam int unsigned MaxData = MaxFrameLimit - FcsBytes;
  localparam class_t Top = class_t'(Classes - 1);

  typedef logic signed [CreditWidth+1:0] wide_t;
  typedef logic [LenWidth:0] wire_bytes_t;

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // CONFIGURATION
  // The class under test is the highest one and in CBS mode. Every other class is strict and
  // shows up only as the lower frames below. The link runs at 10 Gb/s throughout, and the slope
  // is a parameter because a free one puts a multiplier into the bound that the solvers do not
  // get through at this depth.

  len_t max_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      max_data_q <= max_data_i;
    end
  end

  // DUT OUTPUTS
  credit_t                   credit      [Classes];
  logic        [Classes-1:0] eligible;
  logic        [Classes-1:0] cqf_overrun;

  class_cfg_t                class_cfg   [Classes];
  global_cfg_t               global_cfg;
  head_info_t                head        [Classes];

  always_comb begin
    global_cfg = '0;
    for (int c = 0; c < Classes; c++) begin
      class_cfg[c]      = '0;
      class_cfg[c].mode = ModeStrict;
      head[c]           = '0;
      head[c].length    = len_t'(MinFabricBytes);
    end
    class_cfg[Top].mode       = ModeCbs;
    class_cfg[Top].idle_slope = IdleSlopeWidth'(Slope);
    head[Top].valid           = head_valid_i;
  end

  // SELECTION AND WIRE
  // One frame at a time is chosen and waits for its release, no earlier than Lead cycles after
  // its sample and no earlier than the wire is free. The class under test wins every sample in
  // which it is eligible with a head frame, so a lower frame is chosen only while it is not and
  // at most one lower frame is ahead of it when it becomes eligible. Frames are not preempted.
  logic                     pending_q;
  logic                     pending_own_q;
  wire_bytes_t              pending_bytes_q;
  logic        [       3:0] lead_q;
  logic        [LenWidth:0] wire_q;  // busy cycles left after this one
  logic                     choose;
  logic                     choose_own;
  logic                     release_now;
  logic                     start_q;
  wire_bytes_t              start_bytes_q;

  assign choose_own = !pending_q && head_valid_i && eligible[Top];
  assign choose = choose_own || (!pending_q && lower_pick_i);
  assign release_now = pending_q && lead_q == '0 && wire_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      pending_own_q   <= 1'b0;
      pending_bytes_q <= '0;
      lead_q          <= '0;
      wire_q          <= '0;
      start_q         <= 1'b0;
      start_bytes_q   <= '0;
    end else begin
      start_q <= release_now && pending_own_q;
      start_bytes_q <= pending_bytes_q;
      if (wire_q != '0) wire_q <= wire_q - 1'b1;
      if (lead_q != '0) lead_q <= lead_q - 1'b1;

      if (release_now) begin
        pending_q <= 1'b0;
        wire_q    <= ((pending_bytes_q + 3'd3) >> 2) - 1'b1;
      end else if (choose) begin
        pending_q <= 1'b1;
        pending_own_q <= choose_own;
        pending_bytes_q <= choose_own ? (LenWidth + 1)'(own_bytes_i) + (LenWidth + 1)'(OverheadBytes)
            : (LenWidth + 1)'(lower_bytes_i) + (LenWidth + 1)'(OverheadBytes);
        lead_q <= 4'(Lead - 1);
      end
    end
  end

  frag_start_t frag_start;

  always_comb begin
    frag_start            = '0;
    frag_start.valid      = start_q;
    frag_start.tclass     = Top;
    frag_start.wire_bytes = start_bytes_q;
    frag_start.rate       = Rate10G;
    frag_start.first      = 1'b1;
  end

  // DUT
  tul_shaper_bank #(
      .Classes(Classes)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .global_cfg_i (global_cfg),
      .class_cfg_i  (class_cfg),
      .link_rate_i  (Rate10G),
      .gate_now_i   ('1),
      .gate_info_i  ('{default: '0}),
      .head_i       (head),
      .frag_start_i (frag_start),
      .frag_cut_i   ('0),
      .remainder_valid_i(1'b0),
      .remainder_class_i('0),
      .credit_o     (credit),
      .eligible_o   (eligible),
      .cqf_overrun_o(cqf_overrun)
  );

  // FRAME SIZES
  always_comb begin
    if (rst_n) begin
      `TUL_ASSUME(max_data_q >= len_t'(MinFabricBytes) && max_data_q <= len_t'(MaxData))
      `TUL_ASSUME(own_bytes_i >= len_t'(MinFabricBytes) && own_bytes_i <= max_data_q)
      `TUL_ASSUME(lower_bytes_i >= len_t'(MinFabricBytes) && lower_bytes_i <= max_data_q)
`ifdef FV_WHOLE_WORDS
      `TUL_ASSUME(max_data_q[1:0] == 2'd0)  // D + 24 a multiple of 4
`endif
    end
  end

  // PROPERTY
  // hiCredit = f x (W + 13 x 32) bits, W = 32 x ceil((D + 24) / 4), with f = slope / 2^20 and
  // credit in 2^-20 bits
  wide_t hi_credit;

  assign hi_credit = wide_t'(Slope) * wide_t'(32 * ((32'(max_data_q) + OverheadBytes + 3) / 4) + 13 * 32);

  always_comb begin
    if (rst_n) begin
      `TUL_PROVE(wide_t'(credit[Top]) <= hi_credit)
    end
  end

  `TUL_ASSERT(CreditBelowHi, wide_t'(credit[Top]) <= hi_credit, clk_i, rst_n)

  // REACHABILITY
  // The credit meets hiCredit exactly when D + 24 is a multiple of 4, so a cover of equality
  // shows that the depth reaches the worst case.
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      cover (wide_t'(credit[Top]) == hi_credit);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{cqf_overrun, eligible[Classes-2:0]};

endmodule
