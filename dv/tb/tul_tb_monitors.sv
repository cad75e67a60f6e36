`timescale 1ps / 1ps

module tul_tb_monitors (
  input  logic        clk_i,
  input  logic        rst_ni,

  // FABRIC
  input  logic        s_axis_tvalid_i,
  input  logic        s_axis_tready_o,
  input  logic [31:0] s_axis_tdata_i,
  input  logic [ 3:0] s_axis_tkeep_i,
  input  logic        s_axis_tlast_i,
  input  logic [ 3:0] s_axis_tuser_i,

  // TIME OF DAY
  input  logic [47:0] ptp_sec_i,
  input  logic [29:0] ptp_nsec_i,
  input  logic [15:0] ptp_frac_i,

  // APB
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [15:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  input  logic        pready_o,
  input  logic [31:0] prdata_o,
  input  logic        pslverr_o,

  // MAC STATUS
  input  logic [ 1:0] mac_link_rate_i,
  input  logic        mac_verified_i,

  // TRANSMIT STREAM
  input  logic        tx_valid_o,
  input  logic        tx_ready_i,
  input  logic [31:0] tx_data_o,
  input  logic [ 3:0] tx_keep_o,
  input  logic        tx_last_o,
  input  logic        tx_express_o,
  input  logic        tx_start_o,
  input  logic [ 1:0] tx_frame_cnt_o,
  input  logic [ 1:0] tx_frag_cnt_o,
  input  logic        tx_final_o,

  input  logic        irq_o,

  output int unsigned errors_o
);

  // CONSTANTS
  localparam int NumClasses = 8;
  localparam int NumCells = 512;
  localparam int CellWords = 32;
  localparam int TxLeadCycles = 12;
  localparam int StoreLatencyMax = 16;
  localparam int ReadyRiseCycles = 3;
  localparam int CancelDelayCycles = 16;
  localparam int RingDepth = 1024;
  localparam int QuietCycles = 32;
  localparam int StableCycles = 4;
  localparam int CyclePs = 3200;
  localparam int LogDepth = 4096;

  localparam int ReasonShort = 0;
  localparam int ReasonLong = 1;
  localparam int ReasonKeep = 2;
  localparam int ReasonNocell = 3;
  localparam int ReasonAborted = 4;
  localparam int NumReasons = 5;

  localparam int KindUnmapped = 0;
  localparam int KindReadOnly = 1;
  localparam int KindReadWrite = 2;
  localparam int KindWriteClear = 3;
  localparam int KindAdminWindow = 4;
  localparam int KindOperWindow = 5;
  localparam int KindUnaligned = 6;

  // ERROR REPORTING
  int unsigned error_count;
  assign errors_o = error_count;

  // Errors go to the testbench count, errors_o only repeats the monitor share of it.
  import tul_tb_pkg::tb_error;
  import tul_tb_gate_model_pkg::*;

  task automatic report(input string message);
    error_count++;
    tb_error({"monitor: ", message});
  endtask

  // MODEL STATE
  longint cycle;
  int released_cycles;                      // posedges with rst_ni high since the last reset
  bit reset_previous;                       // rst_ni low at the previous edge
  bit ever_released;
  int quiet_cycles;                         // cycles without a transfer at either port
  int ready_high_cycles;                    // consecutive cycles with tx_ready_i high
  int rate_stable_cycles;
  int verified_stable_cycles;
  logic verified_previous;
  int config_stable_cycles;                 // cycles since a write that changes selection
  logic [1:0] rate_history [16];

  // Register model, indexed by word address
  logic [31:0] reg_value [16384];
  bit reg_known [16384];
  bit config_change_seen;
  bit gate_enable_seen;
  bit cqf_enable_seen;
  bit preempt_enable;
  bit class_preemptable [NumClasses];
  int unsigned read_checks;                 // read data compared against the model
  int unsigned response_checks;             // PSLVERR compared against the model

  // Admission model
  int free_cells;
  int held [NumClasses];
  int reserved [NumClasses];
  int maximum [NumClasses];
  int max_frame;
  int returned [NumClasses];

  // Counters
  int unsigned drop_count [NumClasses][NumReasons];
  int unsigned tx_frames [NumClasses];
  int unsigned orphan_words;

  // Frame in reception
  bit rx_active;
  bit rx_dropped;
  int rx_class;
  int rx_words;
  int rx_cells;
  int rx_max_frame;
  logic [31:0] rx_word0;
  logic [31:0] rx_sum;

  // Stored frames, one ring per class
  logic [31:0] stored_word0 [NumClasses][RingDepth];
  logic [31:0] stored_sum [NumClasses][RingDepth];
  int stored_length [NumClasses][RingDepth];
  int stored_cells [NumClasses][RingDepth];
  longint stored_tlast [NumClasses][RingDepth];
  bit     stored_open [NumClasses][RingDepth];  // head drop verdict left open
  int          verdict;
  int          resolved_index;
  logic [31:0] resolved;
  int stored_head [NumClasses];
  int stored_count [NumClasses];
  int stored_waiting;                       // stored frames whose first word has not left

  // Fragment on the transmit port
  bit frag_active;
  bit frag_refused;
  longint frag_port_time;
  longint next_slot;
  int frag_period;
  int frag_rate;
  int frag_rate_mask;
  int frag_words;
  int frag_bytes;
  int frag_context;
  bit frag_preempt_off;
  logic [6:0] frag_sideband;
  longint wire_free;
  bit idle_reported;                        // one report per idle stretch

  // Frames on the transmit port: context 0 express, context 1 preemptable
  bit frame_open [2];
  int frame_class [2];
  int frame_length [2];
  int frame_cells [2];
  logic [31:0] frame_word0 [2];
  logic [31:0] frame_sum [2];
  logic [31:0] frame_sum_seen [2];
  int frame_bytes_seen [2];
  longint frame_tlast [2];
  logic [1:0] frame_count [2];
  logic [1:0] frame_next_fragment [2];

  // Transmit statistics read by the tests
  int unsigned tx_frames_total;
  longint last_port_time;
  longint last_tlast_cycle;
  int last_class;
  int last_length;
  int unsigned refused_starts;

  // Frames sent, by tx_frames_total modulo LogDepth
  longint log_port_time [LogDepth];
  longint log_tlast [LogDepth];
  int log_class [LogDepth];
  int log_length [LogDepth];
  int log_period [LogDepth];
  logic [31:0] log_tag [LogDepth];

  // First transfers after a reset, in released cycles
  int ready_rise;
  int pready_rise;
  int fabric_first;
  int apb_first;
  longint last_apb_cycle;                   // cycle of the last completed APB access

  // Gate list
  bit gate_enabled;
  logic [31:0] change_time_low;
  bit change_time_low_seen;
  int class_mode [NumClasses];

  // HELPERS
  function automatic int popcount(input logic [3:0] keep);
    int count = 0;
    for (int i = 0; i < 4; i++) count += int'(keep[i]);
    return count;
  endfunction

  function automatic bit last_keep_legal(input logic [3:0] keep);
    return keep == 4'b0001 || keep == 4'b0011 || keep == 4'b0111 || keep == 4'b1111;
  endfunction

  function automatic logic [31:0] masked_word(input logic [31:0] data, input logic [3:0] keep);
    logic [31:0] word;
    for (int i = 0; i < 4; i++) word[8*i+:8] = keep[i] ? data[8*i+:8] : 8'h00;
    return word;
  endfunction

  function automatic logic [31:0] sum_step(input logic [31:0] sum, input logic [31:0] word);
    return {sum[30:0], sum[31]} ^ word;
  endfunction

  function automatic int history_index(input longint at_cycle);
    return int'(at_cycle & 64'd15);
  endfunction

  function automatic int slot_period(input int rate);
    case (rate)
      3: return 1;
      2: return 2;
      1: return 4;
      default: return 10;
    endcase
  endfunction

  function automatic int units_per_cycle(input int rate);
    case (rate)
      3: return 40;
      2: return 20;
      1: return 10;
      default: return 4;
    endcase
  endfunction

  function automatic longint byte_time_ps(input int rate);
    case (rate)
      3: return 800;
      2: return 1600;
      1: return 3200;
      default: return 8000;
    endcase
  endfunction

  // Cycles the wire stays busy for a fragment of the given data bytes.
  function automatic int wire_cycles(input int data_bytes, input int rate);
    int units = (8 + data_bytes + 4 + 12) * 10;
    return (units + units_per_cycle(rate) - 1) / units_per_cycle(rate);
  endfunction

  // REGISTER MAP
  function automatic int address_kind(input logic [15:0] address);
    int offset;
    if (address[1:0] != 2'b00) return KindUnaligned;
    if (address >= 16'h4000 && address < 16'h6000) return KindAdminWindow;
    if (address >= 16'h6000 && address < 16'h8000) return KindOperWindow;
    if (address >= 16'h0100 && address < 16'h0300) begin
      offset = int'(address[5:0]);
      if (offset <= 'h08) return KindReadWrite;
      if (offset <= 'h38) return KindReadOnly;
      return KindUnmapped;
    end
    case (address)
      16'h0004, 16'h0010, 16'h0018, 16'h001C, 16'h0020: return KindReadWrite;
      16'h0000, 16'h0008, 16'h0014, 16'h0024, 16'h0028, 16'h002C, 16'h0030: return KindReadOnly;
      16'h000C: return KindWriteClear;
      16'h0040, 16'h0044, 16'h0048, 16'h004C, 16'h0050, 16'h0054, 16'h0058, 16'h005C:
        return KindReadWrite;
      default: ;
    endcase
    if (address >= 16'h0060 && address <= 16'h0084) return KindReadOnly;
    return KindUnmapped;
  endfunction

  function automatic logic [31:0] write_mask(input logic [15:0] address);
    if (address >= 16'h4000 && address < 16'h6000) return address[2] ? 32'hFFFF_FFFF : 32'h0000_03FF;
    if (address >= 16'h0100 && address < 16'h0300) begin
      case (address[5:0])
        6'h00: return 32'h0000_0017;
        6'h04: return 32'h000F_FFFF;
        6'h08: return 32'h03FF_03FF;
        default: return 32'h0;
      endcase
    end
    case (address)
      16'h0004: return 32'h0000_0001;
      16'h0010: return 32'h0000_0003;
      16'h0018: return 32'h0000_0FFF;
      16'h001C: return 32'h0000_0003;
      16'h0020: return 32'h0000_0771;
      16'h0040: return 32'h0000_0001;
      16'h0044: return 32'h0000_00FF;
      16'h0048: return 32'h0000_07FF;
      16'h0054: return 32'h3FFF_FFFF;
      16'h005C: return 32'h0000_FFFF;
      16'h004C, 16'h0050, 16'h0058: return 32'hFFFF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit locked_address(input logic [15:0] address, input logic [31:0] data);
    if (address >= 16'h0044 && address <= 16'h005C) return 1'b1;
    if (address >= 16'h4000 && address < 16'h6000) return 1'b1;
    if (address == 16'h0040 && data[1]) return 1'b1;
    return 1'b0;
  endfunction

  // Field rules of a write to a writable register, before the lock.
  function automatic bit value_valid(input logic [15:0] address, input logic [31:0] data);
    int class_index;
    int reserved_sum;
    if (address >= 16'h4000 && address < 16'h6000) begin
      if (address[2]) return data >= 32;
      return data[9:8] != 2'd3;
    end
    if (address >= 16'h0100 && address < 16'h0300) begin
      class_index = int'(address[9:6]) - 4;
      case (address[5:0])
        6'h00: return data[2:0] <= 3'd4;
        6'h08: begin
          reserved_sum = int'(data[9:0]);
          for (int d = 0; d < NumClasses; d++) if (d != class_index) reserved_sum += reserved[d];
          return data[9:0] <= data[25:16] && data[25:16] <= 10'd512 && reserved_sum <= NumCells;
        end
        default: return 1'b1;
      endcase
    end
    case (address)
      16'h0018: return data[11:0] >= 12'd64 && data[11:0] <= 12'd2048;
      16'h0020: return !(data[0] && data[6:4] == data[10:8]);
      16'h0048: return data[10:0] >= 11'd1 && data[10:0] <= 11'd1024;
      16'h004C: return data != 32'd0;
      16'h0054: return data[29:0] < 30'd1000000000;
      default: return 1'b1;
    endcase
  endfunction

  function automatic int class_of_address(input logic [15:0] address);
    return int'(address[9:6]) - 4;
  endfunction

  // GATE LIST
  // A fragment ends: its bytes against the gate list model, and the fit of a whole express frame
  task automatic check_gate(input int class_index, input int data_bytes);
    longint port;
    longint instant;
    bit whole;
    port = gm_time_at(frag_port_time);
    instant = gm_time_at(frag_port_time - TxLeadCycles) + TxLeadCycles * CyclePs;
    whole = frag_sideband[6] && frag_sideband[5] && frag_sideband[4];
    gm_check_fragment(class_index, instant, port, longint'(data_bytes), byte_time_ps(frag_rate), whole,
                      frag_port_time);
  endtask

  // RESET
  task automatic reset_model();
    for (int i = 0; i < 16384; i++) begin
      reg_value[i] = 32'h0;
      reg_known[i] = 1'b0;
    end
    for (int a = 0; a < 16'h0300; a += 4) begin
      if (address_kind(16'(a)) != KindUnmapped) begin
        reg_known[a/4] = 1'b1;
        reg_value[a/4] = 32'h0;
      end
    end
    reg_value['h00/4] = 32'h5453_4E31;
    reg_value['h18/4] = 32'd1522;
    reg_value['h24/4] = 32'd512;
    reg_value['h44/4] = 32'h0000_00FF;
    reg_value['h48/4] = 32'd1;
    reg_value['h4C/4] = 32'd1000000;
    reg_value['h60/4] = 32'h0000_00FF;
    for (int c = 0; c < NumClasses; c++) reg_value[('h108 + 'h40 * c)/4] = 32'd512 << 16;

    // admin window has no reset value
    for (int i = 'h4000 / 4; i < 'h8000 / 4; i++) reg_known[i] = 1'b0;
    config_change_seen = 1'b0;
    gate_enable_seen = 1'b0;
    cqf_enable_seen = 1'b0;
    preempt_enable = 1'b0;
    for (int c = 0; c < NumClasses; c++) class_preemptable[c] = 1'b0;
    gate_enabled = 1'b0;
    change_time_low_seen = 1'b0;
    gm_reset();

    free_cells = NumCells;
    max_frame = 1522;
    for (int c = 0; c < NumClasses; c++) begin
      held[c] = 0;
      reserved[c] = 0;
      maximum[c] = NumCells;
      returned[c] = 0;
      tx_frames[c] = 0;
      class_mode[c] = 0;
      stored_head[c] = 0;
      stored_count[c] = 0;
      for (int r = 0; r < NumReasons; r++) drop_count[c][r] = 0;
    end
    orphan_words = 0;
    stored_waiting = 0;
    rx_active = 1'b0;
    rx_dropped = 1'b0;
    frag_active = 1'b0;
    frag_refused = 1'b0;
    frame_open[0] = 1'b0;
    frame_open[1] = 1'b0;
    wire_free = 0;
    idle_reported = 1'b0;
  endtask

  // ADMISSION
  function automatic bit cell_granted(input int class_index);
    int unclaimed = 0;
    for (int d = 0; d < NumClasses; d++)
      if (d != class_index && reserved[d] > held[d]) unclaimed += reserved[d] - held[d];
    if (free_cells < 1) return 1'b0;
    if (held[class_index] < reserved[class_index]) return 1'b1;
    return held[class_index] < maximum[class_index] && free_cells > unclaimed;
  endfunction

  task automatic drop_frame(input int reason);
    drop_count[rx_class][reason]++;
    returned[rx_class] += rx_cells;
    rx_cells = 0;
    rx_dropped = 1'b1;
  endtask

  task automatic store_frame(input int length);
    int slot;
    if (stored_count[rx_class] >= RingDepth) begin
      report($sformatf("model ring of class %0d overflowed", rx_class));
      return;
    end
    slot = (stored_head[rx_class] + stored_count[rx_class]) % RingDepth;
    stored_word0[rx_class][slot] = rx_word0;
    stored_sum[rx_class][slot] = rx_sum;
    stored_length[rx_class][slot] = length;
    stored_cells[rx_class][slot] = rx_cells;
    stored_tlast[rx_class][slot] = cycle;
    stored_open[rx_class][slot] = 1'b0;
    stored_count[rx_class]++;
    stored_waiting++;
  endtask

  task automatic fabric_word();
    bit start;
    bit keep_ok;
    int length;
    start = s_axis_tuser_i[3];
    if (start) begin
      if (rx_active && !rx_dropped) drop_frame(ReasonAborted);
      rx_active = 1'b1;
      rx_dropped = 1'b0;
      rx_class = tul_tb_pkg::fabric_queue(int'(s_axis_tuser_i[2:0]));
      rx_words = 0;
      rx_cells = 0;
      rx_max_frame = max_frame;
      rx_word0 = s_axis_tdata_i;
      rx_sum = 32'h0;
    end else if (!rx_active) begin
      orphan_words++;
      return;
    end

    // frame checks in the order keep, long, nocell, short
    if (!rx_dropped) begin
      keep_ok = s_axis_tlast_i ? last_keep_legal(s_axis_tkeep_i) : s_axis_tkeep_i == 4'b1111;
      length = 4 * rx_words + (s_axis_tlast_i ? popcount(s_axis_tkeep_i) : 4);
      rx_sum = sum_step(rx_sum, masked_word(s_axis_tdata_i, s_axis_tkeep_i));
      if (!keep_ok) drop_frame(ReasonKeep);
      else if (length + 4 > rx_max_frame) drop_frame(ReasonLong);
      else if (rx_words % CellWords == 0 && !cell_granted(rx_class)) drop_frame(ReasonNocell);
      else begin
        if (rx_words % CellWords == 0) begin
          held[rx_class]++;
          free_cells--;
          rx_cells++;
        end
        if (s_axis_tlast_i && length < 60) drop_frame(ReasonShort);
        else if (s_axis_tlast_i) store_frame(length);
      end
    end
    rx_words++;
    if (s_axis_tlast_i) rx_active = 1'b0;
  endtask

  // TRANSMIT
  // Finds the frame at the head of its class, or reports where it came from. Word 0 carries the
  // tag id, which is unique per run.
  task automatic match_frame(input logic [31:0] word0, input int context_index);
    int found_class;
    int found_depth;
    int slot;
    found_class = -1;
    found_depth = -1;

    // heads first, then every other place
    for (int c = 0; c < NumClasses; c++) begin
      if (stored_count[c] > 0 && stored_word0[c][stored_head[c]] == word0) begin
        found_class = c;
        found_depth = 0;
      end
    end
    if (found_class < 0) begin
      for (int c = 0; c < NumClasses && found_class < 0; c++) begin
        for (int k = 0; k < stored_count[c]; k++) begin
          if (stored_word0[c][(stored_head[c] + k) % RingDepth] == word0) begin
            found_class = c;
            found_depth = k;
            break;
          end
        end
      end
      if (found_class < 0)
        report($sformatf("frame %08h left but was never stored, was dropped or left before",
                         word0));
      else if (stored_open[found_class][stored_head[found_class]]) begin
        // the block dropped the heads whose verdict was left open
        for (int k = 0; k < found_depth; k++) drop_head(found_class);
        found_depth = 0;
      end else
        report($sformatf("frame %08h of class %0d left out of order (%0d older frames waiting)",
                         word0, found_class, found_depth));
    end

    frame_open[context_index] = 1'b1;
    frame_bytes_seen[context_index] = 0;
    frame_sum_seen[context_index] = 32'h0;
    frame_word0[context_index] = word0;
    if (found_class < 0) begin
      frame_class[context_index] = -1;
      return;
    end

    // take the entry out of its ring
    slot = (stored_head[found_class] + found_depth) % RingDepth;
    frame_class[context_index] = found_class;
    frame_length[context_index] = stored_length[found_class][slot];
    frame_cells[context_index] = stored_cells[found_class][slot];
    frame_sum[context_index] = stored_sum[found_class][slot];
    frame_tlast[context_index] = stored_tlast[found_class][slot];
    for (int k = found_depth; k > 0; k--) begin
      int to = (stored_head[found_class] + k) % RingDepth;
      int from = (stored_head[found_class] + k - 1) % RingDepth;
      stored_word0[found_class][to] = stored_word0[found_class][from];
      stored_sum[found_class][to] = stored_sum[found_class][from];
      stored_length[found_class][to] = stored_length[found_class][from];
      stored_cells[found_class][to] = stored_cells[found_class][from];
      stored_tlast[found_class][to] = stored_tlast[found_class][from];
      stored_open[found_class][to] = stored_open[found_class][from];
    end
    stored_head[found_class] = (stored_head[found_class] + 1) % RingDepth;
    stored_count[found_class]--;
    stored_waiting--;

    // causality: eligible after tlast, then the selection lead
    if (frag_port_time < frame_tlast[context_index] + TxLeadCycles + 1)
      report($sformatf("class %0d frame left at cycle %0d, its tlast was accepted at %0d",
                       found_class, frag_port_time, frame_tlast[context_index]));
  endtask

  task automatic start_fragment();
    int rate_mask = 0;
    frag_active = 1'b1;
    frag_port_time = cycle;
    frag_words = 0;
    frag_bytes = 0;
    frag_period = 0;
    frag_preempt_off = !preempt_enable && !frame_open[1];
    frag_sideband = {tx_express_o, tx_start_o, tx_final_o, tx_frame_cnt_o, tx_frag_cnt_o};

    // link rates in force between the selection sample and the port time
    for (int k = 0; k <= TxLeadCycles; k++) rate_mask |= 1 << rate_history[history_index(cycle - k)];
    frag_rate_mask = rate_mask;
    frag_rate = int'(mac_link_rate_i);
    if (rate_mask == (1 << frag_rate)) frag_period = slot_period(frag_rate);

    if (cycle < wire_free)
      report($sformatf("fragment at cycle %0d starts before the wire is free at cycle %0d",
                       cycle, wire_free));
    frag_context = tx_express_o ? 0 : 1;

    // A preemptable start abandons an unfinished preemptable frame, whose cells the block returns
    if (tx_start_o && !tx_express_o && frame_open[1]) begin
      if (frame_class[1] >= 0) returned[frame_class[1]] += frame_cells[1];
      frame_open[1] = 1'b0;
    end
    if (tx_start_o) begin
      if (frame_open[frag_context])
        report($sformatf("new frame at cycle %0d while a %s frame is unfinished", cycle,
                         tx_express_o ? "express" : "preemptable"));
      match_frame(tx_data_o, frag_context);
      frame_count[frag_context] = tx_frame_cnt_o;
      frame_next_fragment[frag_context] = 2'd0;
    end else begin
      if (!frame_open[1] || tx_express_o)
        report($sformatf("continuation fragment at cycle %0d without a preempted frame", cycle));
      else if (tx_frame_cnt_o != frame_count[1] || tx_frag_cnt_o != frame_next_fragment[1])
        report($sformatf("continuation at cycle %0d has counts %0d/%0d, expected %0d/%0d", cycle,
                         tx_frame_cnt_o, tx_frag_cnt_o, frame_count[1], frame_next_fragment[1]));
      frame_next_fragment[1] = frame_next_fragment[1] + 2'd1;
    end
  endtask

  task automatic transmit_word();
    int context_index = frag_context;
    bit last = tx_last_o;
    // tx_final_o is read with tx_last_o, so only the other fields are held
    if ({tx_express_o, tx_start_o, tx_frame_cnt_o, tx_frag_cnt_o} !=
        {frag_sideband[6:5], frag_sideband[3:0]})
      report($sformatf("sideband changed inside a fragment at cycle %0d", cycle));
    if (!last && tx_keep_o != 4'b1111)
      report($sformatf("tx_keep_o %b on a middle word at cycle %0d", tx_keep_o, cycle));
    if (last && !last_keep_legal(tx_keep_o))
      report($sformatf("tx_keep_o %b on a last word at cycle %0d", tx_keep_o, cycle));
    if (frag_preempt_off && !(tx_express_o && tx_start_o && tx_final_o &&
                              tx_frame_cnt_o == 2'd0 && tx_frag_cnt_o == 2'd0))
      report($sformatf("fragment sideband at cycle %0d is not express and whole", cycle));
    frag_words++;
    frag_bytes += last ? popcount(tx_keep_o) : 4;
    if (frame_bytes_seen[context_index] == 4 && frame_class[context_index] >= 0 &&
        !tul_tb_pkg::cqf_member[frame_class[context_index]] &&
        tx_data_o != {16'(frame_length[context_index]), 8'hA5, 8'(frame_class[context_index])})
      report($sformatf("frame %08h word 1 is %08h, class %0d length %0d were stored",
                       frame_word0[context_index], tx_data_o, frame_class[context_index],
                       frame_length[context_index]));
    frame_bytes_seen[context_index] += last ? popcount(tx_keep_o) : 4;
    frame_sum_seen[context_index] = sum_step(frame_sum_seen[context_index],
                                             masked_word(tx_data_o, tx_keep_o));
    if (!last) return;

    // end of fragment
    frag_active = 1'b0;
    wire_free = frag_port_time + wire_cycles(frag_bytes, frag_rate);
    if (frame_class[context_index] >= 0) check_gate(frame_class[context_index], frag_bytes);
    if (!tx_final_o) return;

    // end of frame
    frame_open[context_index] = 1'b0;
    last_port_time = frag_port_time;
    log_port_time[tx_frames_total % LogDepth] = frag_port_time;
    log_tlast[tx_frames_total % LogDepth] = frame_tlast[context_index];
    log_class[tx_frames_total % LogDepth] = frame_class[context_index];
    log_length[tx_frames_total % LogDepth] = frame_bytes_seen[context_index];
    log_period[tx_frames_total % LogDepth] = frag_period;
    log_tag[tx_frames_total % LogDepth] = frame_word0[context_index];
    tx_frames_total++;
    if (frame_class[context_index] < 0) return;
    last_class = frame_class[context_index];
    last_length = frame_bytes_seen[context_index];
    last_tlast_cycle = frame_tlast[context_index];
    if (frame_bytes_seen[context_index] != frame_length[context_index])
      report($sformatf("frame %08h left with %0d bytes, %0d were stored", frame_word0[context_index],
                       frame_bytes_seen[context_index], frame_length[context_index]));
    else if (frame_sum_seen[context_index] != frame_sum[context_index])
      report($sformatf("frame %08h left with different data", frame_word0[context_index]));
    tx_frames[frame_class[context_index]]++;
    returned[frame_class[context_index]] += frame_cells[context_index];
  endtask

  task automatic transmit_cycle();
    if (frag_refused) begin
      frag_refused = 1'b0;
      if (tx_valid_o) report($sformatf("tx_valid_o still high at cycle %0d after a refused start", cycle));
      return;
    end

    // inside a fragment every slot carries a word and nothing else does
    if (frag_active) begin
      if (frag_period == 0 && tx_valid_o) begin
        frag_period = int'(cycle - frag_port_time);
        frag_rate = -1;
        for (int r = 0; r < 4; r++) if (frag_rate_mask[r] && slot_period(r) == frag_period) frag_rate = r;
        if (frag_rate < 0) begin
          report($sformatf("second word after %0d cycles matches no link rate in force", frag_period));
          frag_rate = 3;
        end
        next_slot = cycle;
      end
      if (frag_period == 0) return;
      if (cycle == next_slot) begin
        if (!tx_valid_o) begin
          report($sformatf("tx_valid_o low in slot cycle %0d of a fragment", cycle));
          frag_active = 1'b0;
          return;
        end
        if (!tx_ready_i) report($sformatf("testbench dropped tx_ready_i inside a fragment at cycle %0d", cycle));
        transmit_word();
        next_slot = cycle + frag_period;
      end else if (tx_valid_o) begin
        report($sformatf("tx_valid_o high at cycle %0d outside the slot cycles", cycle));
      end
      return;
    end

    // first word
    if (!tx_valid_o) return;
    if (gm_start_cancelled(cycle))
      report($sformatf("fragment starts at cycle %0d, %0d cycles after a time step that cancels it",
                       cycle, cycle - gm_last_step()));
    if (!tx_ready_i) begin
      frag_refused = 1'b1;
      refused_starts++;
      return;
    end
    start_fragment();
    next_slot = cycle + frag_period;
    transmit_word();
  endtask

  // Port idle while the oldest waiting frame has been eligible for the whole lead.
  task automatic check_release();
    longint oldest = -1;
    if (tx_valid_o) idle_reported = 1'b0;
    if (released_cycles < QuietCycles || frag_active || frag_refused || tx_valid_o) return;
    if (ready_high_cycles < 2 * TxLeadCycles) return;

    // a rate change inside the lead cancels the planned start, which follows 16 cycles later
    if (rate_stable_cycles < 2 * TxLeadCycles + CancelDelayCycles) return;
    if (config_stable_cycles < 2 * TxLeadCycles || preempt_enable || gate_enabled || config_change_seen) return;
    if (cycle < wire_free) return;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_mode[c] != 0 || !tul_tb_pkg::cbs_allows(c, cycle - 1)) return;
      if (stored_count[c] > 0 && (oldest < 0 || stored_tlast[c][stored_head[c]] < oldest))
        oldest = stored_tlast[c][stored_head[c]];
    end
    if (oldest >= 0 && cycle >= oldest + StoreLatencyMax + TxLeadCycles) begin
      if (!idle_reported)
        report($sformatf("port idle at cycle %0d with a frame stored since cycle %0d", cycle, oldest));
      idle_reported = 1'b1;
    end
  endtask

  // The earlier lock of a cycle that the pending change extends may begin at `from_ps`
  task automatic set_early_lock(input longint from_ps);
    early_lock_ps = from_ps;
  endtask

  // APB
  task automatic apb_access();
    logic [15:0] address = paddr_i;
    int kind = address_kind(paddr_i);
    bit refuse;
    bit predictable = 1'b1;
    if (kind == KindUnaligned) return;

    // decide the response
    if (kind == KindUnmapped) refuse = 1'b1;
    else if (!pwrite_i) refuse = 1'b0;
    else if (kind == KindReadOnly || kind == KindOperWindow) refuse = 1'b1;
    else if (pstrb_i != 4'b1111) refuse = 1'b1;
    else if (!value_valid(address, pwdata_i)) refuse = 1'b1;
    else if (locked_address(address, pwdata_i) && gm_locked_write(gm_time_at(cycle)) != 0) begin
      // inside the window where the swap may have begun the response tells the model
      predictable = gm_locked_write(gm_time_at(cycle)) > 0;
      refuse = predictable ? 1'b1 : pslverr_o;
    end else refuse = 1'b0;

    if (predictable) begin
      response_checks++;
      if (pslverr_o != refuse)
        report($sformatf("%s of %04h data %08h strobes %b: PSLVERR %0d, expected %0d",
                         pwrite_i ? "write" : "read", address, pwdata_i, pstrb_i, pslverr_o, refuse));
    end
    if (refuse) begin
      config_stable_cycles = 0;
      reg_value['h0C/4][1] = 1'b1;
      reg_value['h14/4] = {16'h0, address};
      return;
    end

    if (!pwrite_i) begin
      check_read(address);
      return;
    end
    if (locked_address(address, pwdata_i))
      gm_locked_accepted(gm_time_at(cycle), address == 16'h0040);
    gm_write(address, pwdata_i);
    write_register(address, pwdata_i);
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    int word = int'(address[15:2]);
    int class_index;
    config_stable_cycles = 0;
    if (address == 16'h000C) begin
      reg_value[word] = reg_value[word] & ~(data & 32'h3);
      return;
    end
    reg_value[word] = data & write_mask(address);
    reg_known[word] = 1'b1;
    if (address >= 16'h0100 && address < 16'h0300) begin
      class_index = class_of_address(address);
      case (address[5:0])
        6'h00: begin
          class_mode[class_index] = int'(data[2:0]);
          class_preemptable[class_index] = data[4];
        end
        6'h08: begin
          reserved[class_index] = int'(data[9:0]);
          maximum[class_index] = int'(data[25:16]);
        end
        default: ;
      endcase
      return;
    end
    case (address)
      16'h0004: preempt_enable = data[0];
      16'h0018: max_frame = int'(data[11:0]);
      16'h0020: if (data[0]) cqf_enable_seen = 1'b1;
      16'h0040: begin
        gate_enabled = data[0];
        if (data[0]) gate_enable_seen = 1'b1;
        if (data[1]) begin
          config_change_seen = 1'b1;
          change_time_low_seen = 1'b0;
          gm_config_change(gm_time_at(cycle), cycle, max_frame);
        end
      end
      default: ;
    endcase
  endtask

  task automatic check_read(input logic [15:0] address);
    int word = int'(address[15:2]);
    int class_index;
    logic [31:0] expected;
    logic [31:0] mask = 32'hFFFF_FFFF;
    bit quiet = quiet_cycles >= QuietCycles && released_cycles >= QuietCycles;
    bit check = reg_known[word];

    expected = reg_value[word];

    // dynamic registers
    if (address >= 16'h0100 && address < 16'h0300) begin
      class_index = class_of_address(address);
      case (address[5:0])
        6'h0C: begin
          expected = 32'(held[class_index]);
          check = quiet && !head_open(class_index);
        end
        6'h10, 6'h14: check = 1'b0;
        6'h18: begin
          expected = tx_frames[class_index];
          check = quiet;
        end
        6'h1C, 6'h20, 6'h24, 6'h28, 6'h2C: begin
          expected = drop_count[class_index][(int'(address[5:0]) - 'h1C) / 4];
          check = quiet;
        end
        6'h30: check = !cqf_enable_seen;
        6'h34: check = check && !gate_enable_seen;
        6'h38: check = 1'b0;
        default: ;
      endcase
    end else if (address >= 16'h4000) begin
      if (address >= 16'h6000) check = 1'b0;
    end else begin
      case (address)
        16'h0008: begin
          expected = {24'h0, 1'b0, preempt_enable && mac_verified_i, mac_link_rate_i,
                      1'b0, mac_verified_i, 2'b00};
          // pending and lock are known while no swap can be under way
          if (config_change_seen) begin
            gm_lock_seen(prdata_o[1], gm_time_at(cycle));
            if (gm_locked_write(gm_time_at(cycle)) == 0) expected[1:0] = {1'b0, gm_pending()};
            else mask[1:0] = 2'b00;
          end
          if (gate_enable_seen) mask[7] = 1'b0;
          if (rate_stable_cycles < StableCycles) mask[5:4] = 2'b00;
          if (verified_stable_cycles < StableCycles || config_stable_cycles < StableCycles)
            mask[6] = 1'b0;
          if (verified_stable_cycles < StableCycles) mask[2] = 1'b0;
          check = 1'b1;
        end
        16'h000C: if (config_change_seen) mask[0] = 1'b0;
        16'h0024: begin
          expected = 32'(free_cells);
          check = quiet;
          for (int c = 0; c < NumClasses; c++) if (head_open(c)) check = 1'b0;
        end
        16'h0028, 16'h002C: begin
          mask = 32'hFFFF_0000;
          expected = 32'h0;
        end
        16'h0030: begin
          expected = orphan_words;
          check = quiet;
        end
        16'h0040: expected = {31'h0, gate_enabled};
        default: if (address >= 16'h0060 && address <= 16'h0084 && config_change_seen) check = 1'b0;
      endcase
      if (address == 16'h007C && config_change_seen) begin
        change_time_low = prdata_o;
        change_time_low_seen = 1'b1;
      end
      if (address == 16'h0080 && config_change_seen && change_time_low_seen) begin
        gm_change_time_read(longint'({prdata_o, change_time_low}), gm_time_at(cycle));
        gm_take_change_time(longint'({prdata_o, change_time_low}), gm_time_at(cycle));
      end
    end
    if (!check) return;
    read_checks++;
    if ((prdata_o & mask) != (expected & mask))
      report($sformatf("read of %04h returned %08h, expected %08h (mask %08h)", address, prdata_o,
                       expected, mask));
  endtask

  // HEAD DROP
  // The cells of a head whose verdict is open may already be back in the block, so the cell
  // counts of its class are not compared until the verdict is settled.
  function automatic bit head_open(input int class_index);
    return stored_count[class_index] > 0 && stored_open[class_index][stored_head[class_index]];
  endfunction

  function automatic void drop_head(input int class_index);
    returned[class_index] += stored_cells[class_index][stored_head[class_index]];
    stored_head[class_index] = (stored_head[class_index] + 1) % RingDepth;
    stored_count[class_index]--;
    stored_waiting--;
  endfunction

  // Takes a stored frame out of its ring when a test knows the block drops it at the head of its
  // queue, and returns its cells.
  task automatic forget_stored(input int class_index, input logic [31:0] word0);
    int depth;
    depth = -1;
    for (int k = 0; k < stored_count[class_index] && depth < 0; k++)
      if (stored_word0[class_index][(stored_head[class_index] + k) % RingDepth] == word0) depth = k;
    if (depth < 0) begin
      report($sformatf("frame %08h to be dropped is not stored in class %0d", word0, class_index));
      return;
    end
    returned[class_index] += stored_cells[class_index][(stored_head[class_index] + depth) % RingDepth];
    for (int k = depth; k > 0; k--) begin
      int to = (stored_head[class_index] + k) % RingDepth;
      int from = (stored_head[class_index] + k - 1) % RingDepth;
      stored_word0[class_index][to] = stored_word0[class_index][from];
      stored_sum[class_index][to] = stored_sum[class_index][from];
      stored_length[class_index][to] = stored_length[class_index][from];
      stored_cells[class_index][to] = stored_cells[class_index][from];
      stored_tlast[class_index][to] = stored_tlast[class_index][from];
      stored_open[class_index][to] = stored_open[class_index][from];
    end
    stored_head[class_index] = (stored_head[class_index] + 1) % RingDepth;
    stored_count[class_index]--;
    stored_waiting--;
  endtask

  // CONSERVATION
  // FREE_CELLS plus every CELLS_HELD read in one quiet stretch must add up to the pool.
  int cells_read_mask;
  int cells_read_sum;
  int unsigned conservation_checks;

  task automatic conservation_read();
    int index;
    if (!(psel_i && penable_i && pready_o && !pwrite_i && !pslverr_o)) return;
    if (paddr_i == 16'h0024) index = 8;
    else if (paddr_i >= 16'h0100 && paddr_i < 16'h0300 && paddr_i[5:0] == 6'h0C) index = class_of_address(paddr_i);
    else return;
    if (cells_read_mask[index] || quiet_cycles < StableCycles) return;
    cells_read_mask |= 1 << index;
    cells_read_sum += int'(prdata_o[9:0]);
    if (cells_read_mask == 9'h1FF) begin
      conservation_checks++;
      if (cells_read_sum != NumCells)
        report($sformatf("FREE_CELLS plus CELLS_HELD is %0d at an idle moment", cells_read_sum));
      cells_read_mask = 0;
      cells_read_sum = 0;
    end
  endtask

  // MAIN
  initial begin
    error_count = 0;
    cycle = 0;
    read_checks = 0;
    response_checks = 0;
    conservation_checks = 0;
    tx_frames_total = 0;
    refused_starts = 0;
    last_port_time = -1;
    last_tlast_cycle = -1;
    last_class = -1;
    last_length = 0;
    cells_read_mask = 0;
    cells_read_sum = 0;
    released_cycles = 0;
    reset_previous = 1'b0;
    ever_released = 1'b0;
    ready_rise = -1;
    pready_rise = -1;
    fabric_first = -1;
    apb_first = -1;
    for (int i = 0; i < 16; i++) begin
      rate_history[i] = 2'd3;
    end
    gm_init();
    reset_model();
  end

  always @(posedge clk_i) begin
    cycle++;
    rate_history[history_index(cycle)] = mac_link_rate_i;
    gm_tick(cycle, tul_tb_gate_model_pkg::ptp_ps(ptp_sec_i, ptp_nsec_i, ptp_frac_i),
            gm_input_change(ptp_sec_i, ptp_nsec_i, ptp_frac_i));
    rate_stable_cycles = (mac_link_rate_i == rate_history[history_index(cycle - 1)]) ? rate_stable_cycles + 1 : 0;
    verified_stable_cycles = (mac_verified_i == verified_previous) ? verified_stable_cycles + 1 : 0;
    verified_previous = mac_verified_i;
    config_stable_cycles++;
    ready_high_cycles = tx_ready_i ? ready_high_cycles + 1 : 0;

    // A flop that starts from a random value while its reset is already low only takes the reset
    // value at the next clock edge in simulation, so the power-up reset is checked from its second
    // edge on.
    if (!rst_ni) begin
      if ((reset_previous || ever_released) && (s_axis_tready_o || pready_o || tx_valid_o || irq_o))
        report($sformatf("tready/pready/tx_valid/irq not low in reset at %0t ps: %b%b%b%b", $time, s_axis_tready_o,
                         pready_o, tx_valid_o, irq_o));
      reset_model();
      reset_previous = 1'b1;
      released_cycles = 0;
      ready_rise = -1;
      pready_rise = -1;
      fabric_first = -1;
      apb_first = -1;
      quiet_cycles = 0;
      cells_read_mask = 0;
      cells_read_sum = 0;
    end else begin
      reset_previous = 1'b0;
      ever_released = 1'b1;
      released_cycles++;
      if (ready_rise < 0 && s_axis_tready_o) ready_rise = released_cycles;
      if (pready_rise < 0 && pready_o) pready_rise = released_cycles;
      if (fabric_first < 0 && s_axis_tvalid_i && s_axis_tready_o) fabric_first = released_cycles;
      if (apb_first < 0 && psel_i && penable_i && pready_o) apb_first = released_cycles;
      if (released_cycles > ReadyRiseCycles && !s_axis_tready_o)
        report($sformatf("s_axis_tready_o low at cycle %0d outside reset", cycle));
      // an access whose setup phase fell in reset takes one more cycle
      if (psel_i && penable_i && !pready_o && released_cycles > ReadyRiseCycles + 1 &&
          address_kind(paddr_i) != KindAdminWindow && address_kind(paddr_i) != KindOperWindow)
        report($sformatf("wait state on plain register %04h", paddr_i));

      // events of this cycle: APB first, then the fabric, then the transmit port
      if ((s_axis_tvalid_i && s_axis_tready_o) || (tx_valid_o && tx_ready_i)) begin
        quiet_cycles = 0;
        cells_read_mask = 0;
        cells_read_sum = 0;
      end else quiet_cycles++;
      if (psel_i && penable_i && pready_o) begin
        last_apb_cycle = cycle;
        conservation_read();
        apb_access();
      end
      if (s_axis_tvalid_i && s_axis_tready_o) fabric_word();
      transmit_cycle();
      check_release();

      // head frames that no window of their class can hold are dropped
      for (int c = 0; c < NumClasses; c++) begin
        if (stored_count[c] == 0) continue;
        verdict = gm_drop_verdict(c, stored_length[c][stored_head[c]], mac_link_rate_i,
                                  class_preemptable[c] && preempt_enable && mac_verified_i,
                                  gm_time_at(cycle));
        if (verdict == VerdictDrop) drop_head(c);
        else if (verdict == VerdictOpen) stored_open[c][stored_head[c]] = 1'b1;
      end
      while (resolved_tag.size() > 0) begin
        resolved = resolved_tag.pop_front();
        resolved_index = resolved_class.pop_front();
        if (stored_count[resolved_index] > 0 &&
            stored_word0[resolved_index][stored_head[resolved_index]] == resolved)
          drop_head(resolved_index);
      end

      // returns become visible from the next cycle on
      for (int c = 0; c < NumClasses; c++) begin
        held[c] -= returned[c];
        free_cells += returned[c];
        returned[c] = 0;
        if (held[c] < 0) report($sformatf("model: class %0d holds a negative cell count", c));
      end
      if (irq_o != |(reg_value['h0C/4][1:0] & reg_value['h10/4][1:0]) && !config_change_seen &&
          config_stable_cycles > StableCycles)
        report($sformatf("irq_o %0d does not match IRQ_STATUS and IRQ_ENABLE", irq_o));
    end
  end

endmodule
