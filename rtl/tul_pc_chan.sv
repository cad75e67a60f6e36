// Reservation of one read channel, from the candidate to the planned start.
`include "tul_assert.svh"

module tul_pc_chan
  import tul_pkg::*;
#(
    parameter int unsigned LeadCycles = TxLeadCycles - 2  // candidate cycle to planned start
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          reserve_i,
    input  logic          resume_i,        // continue the started frame, no buffer manager pulses
    /* verilator lint_off UNUSEDSIGNAL */
    input  cand_t         cand_i,          // valid is checked by assertion only
    /* verilator lint_on UNUSEDSIGNAL */
    input  link_rate_e    link_rate_i,
    input  link_rate_e    sample_rate_i,   // link rate at the selection sample
    input  logic          step_i,
    input  logic          tx_ready_i,
    input  logic          word_valid_i,
    output logic          reserved_o,      // reserved and not started
    output logic          resume_o,
    output class_t        class_o,
    output len_t          length_o,
    output link_rate_e    rate_o,
    output wire_t         wire_units_o,
    output logic          pop_first_o,     // planned start minus one
    output logic          hazard_o,        // planned start, first word withheld
    output logic          start_o,
    output logic          cancel_o,
    output chan_reserve_t chan_reserve_o,
    output logic          chan_start_o,
    output logic          chan_cancel_o
);

  localparam int unsigned LeadWidth = $clog2(LeadCycles);
  localparam logic [LeadWidth-1:0] LeadLoad = LeadWidth'(LeadCycles - 2);

  // RESERVATION STATE
  logic                       reserved_q;
  logic                       resume_q;
  class_t                     class_q;
  len_t                       length_q;
  link_rate_e                 rate_q;
  wire_t                      wire_units_q;
  logic       [LeadWidth-1:0] lead_q;
  logic                       launch_q;
  logic                       step_seen_q;
  logic                       first_missing_q;
  wire_t                      wire_bytes;

  assign wire_bytes = wire_t'(cand_i.length) + wire_t'(OverheadBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q      <= 1'b0;
      resume_q        <= 1'b0;
      class_q         <= '0;
      length_q        <= '0;
      rate_q          <= Rate10G;
      wire_units_q    <= '0;
      lead_q          <= '0;
      launch_q        <= 1'b0;
      step_seen_q     <= 1'b0;
      first_missing_q <= 1'b0;
    end else begin
      if (reserve_i) begin
        reserved_q   <= 1'b1;
        resume_q     <= resume_i;
        class_q      <= cand_i.tclass;
        length_q     <= cand_i.length;
        rate_q       <= sample_rate_i;
        wire_units_q <= (wire_bytes << 3) + (wire_bytes << 1);
        lead_q       <= LeadLoad;
        step_seen_q  <= step_i;
      end else begin
        if (launch_q) begin
          reserved_q <= 1'b0;
        end
        if (lead_q != '0) begin
          lead_q <= lead_q - 1'b1;
        end
        if (reserved_q && step_i) begin
          step_seen_q <= 1'b1;
        end
      end
      launch_q        <= pop_first_o;
      first_missing_q <= pop_first_o & ~word_valid_i;
    end
  end

  assign reserved_o = reserved_q;
  assign resume_o = resume_q;
  assign class_o = class_q;
  assign length_o = length_q;
  assign rate_o = rate_q;
  assign wire_units_o = wire_units_q;
  assign pop_first_o = reserved_q & ~launch_q & (lead_q == '0);

  // LAUNCH DECISION
  // The rate and step checks also gate tx_valid_o in the start cycle, so that a cancelled first
  // word is never taken by the MAC.
  assign hazard_o = launch_q & ((link_rate_i != rate_q) | step_i | step_seen_q | first_missing_q);
  assign start_o = launch_q & ~hazard_o & tx_ready_i;
  assign cancel_o = launch_q & ~start_o;

  // BUFFER MANAGER PULSES
  // A resume continues a frame that the channel already holds as started, so the buffer manager
  // sees none of its reservation, start or cancel.
  chan_reserve_t chan_reserve_q;
  logic          chan_start_q;
  logic          chan_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_reserve_q <= '0;
      chan_start_q   <= 1'b0;
      chan_cancel_q  <= 1'b0;
    end else begin
      chan_reserve_q.valid  <= reserve_i & ~resume_i;
      chan_reserve_q.tclass <= cand_i.tclass;
      chan_start_q          <= start_o & ~resume_q;
      chan_cancel_q         <= cancel_o & ~resume_q;
    end
  end

  assign chan_reserve_o = chan_reserve_q;
  assign chan_start_o   = chan_start_q;
  assign chan_cancel_o  = chan_cancel_q;

  // ASSERTIONS
  `TUL_ASSERT_NEVER(ReserveWhileReserved, reserve_i && reserved_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ReserveWithoutCand, reserve_i && !cand_i.valid, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(FirstWordMissing, pop_first_o && !word_valid_i, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(StartAndCancel, chan_start_o && chan_cancel_o, clk_i, rst_ni)
  `TUL_ASSERT(StartFollowsLaunch, (chan_start_o || chan_cancel_o) |-> $past(launch_q), clk_i,
              rst_ni)
  `TUL_ASSERT(LaunchAfterLead, pop_first_o |-> $past(reserve_i, LeadCycles - 1), clk_i, rst_ni)
  `TUL_ASSERT(ReservePulse, chan_reserve_o.valid |=> !chan_reserve_o.valid, clk_i, rst_ni)
  `TUL_ASSERT(StartPulse, chan_start_o |=> !chan_start_o, clk_i, rst_ni)
  `TUL_ASSERT(CancelPulse, chan_cancel_o |=> !chan_cancel_o, clk_i, rst_ni)

endmodule
