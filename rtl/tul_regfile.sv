// APB register file of the scheduler.
module tul_regfile
  import tul_pkg::*;
  import tul_regfile_pkg::*;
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

  // VALUES
  localparam logic [31:0] IdValue = 32'h5453_4E31;
  localparam logic [31:0] CycleTimeDefault = 32'd1_000_000;
  localparam int unsigned CounterEntryWidth = $clog2(counter_entries(Classes));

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

  // APB SLAVE
  logic access_global_q;
  logic access_class_q;
  logic access_list_q;
  logic [15:0] access_addr_q;
  logic [31:0] access_wdata_q;
  logic [5:0] access_word_q;
  class_t access_class_index_q;
  logic [3:0] access_class_reg_q;
  logic [CellCountWidth:0] access_reserved_total_q;
  logic commit_global;
  logic commit_class;
  logic refused;
  logic admin_write;
  logic config_change;
  logic counter_read;
  logic [CounterEntryWidth-1:0] counter_entry;

  tul_regfile_apb #(
      .Classes(Classes)
  ) u_apb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .paddr_i                (paddr_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pready_o               (pready_o),
      .pslverr_o              (refused),
      .access_global_o        (access_global_q),
      .access_class_o         (access_class_q),
      .access_list_o          (access_list_q),
      .access_addr_o          (access_addr_q),
      .access_wdata_o         (access_wdata_q),
      .access_word_o          (access_word_q),
      .access_class_index_o   (access_class_index_q),
      .access_class_reg_o     (access_class_reg_q),
      .access_reserved_total_o(access_reserved_total_q),
      .commit_global_o        (commit_global),
      .commit_class_o         (commit_class),
      .counter_read_o         (counter_read),
      .counter_entry_o        (counter_entry),
      .cells_reserved_i       (cells_reserved_q),
      .reserved_total_i       (reserved_total_q),
      .list_req_o             (list_req_o),
      .list_rsp_i             (list_rsp_i),
      .list_locked_i          (gate_status_i.list_locked),
      .admin_write_o          (admin_write),
      .config_change_o        (config_change)
  );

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
  logic   slope_start;

  // Icarus does not resolve package names in a port connection, so the start is decoded here.
  assign slope_start = commit_class && access_class_reg_q == ClassIdleSlope;

  tul_regfile_slope u_slope (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (slope_start),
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

  tul_regfile_counters #(
      .Classes(Classes)
  ) u_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tx_frame_i   (tx_frame_i),
      .drop_event_i (drop_event_i),
      .head_drop_i  (head_drop_i),
      .tx_discard_i (tx_discard_i),
      .cqf_overrun_i(cqf_overrun_i),
      .orphan_word_i(orphan_word_i),
      .read_i       (counter_read),
      .read_entry_i (counter_entry),
      .read_data_o  (counter_rdata)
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
      WordOrphanWords: global_rdata = counter_rdata;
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
      prdata_o = access_wdata_q;
    end else if (access_class_q) begin
      prdata_o = class_rdata;
    end else if (access_global_q) begin
      prdata_o = global_rdata;
    end
  end

  // OUTPUTS
  assign pslverr_o = refused;
  assign config_change_o = config_change;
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
  assign unused_inputs = ^pprot_i;

  // ASSERTIONS
  `TUL_ASSERT(ReservedWithinBuffer, 32'(reserved_total_q) <= NumCells, clk_i, rst_ni)

endmodule
