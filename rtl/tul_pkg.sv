// Shared widths, enums and inter-unit structs of the egress scheduler.
package tul_pkg;

  // CLOCK AND PORT
  localparam int unsigned ClockPeriodPs = 3200;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned KeepWidth = 4;

  // CLASSES
  localparam int unsigned NumClasses = 8;
  localparam int unsigned ClassWidth = 3;
  typedef logic [ClassWidth-1:0] class_t;

  // CELL BUFFER
  localparam int unsigned NumCells = 512;
  localparam int unsigned CellWidth = 9;
  localparam int unsigned CellCountWidth = 10;  // 0 to 512
  localparam int unsigned CellBytes = 128;
  localparam int unsigned RowBytes = 32;
  localparam int unsigned RowWidth = 256;
  localparam int unsigned RowsPerCell = 4;
  localparam int unsigned RowInCellWidth = 2;
  localparam int unsigned WordsPerRow = 8;
  localparam int unsigned WordInRowWidth = 3;
  localparam int unsigned RowAddrWidth = 11;  // 2048 rows
  localparam int unsigned DataMacros = 8;
  localparam int unsigned MacroRows = 256;

  typedef logic [CellWidth-1:0] cell_t;
  typedef logic [CellCountWidth-1:0] cell_count_t;
  typedef logic [RowWidth-1:0] row_t;

  // FRAME SIZES
  // Lengths count fabric bytes, which exclude the FCS.
  localparam int unsigned LenWidth = 12;
  localparam int unsigned MinFabricBytes = 60;
  localparam int unsigned MaxFrameLimit = 2048;  // frame bytes, FCS included
  localparam int unsigned MaxFrameDefault = 1522;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned PreambleBytes = 8;
  localparam int unsigned IfgBytes = 12;
  localparam int unsigned OverheadBytes = PreambleBytes + FcsBytes + IfgBytes;

  // Head drop and remainder discard margin of 3.3 ns, one time advance rounded up, in units of
  // 0.2 ns and in whole ns for 1 Gb/s
  localparam int unsigned DropMarginFifths = 17;
  localparam int unsigned DropMargin1GNs = 4;
  localparam int unsigned MinFragDataBytes = 60;
  localparam int unsigned FragStepBytes = 64;
  typedef logic [LenWidth-1:0] len_t;

  // LINK RATE AND WIRE TIME
  // Wire time is counted in tenths of a byte time so that every rate drains a whole number per cycle.
  typedef enum logic [1:0] {
    Rate1G  = 2'd0,
    Rate2G5 = 2'd1,
    Rate5G  = 2'd2,
    Rate10G = 2'd3
  } link_rate_e;

  localparam int unsigned WireUnitsPerByte = 10;
  localparam int unsigned WireWidth = 16;
  typedef logic [WireWidth-1:0] wire_t;

  function automatic logic [5:0] wire_units_per_cycle(link_rate_e rate);
    case (rate)
      Rate1G:  return 6'd4;
      Rate2G5: return 6'd10;
      Rate5G:  return 6'd20;
      default: return 6'd40;
    endcase
  endfunction

  function automatic logic [3:0] slot_cycles(link_rate_e rate);
    case (rate)
      Rate1G:  return 4'd10;
      Rate2G5: return 4'd4;
      Rate5G:  return 4'd2;
      default: return 4'd1;
    endcase
  endfunction

  // Tenths of a nanosecond per byte time
  function automatic logic [6:0] deci_ns_per_byte(link_rate_e rate);
    case (rate)
      Rate1G:  return 7'd80;
      Rate2G5: return 7'd32;
      Rate5G:  return 7'd16;
      default: return 7'd8;
    endcase
  endfunction

  // SELECTION LEAD
  // Gate information sampled by selection in cycle t describes instant t + TxLeadCycles, and a
  // frame chosen from that sample leaves the port with its first word in cycle t + TxLeadCycles.
  localparam int unsigned TxLeadCycles = 12;
  localparam int unsigned ChanLatencyMax = 8;  // reservation to first word at the channel output
  localparam int unsigned StoreLatencyMax = 16;
  localparam int unsigned FreeReturnLatency = 2;

  // TIME
  localparam int unsigned PtpSecWidth = 48;
  localparam int unsigned PtpNsecWidth = 30;
  localparam int unsigned PtpFracWidth = 16;
  localparam int unsigned TimeWidth = 64;  // nanoseconds since the epoch
  localparam int unsigned TimeLeftWidth = 18;
  localparam int unsigned StepThresholdNs = 8;
  localparam int unsigned AdjustToleranceFrac = 256;  // 2^-16 ns around 3.2 ns per cycle
  typedef logic [TimeWidth-1:0] time_ns_t;
  typedef logic [TimeLeftWidth-1:0] time_left_t;
  localparam time_left_t TimeLeftMax = '1;
  localparam int unsigned TenthsLeftWidth = TimeLeftWidth + 4;
  typedef logic [3:0] frac_tenths_t;
  typedef logic [TenthsLeftWidth-1:0] tenths_left_t;
  localparam tenths_left_t TenthsLeftMax = TenthsLeftWidth'(10 * TimeLeftMax);

  // GATE CONTROL LIST
  localparam int unsigned ListEntries = 1024;
  localparam int unsigned ListIndexWidth = 10;
  localparam int unsigned ListLenWidth = 11;  // 0 to 1024
  localparam int unsigned IntervalWidth = 32;
  localparam int unsigned MinIntervalNs = 32;
  localparam int unsigned CloseWidth = 16;

  typedef enum logic [1:0] {
    GateOpSetStates   = 2'd0,
    GateOpSetAndHold  = 2'd1,
    GateOpSetAndRelease = 2'd2
  } gate_op_e;

  // CLASS MODES
  typedef enum logic [2:0] {
    ModeStrict   = 3'd0,
    ModeCbs      = 3'd1,
    ModeCqf      = 3'd2,
    ModeGated    = 3'd3,
    ModeGatedCbs = 3'd4
  } class_mode_e;

  // SHAPER
  // idleSlope is a fraction of the port rate in Q0.20. Credit is in bits with 20 fraction bits.
  localparam int unsigned IdleSlopeWidth = 20;
  localparam int unsigned CreditFracBits = 20;
  localparam int unsigned IncrWidth = 26;
  localparam int unsigned CreditWidth = 40;
  typedef logic [IncrWidth-1:0] incr_t;
  typedef logic signed [CreditWidth-1:0] credit_t;
  localparam int unsigned ShaperDebitWidth = IncrWidth;  // charge of one cycle
  localparam int unsigned ShaperOwedWidth = LenWidth + 4 + CreditFracBits;  // charge of a fragment
  localparam int unsigned SlopeStages = 8;  // IDLE_SLOPE write to its 1 Gb/s increment

  // DROP REASONS
  typedef enum logic [2:0] {
    DropShort   = 3'd0,
    DropLong    = 3'd1,
    DropKeep    = 3'd2,
    DropNoCell  = 3'd3,
    DropAborted = 3'd4,
    DropNoWindow = 3'd5,  // head frame longer than the longest window of its class
    DropRemainder = 3'd6  // preempted remainder left with no usable window
  } drop_reason_e;
  localparam int unsigned NumDropReasons = 7;
  localparam int unsigned NumFabricDropReasons = 5;

  // CONFIGURATION FROM THE REGISTER FILE
  typedef struct packed {
    class_mode_e mode;
    logic        preemptable;
    logic [IdleSlopeWidth-1:0] idle_slope;
    incr_t       incr_1g;  // 3.2 x idle_slope, rounded
    cell_count_t cells_reserved;
    cell_count_t cells_max;
  } class_cfg_t;

  typedef struct packed {
    len_t        max_frame;  // frame bytes, FCS included
    logic [1:0]  add_frag_size;
    logic        preempt_enable;
    logic        cqf_enable;
    class_t      cqf_odd;
    class_t      cqf_even;
  } global_cfg_t;

  typedef struct packed {
    logic        gate_enabled;
    logic        admin_write;  // pulse: an admin parameter register was written
    logic [NumClasses-1:0] admin_gate_states;
    logic [ListLenWidth-1:0] admin_list_len;
    logic [IntervalWidth-1:0] admin_cycle_time;
    logic [IntervalWidth-1:0] admin_cycle_ext;
    logic [PtpSecWidth-1:0] admin_base_sec;
    logic [PtpNsecWidth-1:0] admin_base_nsec;
  } gate_cfg_t;

  // Gate list window access from APB; one word of one entry per request
  typedef struct packed {
    logic        valid;
    logic        write;
    logic        oper;  // 0 admin bank, 1 operational bank
    logic [ListIndexWidth-1:0] index;
    logic        word;  // 0 gate states and operation, 1 interval
    logic [31:0] wdata;
  } list_req_t;

  typedef struct packed {
    logic        done;
    logic        error;
    logic [31:0] rdata;
  } list_rsp_t;

  typedef struct packed {
    logic        gate_enabled;
    logic        config_pending;
    logic        list_locked;  // from ConfigChange until the copy-back ends
    logic [NumClasses-1:0] oper_gate_states;
    logic [ListLenWidth-1:0] oper_list_len;
    logic [IntervalWidth-1:0] oper_cycle_time;
    logic [IntervalWidth-1:0] oper_cycle_ext;
    logic [PtpSecWidth-1:0] oper_base_sec;
    logic [PtpNsecWidth-1:0] oper_base_nsec;
    time_ns_t    config_change_time;
    logic [15:0] config_change_error;
  } gate_status_t;

  // GATE ENGINE TO SELECTION AND ENQUEUE
  // Valid for the transmit instant, TxLeadCycles after the cycle it is presented in.
  typedef struct packed {
    logic        open;
    time_left_t  time_left;  // ns until the gate closes, saturated
    time_left_t  longest;    // longest open window of the class in the operational list, saturated
    time_left_t  released;   // the same, counted only from instants with no hold in force
    frac_tenths_t frac_tenths;  // fraction of the instant, rounded up to tenths of a ns
    tenths_left_t tenths_left;  // 10 x time_left - frac_tenths
  } gate_info_t;

  // BUFFER MANAGER TO SELECTION
  typedef struct packed {
    logic        valid;
    len_t        length;  // fabric bytes of the head frame
  } head_info_t;

  // ENQUEUE TO BUFFER MANAGER
  typedef struct packed {
    logic        valid;
    logic        first;  // first cell of a frame
    class_t      tclass;
  } alloc_req_t;

  typedef struct packed {
    logic        valid;
    cell_t       cell_id;
  } alloc_rsp_t;

  typedef struct packed {
    logic        valid;
    cell_t       cell_id;
    logic [RowInCellWidth-1:0] row;
    row_t        data;
  } row_wr_t;

  typedef struct packed {
    logic        valid;
    len_t        length;
  } commit_t;

  // SELECTION TO PREEMPTION CONTROLLER
  typedef struct packed {
    logic        valid;
    class_t      tclass;
    len_t        length;
  } cand_t;

  // READ CHANNELS
  typedef enum logic {
    ChanExpress     = 1'b0,
    ChanPreemptable = 1'b1
  } chan_e;

  typedef struct packed {
    logic        valid;
    class_t      tclass;
  } chan_reserve_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic        last;  // last word of the frame
  } chan_word_t;

  // PREEMPTION CONTROLLER TO SHAPER AND COUNTERS
  typedef struct packed {
    logic        valid;
    class_t      tclass;
    logic [LenWidth:0] wire_bytes;  // data bytes plus this fragment's overhead
    link_rate_e  rate;
    logic        first;  // first fragment of its frame, or a whole frame
  } frag_start_t;

  typedef struct packed {
    logic        valid;
    class_t      tclass;
  } class_event_t;

  typedef struct packed {
    logic        valid;
    class_t      tclass;
    drop_reason_e reason;
  } drop_event_t;

endpackage
