// Finds the cycle position and the entry in force of the operational list after a time step.
module tul_gate_resync
  import tul_pkg::*;
  import tul_gate_pkg::*;
#(
    parameter int unsigned AheadNs = 1024  // the list is placed for the step instant plus this
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         start_i,
    input time_ns_t                     time_i,       // instant of the step
    input time_ns_t                     base_i,
    input interval_t                    cycle_i,
    input logic      [ListLenWidth-1:0] effective_i,
    input logic                         bank_i,

    input logic                       change_valid_i,
    input time_ns_t                   change_gap_i,    // change time minus time_i
    input logic     [IntervalWidth:0] cycle_ext_i,     // cycle time plus extension

    output logic        req_o,
    output list_addr_t  addr_o,
    input  list_entry_t rdata_i, // one cycle after req_o

    output reduce_req_t reduce_req_o,
    input  reduce_rsp_t reduce_rsp_i,

    output logic                            done_o,
    output logic        [IntervalWidth+1:0] pos_o,        // target minus its cycle start
    output logic                            stretched_o,  // the cycle runs on to the change
    output logic        [  IntervalWidth:0] len_o,
    output list_index_t                     index_o,
    output list_entry_t                     entry_o,      // entry in force at the target
    output list_entry_t                     first_o       // entry 0
);

  `include "tul_assert.svh"

  typedef enum logic [3:0] {
    RsIdle,
    RsReduce,
    RsAlign,
    RsBisect,
    RsProbe,
    RsProbeData,
    RsCompare,
    RsFinal,
    RsFinalData,
    RsFirst,
    RsFirstData
  } resync_state_e;

  // The search starts 71 cycles after start_i whatever the reducer took, so that the list reads
  // and the reopening of the gates after a step keep a fixed place.
  localparam int unsigned AlignCycles = 4;
  localparam int unsigned PosWidth = IntervalWidth + 2;
  localparam int unsigned GapWidth = IntervalWidth + 2;
  localparam int unsigned SpanWidth = IntervalWidth + 3;

  resync_state_e                 state_q;
  logic          [          1:0] align_q;
  logic          [ PosWidth-1:0] pos_q;
  interval_t                     probe_q;
  list_index_t                   low_q;
  list_index_t                   high_q;
  list_index_t                   mid;
  logic                          bank_q;
  list_entry_t                   entry_q;
  list_entry_t                   first_q;
  logic                          done_q;

  // TARGET IN AN EXTENSION
  // A target past the nominal end of a cycle that the pending change extends belongs to that
  // cycle, so its position is moved on by one cycle time, or by two when the extension holds a
  // whole cycle before the target. The bisection then ends on the last entry by itself. Two cycle
  // times are enough even when the extended cycle starts further back, because a close of the
  // last entry that is not saturated then lies before the target either way.
  logic          [ GapWidth-1:0] gap_q;  // change time minus the step instant, below 2^34 ns
  logic                          gap_far_q;
  logic                          gap_ahead_q;
  logic          [SpanWidth-1:0] len_q;  // change time minus the cycle start
  logic                          stretched_q;
  logic          [SpanWidth-1:0] len_plus;
  logic                          fits_once;
  logic                          fits_twice;

  assign len_plus   = len_q + SpanWidth'(cycle_i);
  assign fits_once  = gap_ahead_q && !gap_far_q && len_q <= SpanWidth'(cycle_ext_i);
  assign fits_twice = fits_once && len_plus <= SpanWidth'(cycle_ext_i);

  // REDUCER REQUEST
  // The operands are registered with the start, and the reducer takes them in the next cycle, so
  // the adder of the lead stays off the path from time_i to the reducer. Times before the base
  // time are placed by extending the list backwards.
  time_ns_t  minuend_q;
  time_ns_t  subtrahend_q;
  interval_t divisor_q;

  assign reduce_req_o.start      = start_i;
  assign reduce_req_o.minuend    = minuend_q;
  assign reduce_req_o.subtrahend = subtrahend_q;
  assign reduce_req_o.divisor    = divisor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      minuend_q    <= '0;
      subtrahend_q <= '0;
      divisor_q    <= '0;
    end else if (start_i) begin
      minuend_q    <= time_i + TimeWidth'(AheadNs);
      subtrahend_q <= base_i;
      divisor_q    <= cycle_i;
    end
  end

  assign mid = list_index_t'(({1'b0, low_q} + {1'b0, high_q} + 1'b1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RsIdle;
      align_q     <= '0;
      pos_q       <= '0;
      probe_q     <= '0;
      low_q       <= '0;
      high_q      <= '0;
      bank_q      <= 1'b0;
      gap_q       <= '0;
      gap_far_q   <= 1'b1;
      gap_ahead_q <= 1'b0;
      len_q       <= '0;
      stretched_q <= 1'b0;
      entry_q     <= '0;
      first_q     <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        bank_q      <= bank_i;
        low_q       <= '0;
        high_q      <= list_index_t'(effective_i - 1'b1);
        state_q     <= RsReduce;
        gap_q       <= change_gap_i[GapWidth-1:0];
        gap_far_q   <= !change_valid_i || change_gap_i[TimeWidth-1:GapWidth] != '0;
        stretched_q <= 1'b0;
      end else begin
        unique case (state_q)
          RsIdle:  ;
          RsReduce: begin
            if (reduce_rsp_i.done) begin
              pos_q   <= PosWidth'(reduce_rsp_i.remainder);
              align_q <= 2'(AlignCycles - 1);
              state_q <= RsAlign;
            end
          end
          RsAlign: begin
            unique case (align_q)
              2'd3: begin
                len_q       <= SpanWidth'(gap_q) - SpanWidth'(AheadNs) + SpanWidth'(pos_q);
                gap_ahead_q <= gap_q > GapWidth'(AheadNs);
              end
              2'd2: len_q <= len_plus;
              2'd1: begin
                stretched_q <= fits_once;
                if (fits_twice) begin
                  len_q <= len_plus;
                  pos_q <= pos_q + PosWidth'({cycle_i, 1'b0});
                end else if (fits_once) begin
                  pos_q <= pos_q + PosWidth'(cycle_i);
                end
              end
              default: ;
            endcase
            if (align_q == '0) begin
              state_q <= RsBisect;
            end else begin
              align_q <= align_q - 1'b1;
            end
          end
          RsBisect: begin
            if (low_q == high_q) begin
              state_q <= RsFinal;
            end else begin
              state_q <= RsProbe;
            end
          end
          RsProbe: state_q <= RsProbeData;
          RsProbeData: begin
            probe_q <= rdata_i.start_offset;
            state_q <= RsCompare;
          end
          RsCompare: begin
            if (PosWidth'(probe_q) <= pos_q) begin
              low_q <= mid;
            end else begin
              high_q <= mid - 1'b1;
            end
            state_q <= RsBisect;
          end
          RsFinal: state_q <= RsFinalData;
          RsFinalData: begin
            entry_q <= rdata_i;
            state_q <= RsFirst;
          end
          RsFirst: state_q <= RsFirstData;
          RsFirstData: begin
            first_q <= rdata_i;
            done_q  <= 1'b1;
            state_q <= RsIdle;
          end
          default: state_q <= RsIdle;
        endcase
      end
    end
  end

  always_comb begin
    req_o  = 1'b0;
    addr_o = {bank_q, low_q};
    unique case (state_q)
      RsProbe: begin
        req_o  = 1'b1;
        addr_o = {bank_q, mid};
      end
      RsFinal: req_o = 1'b1;
      RsFirst: begin
        req_o  = 1'b1;
        addr_o = {bank_q, list_index_t'(0)};
      end
      default: ;
    endcase
  end

  assign done_o      = done_q;
  assign pos_o       = pos_q;
  assign stretched_o = stretched_q;
  assign len_o       = stretched_q ? len_q[IntervalWidth:0] : {1'b0, cycle_i};
  assign index_o     = low_q;
  assign entry_o     = entry_q;
  assign first_o     = first_q;

  // ASSERTIONS
  `TUL_ASSERT(search_in_range, state_q == RsBisect |-> low_q <= high_q, clk_i, rst_ni)
  `TUL_ASSERT(
      found_entry_holds_target,
      done_q |-> PosWidth'(entry_q.start_offset) <= pos_q
                 && (entry_q.last || pos_q < PosWidth'(entry_q.end_offset)),
      clk_i, rst_ni)
  `TUL_ASSERT(stretched_entry_last, done_q && stretched_q |-> entry_q.last, clk_i, rst_ni)
  `TUL_ASSERT(
      stretched_in_extension,
      done_q && stretched_q |-> pos_q >= PosWidth'(cycle_i) && SpanWidth'(pos_q) < len_q
                                && len_q <= SpanWidth'(cycle_ext_i),
      clk_i, rst_ni)

endmodule
