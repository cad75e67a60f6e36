// Preemption controller and transmit path of the egress port.
`include "tul_assert.svh"

module tul_preempt_ctrl
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cand_t                         express_cand_i,
    input  cand_t                         preempt_cand_i,
    input  global_cfg_t                   global_cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  class_cfg_t                    class_cfg_i      [Classes],
    input  link_rate_e                    link_rate_i,
    input  logic                          mac_verified_i,
    input  gate_info_t                    gate_info_i      [Classes],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          hold_i,
    input  logic                          step_i,
    output chan_reserve_t                 chan_reserve_o   [      2],
    output logic          [          1:0] chan_cancel_o,
    output logic          [          1:0] chan_start_o,
    output logic          [          1:0] chan_done_o,
    output logic          [          1:0] chan_discard_o,
    input  chan_word_t                    chan_word_i      [      2],
    input  logic          [          1:0] chan_word_valid_i,
    output logic          [          1:0] chan_word_ready_o,
    output logic                          tx_valid_o,
    input  logic                          tx_ready_i,
    output logic          [DataWidth-1:0] tx_data_o,
    output logic          [KeepWidth-1:0] tx_keep_o,
    output logic                          tx_last_o,
    output logic                          tx_express_o,
    output logic                          tx_start_o,
    output logic          [          1:0] tx_frame_cnt_o,
    output logic          [          1:0] tx_frag_cnt_o,
    output logic                          tx_final_o,
    output logic          [  Classes-1:0] class_busy_o,
    output logic                          remainder_valid_o,
    output class_t                        remainder_class_o,
    output logic                          preempt_active_o,
    output frag_start_t                   frag_start_o,
    output class_event_t                  tx_frame_o,
    output drop_event_t                   tx_discard_o,
    output logic          [WireWidth-1:0] hold_advance_o,
    output logic          [WireWidth-1:0] release_advance_o
);

  localparam int unsigned SelectStages = 2;
  localparam int unsigned LeadCycles = TxLeadCycles - SelectStages;

  // Busy covers the start or cancel pulse and two cycles after it, until head_o has moved on.
  localparam logic [1:0] BusyTail = 2'd3;

  // PREEMPTION, NOT YET BUILT
  // Every frame goes out express on its own channel and the preemptable channel stays idle.
  assign preempt_active_o  = 1'b0;
  assign remainder_valid_o = 1'b0;
  assign remainder_class_o = '0;
  assign hold_advance_o    = '0;
  assign release_advance_o = '0;
  assign tx_discard_o      = '0;
  assign chan_discard_o    = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{global_cfg_i, mac_verified_i, hold_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // CHANNEL RESERVATIONS
  cand_t            chan_cand      [2];
  logic       [1:0] reserve;
  logic       [1:0] reserved;
  logic       [1:0] pop_first;
  logic       [1:0] hazard;
  logic       [1:0] start;
  logic       [1:0] cancel;
  class_t           reserved_class [2];
  len_t             reserved_length[2];
  link_rate_e       reserved_rate  [2];
  wire_t            reserved_units [2];
  logic             lead_free;

  assign chan_cand[ChanExpress]     = express_cand_i;
  assign chan_cand[ChanPreemptable] = preempt_cand_i;

  assign reserve[ChanExpress]       = express_cand_i.valid & ~reserved[ChanExpress] & lead_free;
  assign reserve[ChanPreemptable]   = 1'b0;

  for (genvar ch = 0; ch < 2; ch++) begin : g_chan
    tul_pc_chan #(
        .LeadCycles(LeadCycles)
    ) u_chan (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .reserve_i     (reserve[ch]),
        .cand_i        (chan_cand[ch]),
        .link_rate_i   (link_rate_i),
        .step_i        (step_i),
        .tx_ready_i    (tx_ready_i),
        .word_valid_i  (chan_word_valid_i[ch]),
        .reserved_o    (reserved[ch]),
        .class_o       (reserved_class[ch]),
        .length_o      (reserved_length[ch]),
        .rate_o        (reserved_rate[ch]),
        .wire_units_o  (reserved_units[ch]),
        .pop_first_o   (pop_first[ch]),
        .hazard_o      (hazard[ch]),
        .start_o       (start[ch]),
        .cancel_o      (cancel[ch]),
        .chan_reserve_o(chan_reserve_o[ch]),
        .chan_start_o  (chan_start_o[ch]),
        .chan_cancel_o (chan_cancel_o[ch])
    );
  end

  // Only one channel is booked on the wire at a time, so a plain select is enough.
  chan_e first_chan;
  chan_e start_chan;
  logic  first_express;

  assign first_chan = chan_e'(pop_first[ChanPreemptable]);
  assign start_chan = chan_e'(start[ChanPreemptable]);
  assign first_express = ~pop_first[ChanPreemptable];

  // WIRE
  tul_pc_wire #(
      .LeadCycles(LeadCycles)
  ) u_wire (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .book_i     (|reserve),
      .unbook_i   (|(start | cancel)),
      .start_i    (|start),
      .units_i    (reserved_units[start_chan]),
      .rate_i     (reserved_rate[start_chan]),
      .lead_free_o(lead_free)
  );

  // OUTPUT STAGE
  tul_pc_output u_output (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pop_first_i       (|pop_first),
      .first_chan_i      (first_chan),
      .first_class_i     (reserved_class[first_chan]),
      .first_data_bytes_i(reserved_length[first_chan]),
      .first_rate_i      (reserved_rate[first_chan]),
      .first_express_i   (first_express),
      .first_start_i     (1'b1),
      .first_final_i     (1'b1),
      .hazard_i          (|hazard),
      .start_i           (|start),
      .cancel_i          (|cancel),
      .chan_word_i       (chan_word_i),
      .chan_word_valid_i (chan_word_valid_i),
      .chan_word_ready_o (chan_word_ready_o),
      .chan_done_o       (chan_done_o),
      .tx_valid_o        (tx_valid_o),
      .tx_ready_i        (tx_ready_i),
      .tx_data_o         (tx_data_o),
      .tx_keep_o         (tx_keep_o),
      .tx_last_o         (tx_last_o),
      .tx_express_o      (tx_express_o),
      .tx_start_o        (tx_start_o),
      .tx_frame_cnt_o    (tx_frame_cnt_o),
      .tx_frag_cnt_o     (tx_frag_cnt_o),
      .tx_final_o        (tx_final_o),
      .frag_start_o      (frag_start_o),
      .tx_frame_o        (tx_frame_o)
  );

  // CLASS BUSY
  for (genvar c = 0; c < Classes; c++) begin : g_busy
    logic [1:0] tail_q;
    logic       held;
    logic       ending;

    always_comb begin
      held   = 1'b0;
      ending = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        if (reserved_class[ch] == class_t'(c)) begin
          held   = held | reserved[ch];
          ending = ending | start[ch] | cancel[ch];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q <= '0;
      end else if (ending) begin
        tail_q <= BusyTail;
      end else if (tail_q != '0) begin
        tail_q <= tail_q - 2'd1;
      end
    end

    assign class_busy_o[c] = held | (tail_q != '0);
  end

  // ASSERTIONS
  `TUL_ASSERT_NEVER(TwoFirstPops, &pop_first, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(TwoStarts, &(start | cancel), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(PreemptableReserved, chan_reserve_o[ChanPreemptable].valid, clk_i, rst_ni)

`ifdef TUL_SVA
  // Started frames not yet done, per channel
  logic [1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q | chan_start_o) & ~chan_done_o;
    end
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_pulse_check
    `TUL_ASSERT(DoneAfterStart, chan_done_o[ch] |-> (open_q[ch] || chan_start_o[ch]), clk_i, rst_ni)
    `TUL_ASSERT_NEVER(StartWhileOpen, chan_start_o[ch] && open_q[ch] && !chan_done_o[ch], clk_i,
                      rst_ni)
  end
`endif

endmodule
