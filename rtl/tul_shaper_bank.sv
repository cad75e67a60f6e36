// Credit-based shapers of every class.
module tul_shaper_bank
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t               global_cfg_i,
    input class_cfg_t                class_cfg_i      [Classes],
    input link_rate_e                link_rate_i,
    input logic        [Classes-1:0] gate_now_i,
    input gate_info_t                gate_info_i      [Classes],
    input head_info_t                head_i           [Classes],
    input frag_start_t               frag_start_i,
    input frag_start_t               frag_cut_i,
    input logic                      remainder_valid_i,
    input class_t                    remainder_class_i,

    output credit_t               credit_o     [Classes],
    output logic    [Classes-1:0] eligible_o,
    output logic    [Classes-1:0] cqf_overrun_o
);

  `include "tul_assert.svh"

  logic       [Classes-1:0] queued;

  // RATE CHANGE
  link_rate_e               link_rate_q;
  logic                     rate_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_rate_q <= Rate10G;
    end else begin
      link_rate_q <= link_rate_i;
    end
  end

  assign rate_change = link_rate_i != link_rate_q;

  // A change to 1 Gb/s can meet a 1 Gb/s increment that the register file is still working out,
  // so the credit machines follow incr_1g for SlopeStages cycles after it. A write completed at
  // or after the change reaches incr_1g only after this window and waits for the boundary.
  localparam int unsigned SettleWidth = $clog2(SlopeStages + 1);

  logic [SettleWidth-1:0] settle_q;
  logic                   rate_settling;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (rate_change) begin
      settle_q <= (link_rate_i == Rate1G) ? SettleWidth'(SlopeStages) : '0;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign rate_settling = settle_q != '0;

  // DEBIT SEQUENCE
  // One fragment is on the wire at a time, so one sequence charges every class.
  logic                          charging;
  class_t                        charged_class;
  logic   [ShaperDebitWidth-1:0] debit;
  logic   [ ShaperOwedWidth-1:0] owed;

  tul_shaper_debit u_debit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .frag_start_i(frag_start_i),
      .frag_cut_i  (frag_cut_i),
      .busy_o      (charging),
      .class_o     (charged_class),
      .debit_o     (debit),
      .owed_o      (owed)
  );

  for (genvar c = 0; c < Classes; c++) begin : gen_class
    head_info_t                        head;
    logic                              remainder;
    logic                              frag_start;
    logic                              charging_class;
    logic       [ShaperDebitWidth-1:0] class_debit;
    logic       [ ShaperOwedWidth-1:0] class_owed;
    credit_t                           credit;
    logic                              eligible;

    assign head = head_i[c];
    assign remainder = remainder_valid_i && remainder_class_i == class_t'(c);
    assign frag_start = frag_start_i.valid && frag_start_i.tclass == class_t'(c);
    assign charging_class = charging && charged_class == class_t'(c);
    assign class_debit = charging_class ? debit : '0;
    assign class_owed = charging_class ? owed : '0;

    tul_shaper_credit u_credit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (class_cfg_i[c]),
        .link_rate_i  (link_rate_i),
        .rate_change_i(rate_change),
        .settling_i   (rate_settling),
        .gate_open_i  (gate_now_i[c]),
        .queued_i     (head.valid || remainder),
        .frag_start_i (frag_start),
        .charging_i   (charging_class),
        .debit_i      (class_debit),
        .owed_i       (class_owed),
        .credit_o     (credit),
        .eligible_o   (eligible)
    );

    assign queued[c]     = head.valid;
    assign credit_o[c]   = credit;
    assign eligible_o[c] = eligible;

    // Only the valid bit of the head is needed
    logic unused_head;
    assign unused_head = ^head.length;
  end

  // CQF OVERRUN
  // The gate at the port time is the one the frames leave under, so a frame still at the head
  // when it closes missed its own cycle. A frame that started in time has left the head by then.
  logic [Classes-1:0] cqf_pair;
  logic [Classes-1:0] gate_now_q;
  logic [Classes-1:0] overrun_q;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      cqf_pair[c] = global_cfg_i.cqf_enable && (global_cfg_i.cqf_odd == class_t'(c)
                                                || global_cfg_i.cqf_even == class_t'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_now_q <= '1;
      overrun_q  <= '0;
    end else begin
      gate_now_q <= gate_now_i;
      overrun_q  <= cqf_pair & gate_now_q & ~gate_now_i & queued;
    end
  end

  assign cqf_overrun_o = overrun_q;

  // The gate at the transmit instant is applied by selection
  logic unused_gate_info;
  always_comb begin
    unused_gate_info = ^{global_cfg_i.max_frame, global_cfg_i.add_frag_size,
                         global_cfg_i.preempt_enable};
    for (int c = 0; c < Classes; c++) begin
      unused_gate_info = unused_gate_info ^ (^gate_info_i[c]);
    end
  end

  // ASSERTIONS
  `TUL_ASSERT(OverrunOnlyOnClose, |cqf_overrun_o |-> $past(|(gate_now_q & ~gate_now_i)), clk_i,
              rst_ni)
  `TUL_ASSERT(FragStartClassKnown, frag_start_i.valid |-> (32'(frag_start_i.tclass) < Classes),
              clk_i, rst_ni)
  // settle_q clears only at the end of a change away from 1 Gb/s, so the registered rate is checked
  `TUL_ASSERT(SettleOnlyAt1G, rate_settling |-> link_rate_q == Rate1G, clk_i, rst_ni)
  `TUL_ASSERT(
      FragStartHasOverhead,
      frag_start_i.valid |-> (32'(frag_start_i.wire_bytes) >= OverheadBytes + MinFabricBytes),
      clk_i, rst_ni)

endmodule
