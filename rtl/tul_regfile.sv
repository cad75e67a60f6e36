// APB register file of the scheduler.
module tul_regfile
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // CONFIGURATION
    output global_cfg_t global_cfg_o,
    output class_cfg_t  class_cfg_o    [Classes],
    output gate_cfg_t   gate_cfg_o,
    output logic        config_change_o,

    // GATE LIST WINDOW
    output list_req_t    list_req_o,
    input  list_rsp_t    list_rsp_i,
    input  gate_status_t gate_status_i,
    input  logic         list_change_done_i,

    // STATUS
    input link_rate_e                   link_rate_i,
    input logic                         mac_verified_i,
    input logic                         preempt_active_i,
    input cell_count_t                  cells_free_i,
    input cell_count_t                  cells_held_i     [Classes],
    input credit_t                      credit_i         [Classes],
    input drop_event_t                  drop_event_i,
    input drop_event_t                  tx_discard_i,
    input drop_event_t                  head_drop_i,
    input logic         [  Classes-1:0] cqf_overrun_i,
    input logic                         orphan_word_i,
    input class_event_t                 tx_frame_i,
    input logic         [WireWidth-1:0] hold_advance_i,
    input logic         [WireWidth-1:0] release_advance_i,

    output logic irq_o
);

  `include "tul_assert.svh"

  // GLOBAL WORDS (paddr[7:2])
  localparam logic [5:0] WordId = 6'h00;
  localparam logic [5:0] WordCtrl = 6'h01;
  localparam logic [5:0] WordStatus = 6'h02;
  localparam logic [5:0] WordIrqStatus = 6'h03;
  localparam logic [5:0] WordIrqEnable = 6'h04;
  localparam logic [5:0] WordErrorAddr = 6'h05;
  localparam logic [5:0] WordMaxFrame = 6'h06;
  localparam logic [5:0] WordAddFragSize = 6'h07;
  localparam logic [5:0] WordCqfPair = 6'h08;
  localparam logic [5:0] WordFreeCells = 6'h09;
  localparam logic [5:0] WordHoldAdvance = 6'h0A;
  localparam logic [5:0] WordReleaseAdvance = 6'h0B;
  localparam logic [5:0] WordOrphanWords = 6'h0C;
  localparam logic [5:0] WordGateCtrl = 6'h10;
  localparam logic [5:0] WordAdminGateStates = 6'h11;
  localparam logic [5:0] WordAdminListLen = 6'h12;
  localparam logic [5:0] WordAdminCycleTime = 6'h13;
  localparam logic [5:0] WordAdminCycleExt = 6'h14;
  localparam logic [5:0] WordAdminBaseNsec = 6'h15;
  localparam logic [5:0] WordAdminBaseSecLo = 6'h16;
  localparam logic [5:0] WordAdminBaseSecHi = 6'h17;
  localparam logic [5:0] WordOperGateStates = 6'h18;
  localparam logic [5:0] WordOperListLen = 6'h19;
  localparam logic [5:0] WordOperCycleTime = 6'h1A;
  localparam logic [5:0] WordOperCycleExt = 6'h1B;
  localparam logic [5:0] WordOperBaseNsec = 6'h1C;
  localparam logic [5:0] WordOperBaseSecLo = 6'h1D;
  localparam logic [5:0] WordOperBaseSecHi = 6'h1E;
  localparam logic [5:0] WordChangeTimeLo = 6'h1F;
  localparam logic [5:0] WordChangeTimeHi = 6'h20;
  localparam logic [5:0] WordChangeErrors = 6'h21;

  // CLASS WORDS (paddr[5:2] of the block at 0x100 + 0x40 * class)
  localparam logic [3:0] ClassMode = 4'h0;
  localparam logic [3:0] ClassIdleSlope = 4'h1;
  localparam logic [3:0] ClassCellLimits = 4'h2;
  localparam logic [3:0] ClassCellsHeld = 4'h3;
  localparam logic [3:0] ClassCreditLo = 4'h4;
  localparam logic [3:0] ClassCreditHi = 4'h5;
  localparam logic [3:0] ClassTxFrames = 4'h6;
  localparam logic [3:0] ClassCqfOverrun = 4'hC;
  localparam logic [3:0] ClassDropNoWindow = 4'hD;
  localparam logic [3:0] ClassDropRemainder = 4'hE;

  // VALUES
  localparam logic [31:0] IdValue = 32'h5453_4E31;
  localparam logic [31:0] NsecLimit = 32'd1_000_000_000;
  localparam logic [31:0] CycleTimeDefault = 32'd1_000_000;
  localparam int unsigned ModeLast = 4;
  localparam int unsigned MinFrameBytes = MinFabricBytes + FcsBytes;

  // APB PHASES
  logic setup;
  logic late_decode;
  logic decode;
  logic access_done;
  logic access_decoded_q;  // access state holds the decode of the transfer in progress
  logic pready_q;

  // An access phase with no decode behind it has its setup phase in reset. It is decoded in its
  // first access cycle, where pready_q is still low from reset, and answered one cycle later.
  assign setup = psel_i && !penable_i;
  assign late_decode = psel_i && penable_i && !access_decoded_q;
  assign decode = setup || late_decode;
  assign access_done = psel_i && penable_i && pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_decoded_q <= 1'b0;
    end else if (decode) begin
      access_decoded_q <= 1'b1;
    end else if (access_done) begin
      access_decoded_q <= 1'b0;
    end
  end

  // CONFIGURATION STATE
  logic preempt_enable_q;
  logic [1:0] irq_status_q;  // [0] list done, [1] config error
  logic [1:0] irq_enable_q;
  logic [15:0] error_addr_q;
  len_t max_frame_q;
  logic [1:0] add_frag_size_q;
  logic cqf_enable_q;
  class_t cqf_odd_q;
  class_t cqf_even_q;
  logic gate_enabled_q;
  logic [NumClasses-1:0] admin_gate_states_q;
  logic [ListLenWidth-1:0] admin_list_len_q;
  logic [IntervalWidth-1:0] admin_cycle_time_q;
  logic [IntervalWidth-1:0] admin_cycle_ext_q;
  logic [PtpNsecWidth-1:0] admin_base_nsec_q;
  logic [PtpSecWidth-1:0] admin_base_sec_q;
  logic irq_q;

  class_mode_e mode_q[Classes];
  logic preemptable_q[Classes];
  logic [IdleSlopeWidth-1:0] idle_slope_q[Classes];
  incr_t incr_1g_q[Classes];
  cell_count_t cells_reserved_q[Classes];
  cell_count_t cells_max_q[Classes];
  logic [CellCountWidth:0] reserved_total_q;  // sum of cells_reserved over the classes

  // SETUP DECODE
  logic [5:0] setup_word;
  logic [3:0] setup_class_reg;
  logic [3:0] setup_class_slot;
  class_t setup_class;
  logic setup_aligned;
  logic setup_global;
  logic setup_class_block;
  logic setup_list;
  logic setup_lockable;
  logic setup_error;
  cell_count_t setup_old_reserved;
  logic [CellCountWidth+1:0] setup_reserved_total;

  assign setup_word = paddr_i[7:2];
  assign setup_class_reg = paddr_i[5:2];
  assign setup_class_slot = paddr_i[9:6] - 4'd4;
  assign setup_class = setup_class_slot[ClassWidth-1:0];
  assign setup_aligned = paddr_i[1:0] == 2'b00;
  assign setup_global = setup_aligned && paddr_i[15:8] == 8'h00
      && (setup_word <= WordOrphanWords
          || (setup_word >= WordGateCtrl && setup_word <= WordChangeErrors));
  assign setup_class_block = setup_aligned && paddr_i[15:10] == 6'b000000
      && paddr_i[9:8] != 2'b00 && 32'(setup_class_slot) < Classes
      && setup_class_reg <= ClassDropRemainder;
  assign setup_list = setup_aligned && paddr_i[15:14] == 2'b01;

  // Reserved total if this write were accepted
  always_comb begin
    setup_old_reserved = '0;
    for (int c = 0; c < Classes; c++) begin
      if (setup_class == class_t'(c)) begin
        setup_old_reserved = cells_reserved_q[c];
      end
    end
  end

  assign setup_reserved_total = (CellCountWidth + 2)'(reserved_total_q)
      - (CellCountWidth + 2)'(setup_old_reserved) + (CellCountWidth + 2)'(pwdata_i[9:0]);

  // Writes that the list lock refuses
  assign setup_lockable = pwrite_i && setup_global
      && ((setup_word == WordGateCtrl && pwdata_i[1])
          || (setup_word >= WordAdminGateStates && setup_word <= WordAdminBaseSecHi));

  // Refusal rules
  always_comb begin
    setup_error = 1'b0;

    if (!setup_global && !setup_class_block && !setup_list) begin
      setup_error = 1'b1;
    end else if (pwrite_i) begin
      if (pstrb_i != 4'hF) begin
        setup_error = 1'b1;
      end

      if (setup_global) begin
        case (setup_word)
          WordCtrl, WordIrqStatus, WordIrqEnable, WordAddFragSize: ;
          WordMaxFrame: begin
            if (32'(pwdata_i[11:0]) < MinFrameBytes || 32'(pwdata_i[11:0]) > MaxFrameLimit) begin
              setup_error = 1'b1;
            end
          end
          WordCqfPair: begin
            if (pwdata_i[0] && pwdata_i[6:4] == pwdata_i[10:8]) begin
              setup_error = 1'b1;
            end
          end
          // The list lock is checked in the access phase only, because the release can fall
          // between setup and access.
          WordGateCtrl, WordAdminGateStates, WordAdminCycleExt: ;
          WordAdminBaseSecLo, WordAdminBaseSecHi: ;
          WordAdminListLen: begin
            if (pwdata_i[10:0] == '0 || 32'(pwdata_i[10:0]) > ListEntries) begin
              setup_error = 1'b1;
            end
          end
          WordAdminCycleTime: begin
            if (pwdata_i == '0) begin
              setup_error = 1'b1;
            end
          end
          WordAdminBaseNsec: begin
            if ({2'b00, pwdata_i[29:0]} >= NsecLimit) begin
              setup_error = 1'b1;
            end
          end
          default: setup_error = 1'b1;
        endcase
      end

      if (setup_class_block) begin
        case (setup_class_reg)
          ClassIdleSlope: ;
          ClassMode: begin
            if (32'(pwdata_i[2:0]) > ModeLast) begin
              setup_error = 1'b1;
            end
          end
          ClassCellLimits: begin
            if (pwdata_i[9:0] > pwdata_i[25:16] || 32'(pwdata_i[25:16]) > NumCells
                || 32'(setup_reserved_total) > NumCells) begin
              setup_error = 1'b1;
            end
          end
          default: setup_error = 1'b1;
        endcase
      end

      // Operational entries are read-only. The list lock is checked by the list port in the
      // first access cycle, as for the registers it covers.
      if (setup_list) begin
        if (paddr_i[13]) begin
          setup_error = 1'b1;
        end else if (!paddr_i[2] && pwdata_i[9:8] == 2'd3) begin
          setup_error = 1'b1;
        end else if (paddr_i[2] && pwdata_i < MinIntervalNs) begin
          setup_error = 1'b1;
        end
      end
    end
  end

  // ACCESS STATE
  logic                      access_write_q;
  logic   [            15:0] access_addr_q;
  logic   [            31:0] access_wdata_q;
  logic                      access_global_q;
  logic                      access_class_q;
  logic                      access_list_q;
  logic                      access_error_q;
  logic                      access_lockable_q;
  logic   [             5:0] access_word_q;
  class_t                    access_class_index_q;
  logic   [             3:0] access_class_reg_q;
  logic   [CellCountWidth:0] access_reserved_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_write_q <= 1'b0;
      access_addr_q <= '0;
      access_wdata_q <= '0;
      access_global_q <= 1'b0;
      access_class_q <= 1'b0;
      access_list_q <= 1'b0;
      access_error_q <= 1'b0;
      access_lockable_q <= 1'b0;
      access_word_q <= '0;
      access_class_index_q <= '0;
      access_class_reg_q <= '0;
      access_reserved_total_q <= '0;
    end else if (decode) begin
      access_write_q <= pwrite_i;
      access_addr_q <= paddr_i;
      access_wdata_q <= pwdata_i;
      access_global_q <= setup_global;
      access_class_q <= setup_class_block;
      access_list_q <= setup_list;
      access_error_q <= setup_error;
      access_lockable_q <= setup_lockable;
      access_word_q <= setup_word;
      access_class_index_q <= setup_class;
      access_class_reg_q <= setup_class_reg;
      access_reserved_total_q <= setup_reserved_total[CellCountWidth:0];
    end
  end

  // GATE LIST WINDOW
  list_req_t        list_req_q;
  logic             list_pending_d;
  logic             list_error_q;
  logic      [31:0] list_rdata_q;

  assign list_pending_d = (decode && setup_list && !setup_error)
      || (list_req_q.valid && !list_rsp_i.done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_req_q <= '0;
      pready_q <= 1'b0;
      list_error_q <= 1'b0;
      list_rdata_q <= '0;
    end else begin
      pready_q <= !list_pending_d;
      if (decode && setup_list && !setup_error) begin
        list_req_q.valid <= 1'b1;
        list_req_q.write <= pwrite_i;
        list_req_q.oper  <= paddr_i[13];
        list_req_q.index <= paddr_i[12:3];
        list_req_q.word  <= paddr_i[2];
        list_req_q.wdata <= pwdata_i;
      end else if (list_rsp_i.done) begin
        list_req_q.valid <= 1'b0;
      end
      if (list_req_q.valid && list_rsp_i.done) begin
        list_error_q <= list_rsp_i.error;
        list_rdata_q <= list_rsp_i.rdata;
      end
    end
  end

  // ACCESS COMPLETION
  logic refused;
  logic commit;
  logic commit_global;
  logic commit_class;

  // The lock can start between setup and access. A write that completes in the cycle the swap
  // begins must be refused, so the lock is checked again here.
  assign refused = access_done && (access_error_q || (access_list_q && list_error_q)
                                   || (access_lockable_q && gate_status_i.list_locked));
  assign commit = access_done && access_write_q && !refused && !access_list_q;
  assign commit_global = commit && access_global_q;
  assign commit_class = commit && access_class_q;

  // LIST CHANGE STROBES
  // The change flow takes a lockable write in its access cycle, because the swap can begin in the
  // next cycle and would then drop it. The strobes come from the registered access state, which
  // marks the access cycle under the APB protocol, to keep the APB inputs off this path.
  logic access_final;
  logic change_write;
  logic admin_write;
  logic config_change;

  assign access_final = access_decoded_q && pready_q;
  assign change_write = access_final && access_write_q && access_lockable_q && !access_error_q
                     && !gate_status_i.list_locked;
  assign admin_write = change_write && access_word_q != WordGateCtrl;
  assign config_change = change_write && access_word_q == WordGateCtrl;

  // GLOBAL REGISTERS
  logic [1:0] irq_clear;
  logic       irq_write;

  assign irq_write = commit_global && access_word_q == WordIrqStatus;
  assign irq_clear = irq_write ? access_wdata_q[1:0] : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preempt_enable_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      error_addr_q <= '0;
      max_frame_q <= len_t'(MaxFrameDefault);
      add_frag_size_q <= '0;
      cqf_enable_q <= 1'b0;
      cqf_odd_q <= '0;
      cqf_even_q <= '0;
      gate_enabled_q <= 1'b0;
      admin_gate_states_q <= '1;
      admin_list_len_q <= ListLenWidth'(1);
      admin_cycle_time_q <= CycleTimeDefault;
      admin_cycle_ext_q <= '0;
      admin_base_nsec_q <= '0;
      admin_base_sec_q <= '0;
      irq_q <= 1'b0;
    end else begin
      // Set events win over a clear in the same cycle
      irq_status_q <= (irq_status_q & ~irq_clear) | {refused, list_change_done_i};
      irq_q <= |(irq_status_q & irq_enable_q);

      if (refused) begin
        error_addr_q <= access_addr_q;
      end

      if (commit_global) begin
        case (access_word_q)
          WordCtrl: preempt_enable_q <= access_wdata_q[0];
          WordIrqEnable: irq_enable_q <= access_wdata_q[1:0];
          WordMaxFrame: max_frame_q <= access_wdata_q[LenWidth-1:0];
          WordAddFragSize: add_frag_size_q <= access_wdata_q[1:0];
          WordCqfPair: begin
            cqf_enable_q <= access_wdata_q[0];
            cqf_odd_q <= access_wdata_q[6:4];
            cqf_even_q <= access_wdata_q[10:8];
          end
          WordGateCtrl: gate_enabled_q <= access_wdata_q[0];
          WordAdminGateStates: admin_gate_states_q <= access_wdata_q[NumClasses-1:0];
          WordAdminListLen: admin_list_len_q <= access_wdata_q[ListLenWidth-1:0];
          WordAdminCycleTime: admin_cycle_time_q <= access_wdata_q;
          WordAdminCycleExt: admin_cycle_ext_q <= access_wdata_q;
          WordAdminBaseNsec: admin_base_nsec_q <= access_wdata_q[PtpNsecWidth-1:0];
          WordAdminBaseSecLo: admin_base_sec_q[31:0] <= access_wdata_q;
          WordAdminBaseSecHi:
          admin_base_sec_q[PtpSecWidth-1:32] <= access_wdata_q[PtpSecWidth-33:0];
          default: ;
        endcase
      end
    end
  end

  // CLASS REGISTERS
  logic   slope_valid;
  class_t slope_class;
  incr_t  slope_incr_1g;

  tul_regfile_slope u_slope (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (commit_class && access_class_reg_q == ClassIdleSlope),
      .class_i     (access_class_index_q),
      .idle_slope_i(access_wdata_q[IdleSlopeWidth-1:0]),
      .valid_o     (slope_valid),
      .class_o     (slope_class),
      .incr_1g_o   (slope_incr_1g)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_total_q <= '0;
    end else if (commit_class && access_class_reg_q == ClassCellLimits) begin
      reserved_total_q <= access_reserved_total_q;
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : gen_class
    logic write_this;

    assign write_this = commit_class && access_class_index_q == class_t'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_q[c] <= ModeStrict;
        preemptable_q[c] <= 1'b0;
        idle_slope_q[c] <= '0;
        incr_1g_q[c] <= '0;
        cells_reserved_q[c] <= '0;
        cells_max_q[c] <= cell_count_t'(NumCells);
      end else begin
        if (write_this && access_class_reg_q == ClassMode) begin
          mode_q[c] <= class_mode_e'(access_wdata_q[2:0]);
          preemptable_q[c] <= access_wdata_q[4];
        end
        if (write_this && access_class_reg_q == ClassIdleSlope) begin
          idle_slope_q[c] <= access_wdata_q[IdleSlopeWidth-1:0];
        end
        if (write_this && access_class_reg_q == ClassCellLimits) begin
          cells_reserved_q[c] <= access_wdata_q[CellCountWidth-1:0];
          cells_max_q[c] <= access_wdata_q[16+CellCountWidth-1:16];
        end
        if (slope_valid && slope_class == class_t'(c)) begin
          incr_1g_q[c] <= slope_incr_1g;
        end
      end
    end

    class_cfg_t class_config;

    always_comb begin
      class_config.mode = mode_q[c];
      class_config.preemptable = preemptable_q[c];
      class_config.idle_slope = idle_slope_q[c];
      class_config.incr_1g = incr_1g_q[c];
      class_config.cells_reserved = cells_reserved_q[c];
      class_config.cells_max = cells_max_q[c];
    end

    assign class_cfg_o[c] = class_config;
  end

  // COUNTERS
  logic [31:0] counter_rdata;
  logic [31:0] orphan_words;
  logic [ 3:0] counter_index;

  assign counter_index = access_class_reg_q - ClassTxFrames;

  tul_regfile_counters #(
      .Classes(Classes)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tx_frame_i    (tx_frame_i),
      .drop_event_i  (drop_event_i),
      .head_drop_i   (head_drop_i),
      .tx_discard_i  (tx_discard_i),
      .cqf_overrun_i (cqf_overrun_i),
      .orphan_word_i (orphan_word_i),
      .read_class_i  (access_class_index_q),
      .read_index_i  (counter_index),
      .read_data_o   (counter_rdata),
      .orphan_words_o(orphan_words)
  );

  // READ DATA
  logic [31:0] global_rdata;
  logic [31:0] class_rdata;

  always_comb begin
    global_rdata = '0;
    case (access_word_q)
      WordId: global_rdata = IdValue;
      WordCtrl: global_rdata[0] = preempt_enable_q;
      WordStatus: begin
        global_rdata[0]   = gate_status_i.config_pending;
        global_rdata[1]   = gate_status_i.list_locked;
        global_rdata[2]   = mac_verified_i;
        global_rdata[5:4] = link_rate_i;
        global_rdata[6]   = preempt_active_i;
        global_rdata[7]   = gate_status_i.gate_enabled;
      end
      WordIrqStatus: global_rdata[1:0] = irq_status_q;
      WordIrqEnable: global_rdata[1:0] = irq_enable_q;
      WordErrorAddr: global_rdata[15:0] = error_addr_q;
      WordMaxFrame: global_rdata[LenWidth-1:0] = max_frame_q;
      WordAddFragSize: global_rdata[1:0] = add_frag_size_q;
      WordCqfPair: begin
        global_rdata[0] = cqf_enable_q;
        global_rdata[6:4] = cqf_odd_q;
        global_rdata[10:8] = cqf_even_q;
      end
      WordFreeCells: global_rdata[CellCountWidth-1:0] = cells_free_i;
      WordHoldAdvance: global_rdata[WireWidth-1:0] = hold_advance_i;
      WordReleaseAdvance: global_rdata[WireWidth-1:0] = release_advance_i;
      WordOrphanWords: global_rdata = orphan_words;
      WordGateCtrl: global_rdata[0] = gate_enabled_q;
      WordAdminGateStates: global_rdata[NumClasses-1:0] = admin_gate_states_q;
      WordAdminListLen: global_rdata[ListLenWidth-1:0] = admin_list_len_q;
      WordAdminCycleTime: global_rdata = admin_cycle_time_q;
      WordAdminCycleExt: global_rdata = admin_cycle_ext_q;
      WordAdminBaseNsec: global_rdata[PtpNsecWidth-1:0] = admin_base_nsec_q;
      WordAdminBaseSecLo: global_rdata = admin_base_sec_q[31:0];
      WordAdminBaseSecHi: global_rdata[PtpSecWidth-33:0] = admin_base_sec_q[PtpSecWidth-1:32];
      WordOperGateStates: global_rdata[NumClasses-1:0] = gate_status_i.oper_gate_states;
      WordOperListLen: global_rdata[ListLenWidth-1:0] = gate_status_i.oper_list_len;
      WordOperCycleTime: global_rdata = gate_status_i.oper_cycle_time;
      WordOperCycleExt: global_rdata = gate_status_i.oper_cycle_ext;
      WordOperBaseNsec: global_rdata[PtpNsecWidth-1:0] = gate_status_i.oper_base_nsec;
      WordOperBaseSecLo: global_rdata = gate_status_i.oper_base_sec[31:0];
      WordOperBaseSecHi: begin
        global_rdata[PtpSecWidth-33:0] = gate_status_i.oper_base_sec[PtpSecWidth-1:32];
      end
      WordChangeTimeLo: global_rdata = gate_status_i.config_change_time[31:0];
      WordChangeTimeHi: global_rdata = gate_status_i.config_change_time[63:32];
      WordChangeErrors: global_rdata[15:0] = gate_status_i.config_change_error;
      default: ;
    endcase
  end

  always_comb begin
    class_rdata = '0;
    for (int c = 0; c < Classes; c++) begin
      if (access_class_index_q == class_t'(c)) begin
        case (access_class_reg_q)
          ClassMode: begin
            class_rdata[2:0] = mode_q[c];
            class_rdata[4]   = preemptable_q[c];
          end
          ClassIdleSlope: class_rdata[IdleSlopeWidth-1:0] = idle_slope_q[c];
          ClassCellLimits: begin
            class_rdata[CellCountWidth-1:0] = cells_reserved_q[c];
            class_rdata[16+CellCountWidth-1:16] = cells_max_q[c];
          end
          ClassCellsHeld: class_rdata[CellCountWidth-1:0] = cells_held_i[c];
          ClassCreditLo: class_rdata = credit_i[c][31:0];
          ClassCreditHi: class_rdata = 32'(signed'(credit_i[c][CreditWidth-1:32]));
          ClassCqfOverrun, ClassDropNoWindow, ClassDropRemainder: class_rdata = counter_rdata;
          default: class_rdata = counter_rdata;
        endcase
      end
    end
  end

  always_comb begin
    prdata_o = '0;
    if (access_list_q) begin
      prdata_o = list_rdata_q;
    end else if (access_class_q) begin
      prdata_o = class_rdata;
    end else if (access_global_q) begin
      prdata_o = global_rdata;
    end
  end

  // OUTPUTS
  assign pready_o = pready_q;
  assign pslverr_o = refused;
  assign config_change_o = config_change;
  assign list_req_o = list_req_q;
  assign irq_o = irq_q;

  always_comb begin
    global_cfg_o.max_frame = max_frame_q;
    global_cfg_o.add_frag_size = add_frag_size_q;
    global_cfg_o.preempt_enable = preempt_enable_q;
    global_cfg_o.cqf_enable = cqf_enable_q;
    global_cfg_o.cqf_odd = cqf_odd_q;
    global_cfg_o.cqf_even = cqf_even_q;
  end

  always_comb begin
    gate_cfg_o.gate_enabled = gate_enabled_q;
    gate_cfg_o.admin_write = admin_write;
    gate_cfg_o.admin_gate_states = admin_gate_states_q;
    gate_cfg_o.admin_list_len = admin_list_len_q;
    gate_cfg_o.admin_cycle_time = admin_cycle_time_q;
    gate_cfg_o.admin_cycle_ext = admin_cycle_ext_q;
    gate_cfg_o.admin_base_sec = admin_base_sec_q;
    gate_cfg_o.admin_base_nsec = admin_base_nsec_q;
  end

  // Protection attributes are not used
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, setup_class_slot[3:ClassWidth]};

  // ASSERTIONS
  `TUL_ASSERT(ApbSetupThenAccess, setup |=> (psel_i && penable_i && $stable(paddr_i) && $stable
                                  (pwrite_i)), clk_i, rst_ni)
  `TUL_ASSERT(ApbWriteDataStable, (setup && pwrite_i) |=> ($stable(pwdata_i) && $stable(pstrb_i)),
              clk_i, rst_ni)
  `TUL_ASSERT(ApbWaitHolds, (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable
                            (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i)), clk_i, rst_ni)
  `TUL_ASSERT(ListReqHeldUntilDone,
              (list_req_o.valid && !list_rsp_i.done) |=> (list_req_o.valid && $stable(list_req_o)),
              clk_i, rst_ni)
  `TUL_ASSERT(ListDoneOnlyWhenRequested, list_rsp_i.done |-> list_req_o.valid, clk_i, rst_ni)
  `TUL_ASSERT(WaitOnlyForList,
              (psel_i && penable_i && !pready_o) |-> (list_req_o.valid || late_decode), clk_i,
              rst_ni)
  `TUL_ASSERT(LateDecodeWaits, late_decode |-> !pready_o, clk_i, rst_ni)
  `TUL_ASSERT(ReservedWithinBuffer, 32'(reserved_total_q) <= NumCells, clk_i, rst_ni)
  `TUL_ASSERT(AccessFinalIsAccess, access_final |-> access_done, clk_i, rst_ni)
  `TUL_ASSERT(AccessDoneIsFinal, access_done |-> access_final, clk_i, rst_ni)
  `TUL_ASSERT(ChangeWriteCommits, change_write |-> commit_global, clk_i, rst_ni)
  `TUL_ASSERT(ConfigChangeIsPulse, config_change_o |=> !config_change_o, clk_i, rst_ni)

endmodule
