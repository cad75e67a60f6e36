`timescale 1ps / 1ps

package tul_tb_pkg;

  // SPECIFICATION CONSTANTS
  localparam int     ClassCount      = 8;
  localparam int     CellCount       = 512;
  localparam int     WordsPerCell    = 32;
  localparam longint TxLeadCycles    = 12;
  localparam longint CancelRestartCycles = 16;  // cancelled planned start to the retried first word
  localparam longint StoreLatencyMax = 16;
  localparam int     MinFabricBytes  = 60;
  localparam int     FcsBytes        = 4;
  localparam int     WireExtraBytes  = 24;  // preamble and SMD, FCS, interframe gap
  localparam longint ClockPs         = 3200;
  localparam longint ReadyRiseCycles = 3;

  // REGISTER MAP
  localparam logic [15:0] RegId            = 16'h0000;
  localparam logic [15:0] RegCtrl          = 16'h0004;
  localparam logic [15:0] RegStatus        = 16'h0008;
  localparam logic [15:0] RegIrqStatus     = 16'h000C;
  localparam logic [15:0] RegIrqEnable     = 16'h0010;
  localparam logic [15:0] RegErrorAddr     = 16'h0014;
  localparam logic [15:0] RegMaxFrame      = 16'h0018;
  localparam logic [15:0] RegAddFragSize   = 16'h001C;
  localparam logic [15:0] RegCqfPair       = 16'h0020;
  localparam logic [15:0] RegFreeCells     = 16'h0024;
  localparam logic [15:0] RegHoldAdvance   = 16'h0028;
  localparam logic [15:0] RegReleaseAdvance = 16'h002C;
  localparam logic [15:0] RegOrphanWords   = 16'h0030;

  localparam logic [15:0] RegGateCtrl        = 16'h0040;
  localparam logic [15:0] RegAdminGateStates = 16'h0044;
  localparam logic [15:0] RegAdminListLen    = 16'h0048;
  localparam logic [15:0] RegAdminCycleTime  = 16'h004C;
  localparam logic [15:0] RegAdminCycleExt   = 16'h0050;
  localparam logic [15:0] RegAdminBaseNsec   = 16'h0054;
  localparam logic [15:0] RegAdminBaseSecLo  = 16'h0058;
  localparam logic [15:0] RegAdminBaseSecHi  = 16'h005C;
  localparam logic [15:0] RegOperGateStates  = 16'h0060;
  localparam logic [15:0] RegChangeErrors    = 16'h0084;

  localparam logic [15:0] RegClassBase   = 16'h0100;
  localparam logic [15:0] RegClassStride = 16'h0040;
  localparam logic [15:0] RegClassMode   = 16'h0000;
  localparam logic [15:0] RegIdleSlope   = 16'h0004;
  localparam logic [15:0] RegCellLimits  = 16'h0008;
  localparam logic [15:0] RegCellsHeld   = 16'h000C;
  localparam logic [15:0] RegCreditLo    = 16'h0010;
  localparam logic [15:0] RegCreditHi    = 16'h0014;
  localparam logic [15:0] RegTxFrames    = 16'h0018;
  localparam logic [15:0] RegDropShort   = 16'h001C;
  localparam logic [15:0] RegDropLong    = 16'h0020;
  localparam logic [15:0] RegDropKeep    = 16'h0024;
  localparam logic [15:0] RegDropNocell  = 16'h0028;
  localparam logic [15:0] RegDropAborted = 16'h002C;
  localparam logic [15:0] RegCqfOverrun  = 16'h0030;
  localparam logic [15:0] RegDropNowindow  = 16'h0034;
  localparam logic [15:0] RegDropRemainder = 16'h0038;

  localparam logic [15:0] AdminWindowBase = 16'h4000;
  localparam logic [15:0] OperWindowBase  = 16'h6000;

  localparam logic [31:0] IdValue         = 32'h5453_4E31;
  localparam int          MaxFrameDefault = 1522;

  // COUNTER KINDS
  localparam int CntTxFrames    = 0;
  localparam int CntDropShort   = 1;
  localparam int CntDropLong    = 2;
  localparam int CntDropKeep    = 3;
  localparam int CntDropNocell  = 4;
  localparam int CntDropAborted = 5;
  localparam int CntCqfOverrun  = 6;
  localparam int CntCellsHeld   = 7;
  localparam int CntKinds       = 8;

  // FRAME FATES
  localparam int FateUnknown     = 0;
  localparam int FatePending     = 1;  // in reception
  localparam int FateQueued      = 2;
  localparam int FateLeft        = 3;
  localparam int FateDropShort   = 4;
  localparam int FateDropLong    = 5;
  localparam int FateDropKeep    = 6;
  localparam int FateDropNocell  = 7;
  localparam int FateDropAborted = 8;
  localparam int FateFlushed     = 9;  // lost to a reset
  localparam int FateDiscarded   = 10; // preempted remainder discarded
  localparam int FateDropUnfit   = 11; // head frame longer than every window of its class

  // READY MODES
  localparam int ReadyAlways = 0;
  localparam int ReadyRandom = 1;

  typedef struct packed {
    int         bad_keep_word;
    logic [3:0] bad_keep;
    bit         no_start;
    int         extra_start_word;
    int         abort_after_words;
    bit         noisy_class;
  } fab_opt_t;

  localparam int FabOptBits = $bits(fab_opt_t);

  // CYCLE NUMBER
  // Cycle n is the posedge at 1600 ps + n x 3200 ps and the time up to the next posedge.
  function automatic longint unsigned tb_now();
    if ($time < ClockPs / 2) return 0;
    return ($time - ClockPs / 2) / ClockPs;
  endfunction

  // ERRORS
  bit              tb_trace = 1'b0;
  int              tb_errors = 0;
  int              tb_error_print_limit = 200;

  function automatic void tb_error(input string msg);
    tb_errors++;
    if (tb_errors <= tb_error_print_limit) $display("ERROR %0d: %s", tb_now(), msg);
    else if (tb_errors == tb_error_print_limit + 1) $display("ERROR further errors not printed");
  endfunction

  function automatic void tb_note(input string msg);
    if (tb_trace) $display("TRACE %0d: %s", tb_now(), msg);
  endfunction

  function automatic void tb_info(input string msg);
    $display("INFO %0d: %s", tb_now(), msg);
  endfunction

  // HELPERS
  function automatic fab_opt_t fab_opt_none();
    fab_opt_t opt;
    opt = '0;
    opt.bad_keep_word    = -1;
    opt.extra_start_word = -1;
    return opt;
  endfunction

  function automatic int keep_ones(input logic [3:0] keep);
    return int'(keep[0]) + int'(keep[1]) + int'(keep[2]) + int'(keep[3]);
  endfunction

  function automatic bit keep_is_final(input logic [3:0] keep);
    return keep == 4'b0001 || keep == 4'b0011 || keep == 4'b0111 || keep == 4'b1111;
  endfunction

  function automatic logic [3:0] keep_for_bytes(input int bytes);
    case (bytes)
      1: return 4'b0001;
      2: return 4'b0011;
      3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic int slot_period(input logic [1:0] rate);
    case (rate)
      2'd3: return 1;
      2'd2: return 2;
      2'd1: return 4;
      default: return 10;
    endcase
  endfunction

  function automatic int wire_units_per_cycle(input logic [1:0] rate);
    case (rate)
      2'd3: return 40;
      2'd2: return 20;
      2'd1: return 10;
      default: return 4;
    endcase
  endfunction

  // Whole cycles a fragment of `bytes` data bytes keeps the wire busy
  function automatic longint wire_cycles(input int bytes, input logic [1:0] rate);
    longint tenths;
    longint per_cycle;
    tenths    = 64'(WireExtraBytes + bytes) * 10;
    per_cycle = longint'(wire_units_per_cycle(rate));
    return (tenths + per_cycle - 1) / per_cycle;
  endfunction

  function automatic int cells_for_words(input int words);
    return (words + WordsPerCell - 1) / WordsPerCell;
  endfunction

  // Payload byte `index` of a frame, tag first
  function automatic logic [7:0] payload_byte(input int unsigned tag, input int cls, input int len,
                                              input int unsigned seed, input int index);
    logic [31:0] mix;
    case (index)
      0: return tag[7:0];
      1: return tag[15:8];
      2: return tag[23:16];
      3: return tag[31:24];
      4: return 8'(cls);
      5: return 8'hA5;
      6: return len[7:0];
      7: return len[15:8];
      default: begin
        mix = seed * 32'h9E37_79B1 + 32'(index) * 32'h85EB_CA6B + tag;
        mix = mix ^ (mix >> 15);
        mix = mix * 32'h2C1B_3C6D;
        mix = mix ^ (mix >> 12);
        return mix[7:0];
      end
    endcase
  endfunction

  // FNV-1a over the bytes of a frame
  localparam logic [63:0] HashInit  = 64'hCBF2_9CE4_8422_2325;
  localparam logic [63:0] HashPrime = 64'h0000_0100_0000_01B3;

  function automatic logic [63:0] hash_byte(input logic [63:0] hash, input logic [7:0] value);
    return (hash ^ {56'd0, value}) * HashPrime;
  endfunction

  function automatic logic [63:0] hash_word(input logic [63:0] hash, input logic [31:0] data,
                                            input int bytes);
    logic [63:0] result;
    result = hash;
    for (int b = 0; b < bytes; b++) result = hash_byte(result, data[8*b+:8]);
    return result;
  endfunction

  // PORT EVENTS OF THE CURRENT CYCLE
  // Set by the port models at the posedge, consumed by the model at the next negedge.
  bit              ev_fab_valid;
  logic [31:0]     ev_fab_data;
  logic [3:0]      ev_fab_keep;
  bit              ev_fab_last;
  logic [3:0]      ev_fab_user;

  bit              ev_apb_valid;
  bit              ev_apb_write;
  logic [15:0]     ev_apb_addr;
  logic [31:0]     ev_apb_wdata;
  logic [3:0]      ev_apb_strb;
  logic [31:0]     ev_apb_rdata;
  bit              ev_apb_err;
  bit              ev_apb_exp_err;
  bit              ev_apb_check_read;

  bit              ev_tx_done;
  logic [63:0]     ev_tx_hash;
  int              ev_tx_len;
  logic [31:0]     ev_tx_tag;
  longint unsigned ev_tx_port_time;
  int              ev_tx_fragments;
  bit              ev_tx_after_refusal;
  longint          ev_tx_wire;
  bit              ev_tx_start;  // a fragment started in this cycle
  bit              ev_tx_refused;
  bit              ev_tx_express;

  // TRANSMIT PORT STATE
  bit              mac_in_fragment;
  longint          mac_wire_free = 0;   // first cycle the wire is free
  longint          mac_last_refusal = -1000;
  longint          mac_last_start = -1000;
  longint          mac_last_rate_change = -1000;
  logic [1:0]      mac_rate_now = 2'd3;
  bit              mac_verified_now;
  int              mac_open_class = -1;  // class of the preempted frame awaiting its remainder
  longint          mac_remainder_end = -1000;  // cycle of the last word of the last remainder
  bit              hold_possible;  // a hold may be in force within a lead of this cycle
  bit              dut_in_reset = 1'b1;
  longint          last_reset_release = 0;

  // SHAPER AND CQF STATE
  // Kept by tul_tb_cbs. The queue choice for a start word in the current cycle is settled just
  // after the negedge before it, so the monitors and the model read the same value.
  localparam int CbsHistoryDepth = 8192;

  bit              cbs_model_active = 1'b0;
  bit              cbs_ready_history [ClassCount][CbsHistoryDepth];
  bit              cqf_member [ClassCount];
  int              cqf_choice_now = -1;

  function automatic int fabric_queue(input int user_class);
    if (cqf_member[user_class] && cqf_choice_now >= 0) return cqf_choice_now;
    return user_class;
  endfunction

  // The shaper certainly allows a start of the class in cycle `at`, which is never taken for
  // granted within a few dozen cycles of a mode or slope change
  function automatic bit cbs_allows(input int cls, input longint at);
    if (!cbs_model_active || at < 0) return 1'b0;
    return cbs_ready_history[cls][at % CbsHistoryDepth];
  endfunction

endpackage
