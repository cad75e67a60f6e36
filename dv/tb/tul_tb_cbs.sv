`timescale 1ps / 1ps

module tul_tb_cbs
  import tul_tb_pkg::*;
  import tul_tb_model_pkg::*;
  import tul_tb_gate_model_pkg::gm_open;
  import tul_tb_gate_model_pkg::follows_list;
  import tul_tb_gate_model_pkg::cycle_at;
(
  input  logic        clk_i,
  input  logic        rst_ni,

  // FABRIC
  input  logic        s_axis_tvalid_i,
  input  logic        s_axis_tready_o,
  input  logic [31:0] s_axis_tdata_i,
  input  logic [ 3:0] s_axis_tuser_i,

  // TIME OF DAY
  input  logic [47:0] ptp_sec_i,
  input  logic [29:0] ptp_nsec_i,

  // APB
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [15:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic        pready_o,
  input  logic [31:0] prdata_o,
  input  logic        pslverr_o,

  // TRANSMIT
  input  logic [ 1:0] mac_link_rate_i,
  input  logic        tx_valid_o,
  input  logic        tx_ready_i,
  input  logic [31:0] tx_data_o,
  input  logic [ 3:0] tx_keep_o,
  input  logic        tx_last_o,
  input  logic        tx_express_o,
  input  logic        tx_start_o
);

  // CONSTANTS
  // Credit is kept in tenths of 2^-20 bit, so that every per-cycle increment of the four rates
  // and the 0.8 bit of a tenth of a byte are whole numbers.
  localparam longint FracOne       = 64'd1 << 20;
  localparam longint FinePerBit    = 10 * FracOne;
  localparam longint FinePerUnit   = 8 * FracOne;
  localparam int     OverheadUnits = WireExtraBytes * 10;
  localparam int     TagDepth      = 1 << 17;
  localparam int     SettleCycles  = 64;   // after a mode, slope or rate change
  localparam real    SlackBits     = 256.0;
  localparam int     SlackCycles   = 20;   // store latency and pipeline of the shaper inputs
  localparam int     ChargeDelay   = 2;
  localparam int     SlopeDelay1g  = 9;    // IDLE_SLOPE reaches the 1 Gb/s increment later
  localparam int     LeadBits      = 13 * 32;
  localparam longint ResyncCycles  = 27 + 490;  // old time through the lead, then up to 1.5 us closed

  localparam int ModeStrict    = 0;
  localparam int ModeCbs       = 1;
  localparam int ModeGatedCbs  = 4;

  // CONFIGURATION AS APPLIED
  int          mode [ClassCount];
  logic [19:0] slope [ClassCount];
  int          mode_written [ClassCount];   // waits for the shaper's frame boundary, -1 when none
  int          slope_written [ClassCount];
  longint      mode_due [ClassCount];       // first cycle the boundary may fall in
  longint      slope_written_at [ClassCount];  // access cycle of the pending IDLE_SLOPE write
  longint      last_change [ClassCount];
  int          max_frame;
  bit          class_sent [ClassCount];

  // CREDIT
  // The credit is kept as a range, credit to credit_high. It widens where the gate state is not
  // known (the closure after a step, a change whose CHANGE_TIME is not read back yet) and closes
  // again when the class falls idle.
  longint credit [ClassCount];
  longint credit_high [ClassCount];
  longint wire_left [ClassCount];          // charge still owed, in tenths of a byte
  longint charge_from [ClassCount];         // a fragment is charged from its start plus 2
  int     wire_rate [ClassCount];
  bit     starting [ClassCount];            // a fragment of the class starts in this cycle
  bit     high_waived [ClassCount];         // held off by refused starts, a rate change or a hold
  real    hi_bits [ClassCount];             // below 0 where no bound applies
  real    hi_held [ClassCount];             // largest hiCredit since the credit was last at most 0
  real    short_run_bits [ClassCount];      // windows that need not hold a waiting head, below 0 if all
  int     rank_seen [ClassCount];
  longint lists_seen;                       // lists, change and step state the bounds were taken from
  real    lo_bits [ClassCount];
  bit     bound_reported [ClassCount];
  int     zero_cycles [ClassCount];         // idle at zero credit
  int unsigned bound_checks;
  int unsigned start_checks;
  int unsigned credit_reads_checked;
  int unsigned errors;

  // TRANSMIT PORT
  bit     frag_active;
  int     frag_class;
  int     last_word_class;                  // class whose final word was sent in this cycle
  int     context_class [2];

  // BANDWIDTH WINDOW
  bit     measuring [ClassCount];
  longint measure_first [ClassCount];
  longint measure_last [ClassCount];
  longint measure_bits [ClassCount];
  longint measure_pending_bits [ClassCount];
  int     measure_frames [ClassCount];
  int     measure_rate [ClassCount];
  int     measure_starved [ClassCount];
  bit     measure_rate_moved [ClassCount];

  // CREDIT READS, CREDIT_HI then CREDIT_LO then CREDIT_HI of one class
  int          read_class;
  int          read_step;
  logic [31:0] read_high;
  logic [31:0] read_low;
  longint      read_model;
  longint      read_model_high;

  // CQF
  bit         cqf_enabled;
  int         cqf_odd;
  int         cqf_even;
  int         cqf_phase;                    // 0 undecided, 1 odd open, 2 even open
  longint     cqf_index;                    // CQF cycle count
  int         cqf_last_queue;
  bit         cqf_tag_valid [TagDepth];
  longint     cqf_tag_cycle [TagDepth];     // CQF cycle in which the frame must leave
  bit         cqf_late_allowed;
  int unsigned cqf_checked;
  int unsigned cqf_late;
  int unsigned cqf_overrun_expected [ClassCount];
  bit         gate_previous [ClassCount];

  longint     cycle;
  longint     now_ns;
  logic [1:0] rate_previous;
  longint     rate_changed_at;
  bit         rate_rise_on_wire;

  // REPORTING
  function automatic void report(input string message);
    errors++;
    tb_error({"credit monitor: ", message});
  endfunction

  // ARITHMETIC
  function automatic int units_per_cycle(input int rate);
    case (rate)
      3: return 40;
      2: return 20;
      1: return 10;
      default: return 4;
    endcase
  endfunction

  // 32f, 16f and 8f bits exactly, 3.2f rounded to the nearest 2^-20 bit
  function automatic longint slope_increment(input logic [19:0] fraction, input int rate);
    if (rate == 0) return ((longint'(fraction) * 32 + 5) / 10) * 10;
    return longint'(fraction) * longint'(units_per_cycle(rate)) * 8;
  endfunction

  function automatic longint increment(input int class_index, input int rate);
    return slope_increment(slope[class_index], rate);
  endfunction

  function automatic int slope_delay(input int rate);
    return rate == 0 ? SlopeDelay1g : 1;
  endfunction

  // The shaper keeps the increment of one rate only. A rate change after an IDLE_SLOPE write and
  // before the class takes it at its boundary loads the new slope's increment, from the cycle the
  // written value reaches that rate.
  function automatic longint increment_now(input int class_index, input int rate);
    if (slope_written[class_index] >= 0 && rate_changed_at > slope_written_at[class_index] &&
        cycle >= slope_written_at[class_index] + slope_delay(rate))
      return slope_increment(20'(slope_written[class_index]), rate);
    return increment(class_index, rate);
  endfunction

  function automatic real to_bits(input longint fine);
    return real'(fine) / real'(FinePerBit);
  endfunction

  function automatic real slope_fraction(input int class_index);
    return real'(slope[class_index]) / real'(FracOne);
  endfunction

  function automatic bit is_cbs(input int class_index);
    return mode[class_index] == ModeCbs || mode[class_index] == ModeGatedCbs;
  endfunction

  function automatic real tolerance_bits(input int class_index);
    return SlackBits + real'(SlackCycles) * to_bits(increment(class_index, 3));
  endfunction

  // GATES
  // The gate model of the testbench keeps the lists, their changes and the time steps.
  function automatic bit gate_open(input int class_index, input longint t_ns);
    return gm_open(class_index, t_ns * 1000);
  endfunction

  // ORDER OF SELECTION
  // While preemption is active every express class goes ahead of every preemptable one, and the
  // class number decides within each group.
  function automatic int rank(input int class_index);
    if (preempt_en && mac_verified_now && !class_mode[class_index][4]) return ClassCount + class_index;
    return class_index;
  endfunction

  // GATE WINDOWS
  function automatic real bits_per_ps();
    return 0.8 * real'(units_per_cycle(int'(mac_link_rate_i))) / real'(ClockPs);
  endfunction

  // Longest open time, in bits at the port rate, of consecutive windows of the class in `slot`
  // that are each shorter than `need_bits`. It is below 0 when every window is that short, and 0
  // when none is or the gate never closes.
  function automatic real short_run(input int class_index, input int slot, input real need_bits);
    real    window [tul_tb_gate_model_pkg::GateListDepth];
    int     windows;
    real    run;
    real    best;
    real    scale;
    longint acc;
    longint stop;
    longint open_ps;
    longint first_ps;
    longint period;
    bit     closed_seen;
    bit     all_short;
    int     length;
    length = tul_tb_gate_model_pkg::list_length[slot];
    period = tul_tb_gate_model_pkg::list_cycle[slot];
    scale = bits_per_ps();
    acc = 0;
    open_ps = 0;
    first_ps = 0;
    closed_seen = 1'b0;
    windows = 0;
    for (int i = 0; i < length && acc < period; i++) begin
      stop = acc + tul_tb_gate_model_pkg::list_interval[slot][i];
      if (i == length - 1 || stop > period) stop = period;
      if (tul_tb_gate_model_pkg::list_ctrl[slot][i][class_index]) begin
        open_ps += stop - acc;
      end else begin
        if (!closed_seen) first_ps = open_ps;
        else if (open_ps > 0) begin
          window[windows] = real'(open_ps) * scale;
          windows++;
        end
        closed_seen = 1'b1;
        open_ps = 0;
      end
      acc = stop;
    end
    if (!closed_seen) return 0.0;

    // the window open across the end of the cycle joins its continuation
    if (open_ps + first_ps > 0) begin
      window[windows] = real'(open_ps + first_ps) * scale;
      windows++;
    end
    if (windows == 0) return 0.0;
    all_short = 1'b1;
    for (int i = 0; i < windows; i++) if (window[i] >= need_bits) all_short = 1'b0;
    if (all_short) return -1.0;
    best = 0.0;
    for (int i = 0; i < windows; i++) begin
      run = 0.0;
      for (int k = 0; k < windows && window[(i + k) % windows] < need_bits; k++)
        run += window[(i + k) % windows];
      if (run > best) best = run;
    end
    return best;
  endfunction

  // Short windows the class may wait through. Across a list change or a step the runs of the old
  // and the new list can join, with a cut window between them.
  function automatic real short_windows(input int class_index, input real need_bits);
    real run_old;
    real run_new;
    bit  change_near;
    if (!follows_list(class_index) ||
        !tul_tb_gate_model_pkg::list_valid[tul_tb_gate_model_pkg::SlotOper])
      return 0.0;
    run_old = short_run(class_index, tul_tb_gate_model_pkg::SlotOper, need_bits);
    run_new = run_old;
    change_near = tul_tb_gate_model_pkg::gm_last_step() >= cycle - ResyncCycles;
    if (tul_tb_gate_model_pkg::list_valid[tul_tb_gate_model_pkg::SlotPending]) begin
      run_new = short_run(class_index, tul_tb_gate_model_pkg::SlotPending, need_bits);
      change_near = 1'b1;
    end
    if (run_old < 0.0 || run_new < 0.0) return -1.0;
    if (!change_near) return run_old;
    return run_old + run_new + need_bits;
  endfunction

  function automatic longint lists_now();
    longint state;
    state = tul_tb_gate_model_pkg::list_start[tul_tb_gate_model_pkg::SlotOper] ^
            (tul_tb_gate_model_pkg::list_base[tul_tb_gate_model_pkg::SlotPending] << 3) ^
            (longint'(tul_tb_gate_model_pkg::step_count) << 40);
    state = {state[59:0], tul_tb_gate_model_pkg::gate_enabled,
             tul_tb_gate_model_pkg::gm_last_step() >= cycle - ResyncCycles,
             tul_tb_gate_model_pkg::list_valid[tul_tb_gate_model_pkg::SlotOper],
             tul_tb_gate_model_pkg::list_valid[tul_tb_gate_model_pkg::SlotPending]};
    for (int c = 0; c < ClassCount; c++) state ^= longint'(tul_tb_gate_model_pkg::class_mode[c]) << (4 * c + 8);
    return state;
  endfunction

  // BOUNDS
  // loCredit and hiCredit as the specification derives them from MAX_FRAME, the slopes, the order
  // of selection and, in gated with CBS mode, the windows of the class. A class that is not in a
  // CBS mode and goes ahead of a CBS class leaves hiCredit of that class unchecked once it has sent.
  function automatic void update_bounds();
    real frame_bits;
    real fit_bits;
    real charge_bits;
    real interference;
    real run;
    bit  open_ended;
    int  largest;
    int  next;
    int  cls;
    int  order [ClassCount];
    largest = max_frame - FcsBytes;
    frame_bits  = real'(32 * ((largest + WireExtraBytes + 3) / 4));  // wire held to a whole slot
    fit_bits    = real'(8 * (largest + 12));
    charge_bits = real'(8 * (largest + WireExtraBytes));  // cut or not, the overhead counts once

    lists_seen = lists_now();

    // classes ahead first
    for (int c = 0; c < ClassCount; c++) begin
      rank_seen[c] = rank(c);
      order[c] = c;
    end
    for (int i = 1; i < ClassCount; i++)
      for (int k = i; k > 0 && rank(order[k]) > rank(order[k - 1]); k--) begin
        next = order[k];
        order[k] = order[k - 1];
        order[k - 1] = next;
      end

    for (int i = 0; i < ClassCount; i++) begin
      cls = order[i];
      lo_bits[cls] = -(charge_bits + real'(LeadBits) * slope_fraction(cls));
      hi_bits[cls] = -1.0;
      short_run_bits[cls] = 0.0;
      if (!is_cbs(cls)) continue;
      interference = frame_bits + real'(LeadBits);
      open_ended = 1'b0;
      for (int d = 0; d < ClassCount; d++) begin
        if (d == cls || rank(d) < rank(cls)) continue;
        if (is_cbs(d)) begin
          if (hi_bits[d] < 0.0 || slope_fraction(d) >= 1.0) open_ended = 1'b1;
          else interference += frame_bits + hi_bits[d] / (1.0 - slope_fraction(d));
        end else if (class_sent[d]) begin
          open_ended = 1'b1;
        end
      end

      // a head that waits for a fit: the tail of a window, then the short windows after it
      if (mode[cls] == ModeGatedCbs) begin
        run = short_windows(cls, interference + fit_bits);
        short_run_bits[cls] = run;
        if (run < 0.0) open_ended = 1'b1;
        else interference += interference + fit_bits + run;
      end
      if (!open_ended) hi_bits[cls] = slope_fraction(cls) * interference;
    end
  endfunction

  // CONFIGURATION
  function automatic void reset_state();
    for (int c = 0; c < ClassCount; c++) begin
      mode[c]             = ModeStrict;
      slope[c]            = '0;
      mode_written[c]     = -1;
      slope_written[c]    = -1;
      mode_due[c]         = 0;
      slope_written_at[c] = 0;
      charge_from[c]      = 0;
      starting[c]         = 1'b0;
      high_waived[c]      = 1'b0;
      hi_held[c]          = -1.0;
      last_change[c]      = cycle;
      class_sent[c]       = 1'b0;
      credit[c]           = 0;
      credit_high[c]      = 0;
      wire_left[c]        = 0;
      wire_rate[c]        = 3;
      bound_reported[c]   = 1'b0;
      measuring[c]        = 1'b0;
      gate_previous[c]    = 1'b1;
      cqf_member[c]       = 1'b0;
      cqf_overrun_expected[c] = 0;
      zero_cycles[c]      = 0;
    end
    max_frame       = MaxFrameDefault;
    frag_active     = 1'b0;
    last_word_class = -1;
    context_class[0] = -1;
    context_class[1] = -1;
    read_step       = 0;
    cqf_enabled     = 1'b0;
    cqf_phase       = 0;
    cqf_index       = 0;
    cqf_last_queue  = -1;
    cqf_choice_now  = -1;
    update_bounds();
  endfunction

  // Pending values whose boundary has come, at the end of a cycle in which the class owes no
  // charge or starts a fragment. A fragment that starts there is charged under the new values.
  function automatic void apply_mode(input int class_index);
    bit was_cbs;
    bit changed;
    was_cbs = is_cbs(class_index);
    changed = 1'b0;
    if (mode_written[class_index] >= 0 && cycle >= mode_due[class_index]) begin
      mode[class_index] = mode_written[class_index];
      mode_written[class_index] = -1;
      changed = 1'b1;
    end
    if (slope_written[class_index] >= 0 &&
        cycle >= slope_written_at[class_index] + slope_delay(int'(mac_link_rate_i))) begin
      slope[class_index] = 20'(slope_written[class_index]);
      slope_written[class_index] = -1;
      changed = 1'b1;
    end
    if (!changed) return;
    tb_note($sformatf("class %0d takes mode %0d slope %05h, credit %0.1f bits", class_index,
                      mode[class_index], slope[class_index], to_bits(credit[class_index])));
    if (was_cbs != is_cbs(class_index)) begin
      credit[class_index] = 0;
      credit_high[class_index] = 0;
    end
    last_change[class_index]    = cycle;
    bound_reported[class_index] = 1'b0;
    update_bounds();
  endfunction

  function automatic void set_cqf_pair(input logic [31:0] data);
    for (int c = 0; c < ClassCount; c++) cqf_member[c] = 1'b0;
    cqf_enabled = data[0];
    cqf_odd     = int'(data[6:4]);
    cqf_even    = int'(data[10:8]);
    if (cqf_enabled) begin
      cqf_member[cqf_odd]  = 1'b1;
      cqf_member[cqf_even] = 1'b1;
    end
    cqf_phase      = 0;
  endfunction

  function automatic void apb_write(input logic [15:0] address, input logic [31:0] data);
    int class_index;
    if (address >= RegClassBase && address < RegClassBase + RegClassStride * ClassCount) begin
      class_index = int'((address - RegClassBase) / RegClassStride);
      case ((address - RegClassBase) % RegClassStride)
        RegClassMode: begin
          mode_written[class_index] = int'(data[2:0]);
          mode_due[class_index]     = cycle + 1;
        end
        RegIdleSlope: begin
          slope_written[class_index]    = int'(data[19:0]);
          slope_written_at[class_index] = cycle;
        end
        default: ;
      endcase
      return;
    end
    case (address)
      RegMaxFrame: begin
        max_frame = int'(data[11:0]);
        update_bounds();
      end
      RegCqfPair: set_cqf_pair(data);
      default: ;
    endcase
  endfunction

  // CREDIT READS
  function automatic void check_credit_read(input int class_index);
    longint value;
    longint dut_fine;
    real    difference;
    value = longint'({{24{read_high[7]}}, read_high[7:0], read_low});
    dut_fine = value * 10;
    difference = to_bits(dut_fine - read_model);
    if (difference < 0.0) difference = -difference;
    credit_reads_checked++;
    if (read_high[31:8] != {24{read_high[7]}})
      report($sformatf("CREDIT_HI of class %0d is %08h, not sign-extended", class_index, read_high));
    if (dut_fine > read_model_high) difference = to_bits(dut_fine - read_model_high);
    else if (dut_fine >= read_model) difference = 0.0;
    if (difference > tolerance_bits(class_index))
      report($sformatf("class %0d credit reads %0.1f bits, the model has %0.1f to %0.1f bits",
                       class_index, to_bits(dut_fine), to_bits(read_model),
                       to_bits(read_model_high)));
  endfunction

  function automatic void apb_read(input logic [15:0] address, input logic [31:0] data);
    int class_index;
    logic [15:0] offset;
    if (address < RegClassBase || address >= RegClassBase + RegClassStride * ClassCount) return;
    class_index = int'((address - RegClassBase) / RegClassStride);
    offset = (address - RegClassBase) % RegClassStride;
    if (offset == RegCreditHi) begin
      if (read_step == 2 && read_class == class_index && data == read_high)
        check_credit_read(class_index);
      read_step  = 1;
      read_class = class_index;
      read_high  = data;
    end else if (offset == RegCreditLo && read_step == 1 && read_class == class_index) begin
      read_step  = 2;
      read_low   = data;
      read_model = credit[class_index];
      read_model_high = credit_high[class_index];
    end else begin
      read_step = 0;
    end
  endfunction

  // TRANSMIT PORT
  function automatic int class_of_tag(input logic [31:0] tag);
    int frame;
    if (tag == 0 || tag_frame[tag % MaxFrames] == 0) return -1;
    frame = tag_frame[tag % MaxFrames] - 1;
    if (fr_tag[frame] != tag) return -1;
    return fr_class[frame];
  endfunction

  function automatic void check_cqf_start(input logic [31:0] tag, input int class_index);
    int index;
    index = int'(tag % TagDepth);
    if (!cqf_tag_valid[index]) return;
    cqf_tag_valid[index] = 1'b0;
    if (cqf_index == cqf_tag_cycle[index] && gate_open(class_index, now_ns)) begin
      cqf_checked++;
    end else if (cqf_index > cqf_tag_cycle[index] && cqf_late_allowed) begin
      cqf_late++;
    end else begin
      report($sformatf("CQF frame %08h of queue %0d left in CQF cycle %0d, expected cycle %0d",
                       tag, class_index, cqf_index, cqf_tag_cycle[index]));
    end
  endfunction

  function automatic void start_fragment();
    int context_index;
    int class_index;
    real start_bits;
    real allowance;
    context_index = tx_express_o ? 0 : 1;
    if (tx_start_o) begin
      class_index = class_of_tag(tx_data_o);
      context_class[context_index] = class_index;
    end else begin
      class_index = context_class[context_index];
    end
    frag_active = 1'b1;
    frag_class  = class_index;
    if (class_index < 0) return;
    if (!class_sent[class_index]) begin
      class_sent[class_index] = 1'b1;
      update_bounds();
    end

    // A frame of a CBS class starts on credit that is not negative. Under a gate it may start
    // with the credit of the lead missing, when its gate closed inside the lead and reopened.
    if (tx_start_o && is_cbs(class_index) && cycle > last_change[class_index] + SettleCycles) begin
      start_checks++;
      start_bits = to_bits(credit_high[class_index]);
      allowance = SlackBits + 2.0 * to_bits(increment(class_index, 3));
      if (mode[class_index] == ModeGatedCbs) allowance += real'(LeadBits) * slope_fraction(class_index);
      if (start_bits < -allowance)
        report($sformatf("class %0d frame %08h started at cycle %0d with credit %0.1f bits",
                         class_index, tx_data_o, cycle, start_bits));
    end
    if (tx_start_o && cqf_enabled) check_cqf_start(tx_data_o, class_index);

    // bandwidth window: each frame counts once the next one has started
    if (tx_start_o && measuring[class_index]) begin
      if (measure_first[class_index] < 0) begin
        measure_first[class_index] = cycle;
        measure_rate[class_index]  = int'(mac_link_rate_i);
      end else begin
        measure_bits[class_index] += measure_pending_bits[class_index];
        measure_frames[class_index]++;
      end
      measure_last[class_index] = cycle;
      measure_pending_bits[class_index] = 8 * WireExtraBytes;
      if (int'(mac_link_rate_i) != measure_rate[class_index]) measure_rate_moved[class_index] = 1'b1;
    end

    // The overhead of a frame is charged with its first fragment only. A continuation's preamble,
    // mCRC and gap are overhead of preemption, which IEEE 802.1Q keeps out of the reserved rate.
    if (wire_left[class_index] == 0) charge_from[class_index] = cycle + ChargeDelay;
    if (tx_start_o) wire_left[class_index] += OverheadUnits;
    wire_rate[class_index] = int'(mac_link_rate_i);
    starting[class_index]  = 1'b1;
  endfunction

  function automatic void transmit_cycle();
    int bytes;
    last_word_class = -1;
    for (int c = 0; c < ClassCount; c++) starting[c] = 1'b0;
    if (!tx_valid_o) return;
    if (!frag_active) begin
      if (!tx_ready_i) begin
        for (int c = 0; c < ClassCount; c++) high_waived[c] = 1'b1;
        return;
      end
      start_fragment();
    end
    bytes = tx_last_o ? int'(tx_keep_o[0]) + int'(tx_keep_o[1]) + int'(tx_keep_o[2]) +
                        int'(tx_keep_o[3]) : 4;
    if (frag_class >= 0) begin
      wire_left[frag_class] += 10 * bytes;
      if (measuring[frag_class]) measure_pending_bits[frag_class] += 8 * bytes;
    end
    if (tx_last_o) begin
      frag_active = 1'b0;
      last_word_class = frag_class;
    end
  endfunction

  // CQF RECEPTION
  // The member closed at t_ns, else the one chosen in the last cycle with exactly one closed
  function automatic int cqf_queue_at(input longint t_ns);
    bit odd_open;
    bit even_open;
    if (!cqf_enabled) return -1;
    odd_open  = gate_open(cqf_odd, t_ns);
    even_open = gate_open(cqf_even, t_ns);
    if (!odd_open && even_open) return cqf_odd;
    if (!even_open && odd_open) return cqf_even;
    if (cqf_last_queue != cqf_odd && cqf_last_queue != cqf_even) return -1;
    return cqf_last_queue;
  endfunction

  function automatic void cqf_receive();
    int queue;
    int index;
    if (!(cqf_enabled && s_axis_tvalid_i && s_axis_tready_o && s_axis_tuser_i[3])) return;
    if (!cqf_member[s_axis_tuser_i[2:0]]) return;
    queue = cqf_choice_now;
    if (queue < 0) return;
    index = int'(s_axis_tdata_i % TagDepth);
    cqf_tag_valid[index] = 1'b1;

    // the next CQF cycle in which the chosen queue is open
    if ((queue == cqf_odd && cqf_phase == 2) || (queue == cqf_even && cqf_phase == 1))
      cqf_tag_cycle[index] = cqf_index + 1;
    else
      cqf_tag_cycle[index] = cqf_index + 2;
  endfunction

  function automatic void cqf_track();
    logic [ClassCount-1:0] gates;
    int phase;
    if (!cqf_enabled) return;
    for (int c = 0; c < ClassCount; c++) gates[c] = gate_open(c, now_ns);
    phase = 0;
    if (gates[cqf_odd] && !gates[cqf_even]) phase = 1;
    if (gates[cqf_even] && !gates[cqf_odd]) phase = 2;
    if (phase != 0 && phase != cqf_phase) begin
      if (cqf_phase != 0) cqf_index++;
      cqf_phase = phase;
    end
    if (phase != 0) cqf_last_queue = phase == 1 ? cqf_even : cqf_odd;

    // a member whose gate closes with frames still queued overruns
    for (int c = 0; c < ClassCount; c++) begin
      if (cqf_member[c] && gate_previous[c] && !gates[c] && queued_waiting(c) > 0)
        cqf_overrun_expected[c]++;
      gate_previous[c] = gates[c];
    end
  endfunction

  // The model keeps a frame in its queue until the negedge after its final word.
  function automatic int queued_waiting(input int class_index);
    int waiting;
    waiting = queue_count[class_index];
    if ((frag_active && frag_class == class_index) || last_word_class == class_index) waiting--;
    return waiting < 0 ? 0 : waiting;
  endfunction

  // GATE AT THE CURRENT TIME
  // Returned as {may be open, may be closed}. For a lead after a step the block can still show the
  // time before it, and then it holds gated classes closed for up to 1.5 us. A change whose
  // CHANGE_TIME has not been read back may already be in force, and the cycle of the old list
  // before it may be extended in its last entry.
  function automatic logic [1:0] gate_view(input int class_index);
    logic [1:0] view;
    bit         open;
    longint     now_ps;
    longint     old_ps;
    longint     earliest;
    int         entry;
    int         oper;
    int         pending;
    open = gate_open(class_index, now_ns);
    view = {open, !open};
    if (!follows_list(class_index)) return view;
    now_ps = now_ns * 1000;

    // step
    for (int s = tul_tb_gate_model_pkg::step_count - 1; s >= 0; s--) begin
      if (tul_tb_gate_model_pkg::step_cycle[s] < cycle - ResyncCycles) break;
      if (tul_tb_gate_model_pkg::step_slack[s] >= 0 || !tul_tb_gate_model_pkg::step_listed[s]) continue;
      old_ps = tul_tb_gate_model_pkg::gm_time_at(tul_tb_gate_model_pkg::step_cycle[s] - 1) +
               (cycle - tul_tb_gate_model_pkg::step_cycle[s] + 1) * ClockPs;
      view[0] = 1'b1;
      if (gm_open(class_index, old_ps)) view[1] = 1'b1;
    end

    // change time not read back
    oper    = tul_tb_gate_model_pkg::SlotOper;
    pending = tul_tb_gate_model_pkg::SlotPending;
    if (!tul_tb_gate_model_pkg::list_valid[pending] || tul_tb_gate_model_pkg::pending_known) return view;
    earliest = tul_tb_gate_model_pkg::earliest_change();
    if (tul_tb_gate_model_pkg::list_base[pending] > earliest) earliest = tul_tb_gate_model_pkg::list_base[pending];
    if (tul_tb_gate_model_pkg::list_valid[oper] && tul_tb_gate_model_pkg::list_ext[oper] > 0 &&
        now_ps >= earliest - tul_tb_gate_model_pkg::list_ext[oper]) begin
      entry = tul_tb_gate_model_pkg::entry_at(oper, tul_tb_gate_model_pkg::list_cycle[oper] - 1,
                                              tul_tb_gate_model_pkg::list_cycle[oper]);
      open = tul_tb_gate_model_pkg::list_ctrl[oper][entry][class_index];
      view |= {open, !open};
    end
    if (now_ps >= earliest) begin
      cycle_at(pending, now_ps);
      entry = tul_tb_gate_model_pkg::entry_at(pending, now_ps - tul_tb_gate_model_pkg::found_start,
                                              tul_tb_gate_model_pkg::found_length);
      open = tul_tb_gate_model_pkg::list_ctrl[pending][entry][class_index];
      view |= {open, !open};
    end
    return view;
  endfunction

  // One cycle of the credit rules from `value`
  function automatic longint credit_after(input int class_index, input longint value,
                                          input bit open, input bit waiting, input bit owed,
                                          input longint drained, input int rate);
    if (open && (waiting || owed || value < 0)) value += increment_now(class_index, rate);
    value -= drained * FinePerUnit;
    if (open && !waiting && wire_left[class_index] == 0 && value > 0) value = 0;
    return value;
  endfunction

  // CREDIT STEP
  function automatic void credit_cycle();
    int         rate;
    logic [1:0] view;
    bit         waiting;
    bit         owed;
    bit         order_moved;
    longint     drained;
    longint     low [2];
    longint     high [2];
    real        bits;
    real        bits_high;
    real        tolerance;
    rate = int'(mac_link_rate_i);
    order_moved = 1'b0;
    for (int c = 0; c < ClassCount; c++) if (rank(c) != rank_seen[c]) order_moved = 1'b1;
    if (order_moved || lists_now() != lists_seen) update_bounds();
    for (int c = 0; c < ClassCount; c++) begin
      owed = wire_left[c] > 0;
      drained = 0;
      if (owed && cycle >= charge_from[c]) begin
        drained = wire_left[c] < units_per_cycle(wire_rate[c]) ? wire_left[c]
                                                                  : units_per_cycle(wire_rate[c]);
        wire_left[c] -= drained;
      end
      if (!is_cbs(c)) begin
        credit[c] = 0;
        credit_high[c] = 0;
        cbs_ready_history[c][cycle % CbsHistoryDepth] =
            cycle > last_change[c] + SettleCycles && mode_written[c] < 0;
        if (!owed || starting[c]) apply_mode(c);
        continue;
      end

      // rise while open and waiting, owed or in debt, fall by the bytes on the wire
      view    = gate_view(c);
      waiting = queued_waiting(c) > 0;
      for (int g = 0; g < 2; g++) begin
        low[g]  = view[g] ? credit_after(c, credit[c], g == 1, waiting, owed, drained, rate)
                          : 64'h7FFF_FFFF_FFFF_FFFF;
        high[g] = view[g] ? credit_after(c, credit_high[c], g == 1, waiting, owed, drained, rate)
                          : -64'h7FFF_FFFF_FFFF_FFFF;
      end
      credit[c]      = low[0] < low[1] ? low[0] : low[1];
      credit_high[c] = high[0] > high[1] ? high[0] : high[1];

      // hiCredit in force: the largest since the credit was last at most 0
      if (credit_high[c] <= 0 && wire_left[c] == 0) begin
        high_waived[c] = 1'b0;
        hi_held[c] = hi_bits[c];
      end else if (hi_bits[c] < 0.0 || hi_held[c] < 0.0) begin
        hi_held[c] = -1.0;
      end else if (hi_bits[c] > hi_held[c]) begin
        hi_held[c] = hi_bits[c];
      end

      // a hold in force holds a preemptable class off without limit
      if (rank(c) < ClassCount && preempt_en && mac_verified_now && hold_possible && waiting)
        high_waived[c] = 1'b1;

      // bandwidth window needs the class backlogged throughout
      if (measuring[c] && measure_first[c] >= 0 && !waiting && wire_left[c] == 0)
        measure_starved[c]++;

      zero_cycles[c] = (credit[c] == 0 && credit_high[c] == 0 && wire_left[c] == 0) ?
                       zero_cycles[c] + 1 : 0;
      bits = to_bits(credit[c]);
      bits_high = to_bits(credit_high[c]);
      tolerance = tolerance_bits(c);
      cbs_ready_history[c][cycle % CbsHistoryDepth] =
          (bits >= tolerance || zero_cycles[c] > SlackCycles) && cycle > last_change[c] + SettleCycles &&
          mode_written[c] < 0 && slope_written[c] < 0;

      // credit bounds, on the part of the range that the block must reach
      if (cycle > last_change[c] + SettleCycles) begin
        bound_checks++;
        if (bits_high < lo_bits[c] - tolerance ||
            (hi_held[c] >= 0.0 && !high_waived[c] && bits > hi_held[c] + tolerance)) begin
          if (!bound_reported[c])
            report($sformatf("class %0d credit %0.1f to %0.1f bits outside loCredit %0.1f and hiCredit %0.1f",
                             c, bits, bits_high, lo_bits[c], hi_held[c]));
          bound_reported[c] = 1'b1;
        end else begin
          bound_reported[c] = 1'b0;
        end
      end
      if (!owed || starting[c]) apply_mode(c);
    end
  endfunction

  // BANDWIDTH WINDOW API
  function automatic void measure_begin(input int class_index);
    measuring[class_index]            = 1'b1;
    measure_first[class_index]        = -1;
    measure_last[class_index]         = -1;
    measure_bits[class_index]         = 0;
    measure_pending_bits[class_index] = 0;
    measure_frames[class_index]       = 0;
    measure_starved[class_index]      = 0;
    measure_rate_moved[class_index]   = 1'b0;
  endfunction

  function automatic void measure_end(input int class_index);
    measuring[class_index] = 1'b0;
  endfunction

  // Bits of the frames from the first start to the last start of the window, over the port rate
  // in that time
  function automatic real measured_fraction(input int class_index);
    longint span;
    span = measure_last[class_index] - measure_first[class_index];
    if (measure_first[class_index] < 0 || span <= 0) return 0.0;
    return real'(measure_bits[class_index]) /
           (real'(span) * 0.8 * real'(units_per_cycle(measure_rate[class_index])));
  endfunction

  function automatic real credit_bits(input int class_index);
    return to_bits(credit_high[class_index]);
  endfunction

  // MAIN
  initial begin
    cycle = 0;
    errors = 0;
    bound_checks = 0;
    start_checks = 0;
    credit_reads_checked = 0;
    cqf_checked = 0;
    cqf_late = 0;
    cqf_late_allowed = 1'b0;
    rate_previous = 2'd3;
    rate_changed_at = 0;
    for (int i = 0; i < TagDepth; i++) cqf_tag_valid[i] = 1'b0;
    cbs_model_active = 1'b1;
    reset_state();
  end

  // The queue choice for a start word in the next cycle, from that cycle's time of day.
  always @(negedge clk_i) begin
    #1;
    cqf_choice_now = cqf_queue_at(longint'(ptp_sec_i) * 64'd1000000000 + longint'(ptp_nsec_i));
  end

  always @(posedge clk_i) begin
    cycle++;
    now_ns = longint'(ptp_sec_i) * 64'd1000000000 + longint'(ptp_nsec_i);
    if (!rst_ni) begin
      reset_state();
    end else begin
      // A fragment of the old rate is charged slower than the new increment rises, which the
      // interference behind hiCredit leaves out. After a rise in rate a fragment of any class
      // also holds the wire for more cycles than its bits take at the new rate, so every class
      // that waits behind it is waived as well.
      if (mac_link_rate_i != rate_previous) begin
        rate_changed_at = cycle;
        rate_rise_on_wire = 1'b0;
        for (int c = 0; c < ClassCount; c++)
          if (wire_left[c] > 0 && mac_link_rate_i > rate_previous) rate_rise_on_wire = 1'b1;
        for (int c = 0; c < ClassCount; c++) begin
          last_change[c] = cycle;
          if (wire_left[c] > 0 || rate_rise_on_wire) high_waived[c] = 1'b1;
        end
        update_bounds();
      end
      rate_previous = mac_link_rate_i;
      if (psel_i && penable_i && pready_o && !pslverr_o) begin
        if (pwrite_i) apb_write(paddr_i, pwdata_i);
        else apb_read(paddr_i, prdata_o);
      end
      cqf_receive();
      cqf_track();
      transmit_cycle();
      credit_cycle();
    end
  end

endmodule
