// Wire occupancy in tenths of a byte time, shared by both channels.
`include "tul_assert.svh"

module tul_pc_wire
  import tul_pkg::*;
#(
    parameter int unsigned LeadCycles = TxLeadCycles - 2  // candidate cycle to planned start
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       book_i,      // reservation made
    input  logic       unbook_i,    // booked fragment started or cancelled
    input  logic       start_i,     // first word of a fragment transferred
    input  wire_t      units_i,     // wire units of that fragment, gap included
    input  link_rate_e rate_i,
    input  logic       cut_i,       // cut of the fragment on the wire decided now
    input  wire_t      freed_i,     // units that cut gives back
    output logic       lead_free_o  // free by the planned start of a reservation made now
);

  function automatic wire_t lead_units(link_rate_e rate);
    case (rate)
      Rate1G:  return wire_t'(LeadCycles * wire_units_per_cycle(Rate1G));
      Rate2G5: return wire_t'(LeadCycles * wire_units_per_cycle(Rate2G5));
      Rate5G:  return wire_t'(LeadCycles * wire_units_per_cycle(Rate5G));
      default: return wire_t'(LeadCycles * wire_units_per_cycle(Rate10G));
    endcase
  endfunction

  // BOOKING
  logic booked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      booked_q <= 1'b0;
    end else if (book_i) begin
      booked_q <= 1'b1;
    end else if (unbook_i) begin
      booked_q <= 1'b0;
    end
  end

  // DRAIN
  // The wire keeps draining at the rate of the fragment that filled it, because the link rate is
  // only taken up again by the next fragment.
  wire_t                    wire_q;
  wire_t                    wire_d;
  wire_t                    wire_left;
  link_rate_e               drain_rate_q;
  logic       [WireWidth:0] drained;

  // A cut never gives back more than the data not yet presented, so wire_cut cannot wrap. The
  // subtraction runs beside the cut decision, which only selects its result.
  wire_t                    wire_cut;

  assign wire_cut  = wire_q - freed_i;
  assign wire_left = cut_i ? wire_cut : wire_q;
  assign drained   = {1'b0, wire_left} - (WireWidth + 1)'(wire_units_per_cycle(drain_rate_q));

  always_comb begin
    if (start_i) begin
      wire_d = units_i - wire_t'(wire_units_per_cycle(rate_i));
    end else if (drained[WireWidth]) begin
      wire_d = '0;
    end else begin
      wire_d = drained[WireWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_q       <= '0;
      drain_rate_q <= Rate10G;
    end else begin
      wire_q <= wire_d;
      if (start_i) begin
        drain_rate_q <= rate_i;
      end
    end
  end

  assign lead_free_o = ~booked_q & (cut_i ? (wire_cut <= lead_units(
      drain_rate_q
  )) : (wire_q <= lead_units(
      drain_rate_q
  )));

  // ASSERTIONS
  `TUL_ASSERT_NEVER(DoubleBooked, book_i && booked_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(StartOnBusyWire, start_i && wire_q != '0, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(StartUnbooked, start_i && !booked_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(UnbookUnbooked, unbook_i && !booked_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CutBeyondWire, cut_i && freed_i > wire_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(CutAndStart, start_i && cut_i, clk_i, rst_ni)

endmodule
