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

    output logic        req_o,
    output list_addr_t  addr_o,
    input  list_entry_t rdata_i, // one cycle after req_o

    output logic        done_o,
    output interval_t   pos_o,    // target minus its cycle start
    output list_index_t index_o,
    output list_entry_t entry_o,  // entry in force at the target
    output list_entry_t first_o   // entry 0
);

  `include "tul_assert.svh"

  typedef enum logic [3:0] {
    RsIdle,
    RsTarget,
    RsOrder,
    RsSelect,
    RsDistance,
    RsReduce,
    RsPosition,
    RsBisect,
    RsProbe,
    RsProbeData,
    RsCompare,
    RsFinal,
    RsFinalData,
    RsFirst,
    RsFirstData
  } resync_state_e;

  resync_state_e state_q;
  time_ns_t      target_q;
  time_ns_t      base_q;
  time_ns_t      after_q;
  time_ns_t      ahead_q;
  time_ns_t      distance_q;
  logic          before_q;  // target before the base time
  interval_t     cycle_q;
  interval_t     pos_q;
  interval_t     probe_q;
  list_index_t   low_q;
  list_index_t   high_q;
  list_index_t   mid;
  logic          bank_q;
  list_entry_t   entry_q;
  list_entry_t   first_q;
  logic          done_q;
  logic          reduce_start;
  logic          reduce_done;
  interval_t     reduce_rem;

  // Times before the base time are placed by extending the list backwards.
  tul_gate_modreduce u_reduce (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (reduce_start),
      .dividend_i (distance_q),
      .divisor_i  (cycle_q),
      .done_o     (reduce_done),
      .remainder_o(reduce_rem)
  );

  assign reduce_start = state_q == RsDistance;
  assign mid = list_index_t'(({1'b0, low_q} + {1'b0, high_q} + 1'b1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RsIdle;
      target_q   <= '0;
      base_q     <= '0;
      after_q    <= '0;
      ahead_q    <= '0;
      distance_q <= '0;
      before_q   <= 1'b0;
      cycle_q    <= '0;
      pos_q      <= '0;
      probe_q    <= '0;
      low_q      <= '0;
      high_q     <= '0;
      bank_q     <= 1'b0;
      entry_q    <= '0;
      first_q    <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        cycle_q  <= cycle_i;
        bank_q   <= bank_i;
        low_q    <= '0;
        high_q   <= list_index_t'(effective_i - 1'b1);
        target_q <= time_i;
        base_q   <= base_i;
        state_q  <= RsTarget;
      end else begin
        unique case (state_q)
          RsIdle: ;
          RsTarget: begin
            target_q <= target_q + TimeWidth'(AheadNs);
            state_q  <= RsOrder;
          end
          RsOrder: begin
            before_q <= target_q < base_q;
            after_q  <= target_q - base_q;
            ahead_q  <= base_q - target_q;
            state_q  <= RsSelect;
          end
          RsSelect: begin
            distance_q <= before_q ? ahead_q : after_q;
            state_q    <= RsDistance;
          end
          RsDistance: state_q <= RsReduce;
          RsReduce: if (reduce_done) state_q <= RsPosition;
          RsPosition: begin
            pos_q   <= (before_q && reduce_rem != '0) ? cycle_q - reduce_rem : reduce_rem;
            state_q <= RsBisect;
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
            if (probe_q <= pos_q) begin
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

  assign done_o  = done_q;
  assign pos_o   = pos_q;
  assign index_o = low_q;
  assign entry_o = entry_q;
  assign first_o = first_q;

  // ASSERTIONS
  `TUL_ASSERT(search_in_range, state_q == RsBisect |-> low_q <= high_q, clk_i, rst_ni)
  `TUL_ASSERT(
      found_entry_holds_target,
      done_q |-> entry_q.start_offset <= pos_q && (entry_q.last || pos_q < entry_q.end_offset),
      clk_i, rst_ni)

endmodule
