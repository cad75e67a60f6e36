// Formal harness: credit of every class stays at or above loCredit.
module fv_credit_bounds
  import tul_pkg::*;
#(
    parameter int unsigned Classes   = 4,
    parameter int unsigned Level     = 6,
    parameter int unsigned OnlyClass = Classes  // the class whose invariants are asserted
) (
    input logic clk_i,

    // FREE EACH CYCLE
    input link_rate_e                link_rate_i,
    input logic        [Classes-1:0] gate_now_i,
    input logic        [Classes-1:0] head_valid_i,
    input class_mode_e               mode_i       [Classes],
    input logic                      start_i,
    input class_t                    start_class_i,
    input len_t                      frame_bytes_i,           // data bytes of a new frame
    input len_t                      frame_frags_i,           // fragments of a new frame
    input len_t                      frag_bytes_i,            // data bytes of this fragment
    input logic                      remainder_valid_i,
    input class_t                    remainder_class_i,

    // FREE DURING RESET, THEN HELD
    input logic        [IdleSlopeWidth-1:0] slope_i     [Classes],
    input incr_t                            incr_1g_i   [Classes],
    input len_t                             max_data_i
);

  `include "tul_assert.svh"

  localparam int unsigned Lead = TxLeadCycles;
  localparam int unsigned History = Lead + 1;
  localparam int unsigned BitShift = CreditFracBits + 3;  // credit units per byte, as a shift
  localparam int unsigned MaxData = MaxFrameLimit - FcsBytes;
  localparam int unsigned FragOverhead = OverheadBytes;

  typedef logic signed [CreditWidth+1:0] wide_t;

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // CONFIGURATION
  // Slopes and the largest frame are taken from free inputs during reset and then hold. A
  // register that only holds its own value would be removed by the netlist optimisation and
  // become a new free value in every cycle.
  logic  [IdleSlopeWidth-1:0] slope_q     [Classes];
  incr_t                      incr_1g_q   [Classes];
  len_t                       max_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      slope_q     <= slope_i;
      incr_1g_q   <= incr_1g_i;
      max_data_q  <= max_data_i;
    end
  end

  class_cfg_t  class_cfg  [Classes];
  global_cfg_t global_cfg;

  always_comb begin
    global_cfg = '0;
    for (int c = 0; c < Classes; c++) begin
      class_cfg[c]            = '0;
      class_cfg[c].mode       = mode_i[c];
      class_cfg[c].idle_slope = slope_q[c];
      class_cfg[c].incr_1g    = incr_1g_q[c];
    end
  end

  // FRAGMENT SOURCE
  head_info_t  head       [Classes];
  frag_start_t frag_start;
  logic        start_pending;  // the start continues a preempted frame

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      head[c]        = '0;
      head[c].valid  = head_valid_i[c];
      head[c].length = len_t'(MinFabricBytes);
    end
    frag_start            = '0;
    frag_start.valid      = start_i;
    frag_start.tclass     = start_class_i;
    frag_start.wire_bytes = (LenWidth + 1)'(frag_bytes_i) + (LenWidth + 1)'(FragOverhead);
    frag_start.rate       = link_rate_i;
    frag_start.first      = !start_pending;
  end

  // DUT
  credit_t               credit      [Classes];
  logic    [Classes-1:0] eligible;
  logic    [Classes-1:0] cqf_overrun;

  tul_shaper_bank #(
      .Classes(Classes)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .global_cfg_i (global_cfg),
      .class_cfg_i  (class_cfg),
      .link_rate_i  (link_rate_i),
      .gate_now_i   (gate_now_i),
      .gate_info_i  ('{default: '0}),
      .head_i       (head),
      .frag_start_i (frag_start),
      .frag_cut_i   ('0),
      .remainder_valid_i(remainder_valid_i),
      .remainder_class_i(remainder_class_i),
      .credit_o     (credit),
      .eligible_o   (eligible),
      .cqf_overrun_o(cqf_overrun)
  );

  // A cut leaves the charge of a fragment exactly as if it had been started with its cut length
  // (the unit testbench checks this cycle by cycle), so the fragment sizes are chosen here at
  // the start and no cut is made.

  // SELECTION CONTRACT
  // A new frame's first word leaves Lead cycles after a sample in which its class was eligible,
  // and its start event reaches the shaper then or one cycle later. No other fragment of the
  // class can start in between, because every fragment holds the wire for at least 21 cycles. A
  // preempted frame's remainder needs no credit. Every fragment but the last carries at least
  // 60 data bytes. The fragment count of a frame is chosen at its start, which keeps divisions
  // out of the proof. The remainder input is left free, because it can only add gain and keep
  // positive credit.
  logic [Classes-1:0] clean_q[History];  // eligible i + 1 cycles ago, no start of the class since
  logic [Classes-1:0] start_vec;
  logic [Classes-1:0] start_prev_q;
  logic [Classes-1:0] pending_q;
  len_t remaining_q[Classes];  // data bytes after the fragment on the wire
  len_t frags_left_q[Classes];  // fragments after the one on the wire

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      start_vec[c] = start_i && start_class_i == class_t'(c);
    end
  end

  len_t start_left;
  len_t start_frags;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int i = 0; i < History; i++) clean_q[i] <= '0;
      start_prev_q <= '0;
      pending_q <= '0;
      for (int c = 0; c < Classes; c++) remaining_q[c] <= '0;
      for (int c = 0; c < Classes; c++) frags_left_q[c] <= '0;
    end else begin
      clean_q[0] <= eligible & ~start_vec & ~start_prev_q;
      for (int i = 1; i < History; i++) clean_q[i] <= clean_q[i-1] & ~start_vec;
      start_prev_q <= start_vec;
      if (start_i) begin
        remaining_q[start_class_i]  <= start_left - frag_bytes_i;
        frags_left_q[start_class_i] <= start_frags - 1'b1;
        pending_q[start_class_i]    <= start_frags != len_t'(1);
      end
    end
  end

  wide_t charge_max;
  wide_t lead_gain_max[Classes];
  wide_t future       [Classes];

  assign start_pending = pending_q[start_class_i];
  assign start_left = start_pending ? remaining_q[start_class_i] : frame_bytes_i;
  assign start_frags = start_pending ? frags_left_q[start_class_i] : frame_frags_i;

  // Worst charge of one frame: its data and its own overhead, which only the first fragment carries
  assign charge_max = wide_t'(32'(max_data_q) + FragOverhead) <<< BitShift;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      lead_gain_max[c] = wide_t'(Lead + 1) * (wide_t'(slope_q[c]) <<< 5);
      future[c] = pending_q[c] ? wide_t'(32'(remaining_q[c])) <<< BitShift : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      `TUL_ASSUME(max_data_q >= len_t'(MinFabricBytes) && max_data_q <= len_t'(MaxData))
      for (int c = 0; c < Classes; c++) begin
        `TUL_ASSUME(mode_i[c] <= ModeGatedCbs)
        `TUL_ASSUME(
            32'(incr_1g_q[c]) * 5 + 2 >= 32'(slope_q[c]) * 16
                    && 32'(incr_1g_q[c]) * 5 <= 32'(slope_q[c]) * 16 + 2)
      end
      if (start_i) begin
        `TUL_ASSUME(32'(start_class_i) < Classes)
        `TUL_ASSUME(start_pending || clean_q[Lead-1][start_class_i] || clean_q[Lead][start_class_i])
        `TUL_ASSUME(
            start_pending || (frame_bytes_i >= len_t'(MinFabricBytes) && frame_bytes_i <= max_data_q && frame_frags_i != '0 && 32'(frame_frags_i) * MinFragDataBytes <= 32'(frame_bytes_i)))
        `TUL_ASSUME(start_frags != '0)
        `TUL_ASSUME(start_frags != len_t'(1) || frag_bytes_i == start_left)
        `TUL_ASSUME(
            start_frags == len_t'(1) || (frag_bytes_i >= len_t'(MinFragDataBytes) && frag_bytes_i < start_left && 32'(start_left - frag_bytes_i) >= 32'(start_frags - 1'b1) * MinFragDataBytes))
      end
    end
  end

  // PROPERTIES
  // The invariants are proved in levels. The task of a level asserts its own invariants and
  // assumes those of every lower level, which their own tasks prove, so no proof leans on one
  // that is not yet shown. Level 6 is the bound itself, and level 0 asserts every invariant.
  // A level can also be proved one class at a time, because the invariant of each class is
  // inductive on its own over the lower levels.
`define FV_LEMMA(level, cond) \
  if (Level == 0 || (Level == (level) && (OnlyClass >= Classes || OnlyClass == c))) begin \
    assert (cond); \
  end else if (Level > (level)) begin \
    assume (cond); \
  end

  // WIRE
  // One fragment is on the wire at a time, so a start meets at most the last debit of the one
  // before, whatever its class.
  logic debit_done;

  assign debit_done = u_dut.u_debit.count_q == '0
      || (u_dut.u_debit.count_q == 1 && u_dut.u_debit.tail_q == '0);

  always_comb begin
    if (rst_n && start_i) begin
      `TUL_ASSUME(debit_done)
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : g_class
    wide_t credit_now;
    wide_t owed;
    wide_t lo_credit;
    logic  cbs;

    assign credit_now = wide_t'(credit[c]);
    assign owed = wide_t'(u_dut.gen_class[c].class_owed);
    assign lo_credit = -(lead_gain_max[c] + charge_max);
    assign cbs = u_dut.gen_class[c].u_credit.cbs_q;

    always_comb begin
      if (rst_n) begin
        // Level 1: held rates and the frame still to come
        `FV_LEMMA(1, !pending_q[c] || (frags_left_q[c] != '0 && remaining_q[c] <= max_data_q
                  && 32'(frags_left_q[c]) * MinFragDataBytes <= 32'(remaining_q[c])))
        `FV_LEMMA(1, wide_t'(u_dut.gen_class[c].u_credit.incr_q) <= wide_t'(slope_q[c]) <<< 5)
        `FV_LEMMA(1, cbs || credit[c] == '0)

        // Level 2: lead gain and the charge left of one frame
        `FV_LEMMA(2, wide_t'(u_dut.gen_class[c].u_credit.lead_gain_q) <= lead_gain_max[c])
        `FV_LEMMA(2, future[c] <= charge_max)
        `FV_LEMMA(2, owed + future[c] <= charge_max)

        // Level 3: an eligible result from a cycle without a start of the class
        `FV_LEMMA(3, !cbs || !eligible[c] || start_prev_q[c]
                  || credit_now - owed + lead_gain_max[c] >= 0)

        // Level 4: the same margin for every cycle of the lead since a clean eligibility
        for (int i = 0; i < History; i++) begin
          `FV_LEMMA(4, !clean_q[i][c] || !cbs || credit_now - owed + lead_gain_max[c] >= 0)
        end

        // Level 5: credit less everything owed and to come
        `FV_LEMMA(5, credit_now - owed - future[c] >= lo_credit)

        // Level 6: loCredit
        `FV_LEMMA(6, credit_now >= lo_credit)
      end
    end

    `TUL_ASSERT(CreditAboveLo, credit_now >= lo_credit, clk_i, rst_n)
  end
`undef FV_LEMMA

  // REACHABILITY
  // A new frame of a CBS class that starts on negative credit, and a remainder, show that the
  // assumptions leave the cases of the bound open.
`ifdef FORMAL
  always_comb begin
    if (rst_n && start_i && 32'(start_class_i) < Classes) begin
      cover (!start_pending && credit[start_class_i] < 0);
      cover (start_pending);
    end
  end
`endif

endmodule
