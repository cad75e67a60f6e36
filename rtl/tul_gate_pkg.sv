// Gate list entry layout and constants private to the gate control engine.
package tul_gate_pkg;

  import tul_pkg::*;

  // LIST RAM
  localparam int unsigned ListBanks = 2;
  localparam int unsigned ListDepth = ListBanks * ListEntries;
  localparam int unsigned ListAddrWidth = ListIndexWidth + 1;
  localparam logic [CloseWidth-1:0] CloseMax = '1;

  typedef logic [ListAddrWidth-1:0] list_addr_t;
  typedef logic [ListIndexWidth-1:0] list_index_t;
  typedef logic [IntervalWidth-1:0] interval_t;

  // SHARED MODULAR REDUCER
  // The reducer returns (minuend - subtrahend) mod divisor, never negative.
  typedef struct packed {
    logic      start;       // resync: one cycle, change: held until done
    time_ns_t  minuend;
    time_ns_t  subtrahend;
    interval_t divisor;     // nonzero
  } reduce_req_t;

  typedef struct packed {
    logic      done;
    interval_t remainder;
  } reduce_rsp_t;

  // Times relative to the instant are signed and cover two cycle times of 2^32 ns.
  localparam int unsigned RemWidth = 36;
  typedef logic signed [RemWidth-1:0] rem_t;

  // Software fields first, compiler fields after them. The close times count from the entry's
  // end, so 0 means the gate closes when the entry ends.
  typedef struct packed {
    logic                                  last;          // last entry executed in a cycle
    logic                                  hold_known;    // a hold or release entry precedes it
    logic                                  hold;
    logic [NumClasses-1:0][CloseWidth-1:0] close;
    interval_t                             end_offset;
    interval_t                             start_offset;
    interval_t                             interval;
    gate_op_e                              op;
    logic [NumClasses-1:0]                 gates;
  } list_entry_t;

  localparam int unsigned ListWidth = $bits(list_entry_t);

  // TIME BASE
  // A time is a nanosecond count with 16 fraction bits, so 3.2 ns is 209715.2 units.
  localparam int unsigned FracUnitsPerNs = 1 << PtpFracWidth;
  localparam longint unsigned StepLimitFrac =
      (longint'(ClockPeriodPs) + longint'(StepThresholdNs) * 1000) * FracUnitsPerNs / 1000;

  function automatic longint unsigned lead_frac_units(int unsigned cycles);
    return longint'(cycles) * ClockPeriodPs * FracUnitsPerNs / 1000;
  endfunction

  // ENGINE LATENCY
  // Cycles from the 1588 inputs to gate_info_o. The time base adds them to the selection lead.
  localparam int unsigned TimeLatency = 11;
  localparam int unsigned ExecLatency = 3;
  localparam int unsigned EngineLatency = TimeLatency + ExecLatency + 1;

  // The early step goes to step_o in the cycle after the inputs, so that a planned start in that
  // cycle is still cancelled, and the output stage holds it from the cycle after. Samples up to
  // EngineLatency cycles after the step still used the old time, and they reach the reservation
  // 2 cycles later, so step_o stays high until then.
  localparam int unsigned StepLatency = 2;
  localparam int unsigned StepCycles = EngineLatency + 2 - StepLatency;

  // CHANGE MARGIN
  // Wire time of the longest frame at 1 Gb/s, 8 ns per byte
  localparam int unsigned MaxFrameWireNs = (MaxFrameLimit + PreambleBytes + IfgBytes) * 8;

endpackage
