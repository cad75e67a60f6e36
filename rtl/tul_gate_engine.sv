// Time-aware gate control: time base, gate lists, change flow and per-class gate state.
module tul_gate_engine
  import tul_pkg::*;
  import tul_gate_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni, // also the disable of the concurrent assertions
    /* verilator lint_on SYNCASYNCNET */

    input logic [ PtpSecWidth-1:0] ptp_sec_i,
    input logic [PtpNsecWidth-1:0] ptp_nsec_i,
    input logic [PtpFracWidth-1:0] ptp_frac_i,

    input gate_cfg_t  gate_cfg_i,
    input logic       config_change_i,
    input class_cfg_t class_cfg_i    [Classes],

    input  list_req_t    list_req_i,
    output list_rsp_t    list_rsp_o,
    output gate_status_t gate_status_o,
    output logic         list_change_done_o,

    output gate_info_t               gate_info_o[Classes],
    output logic       [Classes-1:0] gate_now_o,
    output logic                     hold_o,
    output logic                     step_o
);

  `include "tul_assert.svh"

  // TIME BASE
  logic                         time_valid;
  time_ns_t                     time_ns;
  logic     [ PtpFracWidth-1:0] time_frac;
  logic     [IntervalWidth-1:0] time_delta;
  logic                         time_step;
  logic                         time_step_early;
  logic                         time_adjust;

  tul_gate_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ptp_sec_i   (ptp_sec_i),
      .ptp_nsec_i  (ptp_nsec_i),
      .ptp_frac_i  (ptp_frac_i),
      .valid_o     (time_valid),
      .time_o      (time_ns),
      .frac_o      (time_frac),
      .delta_o     (time_delta),
      .step_o      (time_step),
      .step_early_o(time_step_early),
      .adjust_o    (time_adjust)
  );

  // LIST RAM PORT
  logic        oper_bank;
  logic        list_locked;
  logic        admin_write;
  logic        exec_req;
  list_addr_t  exec_addr;
  logic        comp_req;
  logic        comp_we;
  list_addr_t  comp_addr;
  list_entry_t comp_wdata;
  logic        comp_gnt;
  list_entry_t ram_rdata;

  tul_gate_ram_arb u_ram_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .oper_bank_i  (oper_bank),
      .list_locked_i(list_locked),
      .list_req_i   (list_req_i),
      .list_rsp_o   (list_rsp_o),
      .admin_write_o(admin_write),
      .exec_req_i   (exec_req),
      .exec_addr_i  (exec_addr),
      .comp_req_i   (comp_req),
      .comp_we_i    (comp_we),
      .comp_addr_i  (comp_addr),
      .comp_wdata_i (comp_wdata),
      .comp_gnt_o   (comp_gnt),
      .rdata_o      (ram_rdata)
  );

  // CHANGE FLOW
  logic                          compile_start;
  logic                          compile_abort;
  logic       [ListLenWidth-1:0] compile_len;
  interval_t                     compile_cycle;
  logic                          compile_done;
  logic       [ListLenWidth-1:0] compile_effective;
  time_left_t                    compile_longest   [NumClasses];
  time_left_t                    compile_released  [NumClasses];
  logic                          hold_free;
  time_left_t                    pend_longest      [NumClasses];
  logic                          copy_start;
  logic                          copy_done;
  logic                          pend_valid;
  time_ns_t                      pend_time;
  interval_t                     pend_cycle;
  interval_t                     pend_ext;
  time_ns_t                      pend_base;
  logic       [ListLenWidth-1:0] pend_effective;
  logic       [ListLenWidth-1:0] pend_len;
  logic                          swap_ok;
  logic                          exec_near;
  logic                          exec_swap;
  logic                          exec_leap;
  logic                          install;
  logic                          config_pending;
  logic                          change_done;
  logic       [ListLenWidth-1:0] oper_len;
  interval_t                     oper_cycle;
  interval_t                     oper_ext;
  logic       [ PtpSecWidth-1:0] oper_base_sec;
  logic       [PtpNsecWidth-1:0] oper_base_nsec;
  time_ns_t                      change_time;
  logic       [            15:0] change_errors;

  reduce_req_t change_reduce_req;
  reduce_rsp_t change_reduce_rsp;
  reduce_req_t resync_reduce_req;
  reduce_rsp_t resync_reduce_rsp;

  tul_gate_change u_change (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .gate_cfg_i         (gate_cfg_i),
      .config_change_i    (config_change_i),
      .admin_write_i      (admin_write),
      .time_i             (time_ns),
      .time_valid_i       (time_valid),
      .step_i             (time_step),
      .step_early_i       (time_step_early),
      .compile_start_o    (compile_start),
      .compile_abort_o    (compile_abort),
      .compile_len_o      (compile_len),
      .compile_cycle_o    (compile_cycle),
      .compile_done_i     (compile_done),
      .compile_effective_i(compile_effective),
      .copy_start_o       (copy_start),
      .copy_done_i        (copy_done),
      .compile_longest_i  (compile_longest),
      .pend_valid_o       (pend_valid),
      .pend_time_o        (pend_time),
      .pend_cycle_o       (pend_cycle),
      .pend_ext_o         (pend_ext),
      .pend_base_o        (pend_base),
      .pend_effective_o   (pend_effective),
      .pend_len_o         (pend_len),
      .pend_longest_o     (pend_longest),
      .swap_ok_o          (swap_ok),
      .exec_near_i        (exec_near),
      .exec_swap_i        (exec_swap),
      .exec_leap_i        (exec_leap),
      .install_o          (install),
      .reduce_req_o       (change_reduce_req),
      .reduce_rsp_i       (change_reduce_rsp),
      .oper_bank_o        (oper_bank),
      .list_locked_o      (list_locked),
      .config_pending_o   (config_pending),
      .change_done_o      (change_done),
      .oper_len_o         (oper_len),
      .oper_cycle_o       (oper_cycle),
      .oper_ext_o         (oper_ext),
      .oper_base_sec_o    (oper_base_sec),
      .oper_base_nsec_o   (oper_base_nsec),
      .change_time_o      (change_time),
      .change_errors_o    (change_errors)
  );

  // SHARED REDUCER
  tul_gate_modreduce u_reduce (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .resync_req_i(resync_reduce_req),
      .resync_rsp_o(resync_reduce_rsp),
      .change_req_i(change_reduce_req),
      .change_rsp_o(change_reduce_rsp)
  );

  // COMPILER AND COPY-BACK
  tul_gate_compiler u_compiler (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (compile_start),
      .abort_i     (compile_abort),
      .len_i       (compile_len),
      .cycle_i     (compile_cycle),
      .oper_bank_i (oper_bank),
      .done_o      (compile_done),
      .effective_o (compile_effective),
      .longest_o   (compile_longest),
      .released_o  (compile_released),
      .hold_free_o (hold_free),
      .copy_start_i(copy_start),
      .copy_len_i  (pend_len),
      .copy_done_o (copy_done),
      .req_o       (comp_req),
      .we_o        (comp_we),
      .addr_o      (comp_addr),
      .wdata_o     (comp_wdata),
      .gnt_i       (comp_gnt),
      .rdata_i     (ram_rdata)
  );

  // EXECUTOR
  logic       [Classes-1:0] exec_open;
  time_left_t               exec_left   [Classes];
  time_left_t               exec_longest[Classes];
  logic                     exec_hold;

  tul_gate_executor #(
      .Classes(Classes)
  ) u_executor (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_valid_i    (time_valid),
      .time_i          (time_ns),
      .delta_i         (time_delta),
      .step_i          (time_step),
      .enabled_i       (gate_cfg_i.gate_enabled),
      .admin_states_i  (gate_cfg_i.admin_gate_states),
      .oper_bank_i     (oper_bank),
      .pend_valid_i    (pend_valid),
      .pend_time_i     (pend_time),
      .pend_cycle_i    (pend_cycle),
      .pend_ext_i      (pend_ext),
      .pend_base_i     (pend_base),
      .pend_effective_i(pend_effective),
      .pend_longest_i  (pend_longest),
      .swap_ok_i       (swap_ok),
      .install_i       (install),
      .near_o          (exec_near),
      .swap_o          (exec_swap),
      .leap_o          (exec_leap),
      .req_o           (exec_req),
      .addr_o          (exec_addr),
      .rdata_i         (ram_rdata),
      .reduce_req_o    (resync_reduce_req),
      .reduce_rsp_i    (resync_reduce_rsp),
      .open_o          (exec_open),
      .time_left_o     (exec_left),
      .longest_o       (exec_longest),
      .hold_o          (exec_hold)
  );

  // OUTPUT STAGE
  tul_gate_output #(
      .Classes(Classes)
  ) u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .gate_enabled_i(gate_cfg_i.gate_enabled),
      .class_cfg_i   (class_cfg_i),
      .open_i        (exec_open),
      .time_left_i   (exec_left),
      .longest_i     (exec_longest),
      .released_i    (compile_released),
      .hold_free_i   (hold_free),
      .leap_i        (exec_leap),
      .frac_i        (time_frac),
      .hold_i        (exec_hold),
      .step_i        (time_step_early),
      .adjust_i      (time_adjust),
      .gate_info_o   (gate_info_o),
      .gate_now_o    (gate_now_o),
      .hold_o        (hold_o),
      .step_o        (step_o)
  );

  // STATUS
  always_comb begin
    gate_status_o                               = '0;
    gate_status_o.gate_enabled                  = gate_cfg_i.gate_enabled;
    gate_status_o.config_pending                = config_pending;
    gate_status_o.list_locked                   = list_locked;
    gate_status_o.oper_gate_states[Classes-1:0] = gate_now_o;
    gate_status_o.oper_list_len                 = oper_len;
    gate_status_o.oper_cycle_time               = oper_cycle;
    gate_status_o.oper_cycle_ext                = oper_ext;
    gate_status_o.oper_base_sec                 = oper_base_sec;
    gate_status_o.oper_base_nsec                = oper_base_nsec;
    gate_status_o.config_change_time            = change_time;
    gate_status_o.config_change_error           = change_errors;
  end

  assign list_change_done_o = change_done;

  // ASSERTIONS
  `TUL_ASSERT_NEVER(swap_without_change, exec_swap && !pend_valid, clk_i, rst_ni)

`ifdef TUL_SVA
  // GATE EXCLUSION
  // A gate reported open with time left L stays open for min(L, longest frame at 1 Gb/s) from
  // that instant. Tracking restarts after a step, an enable change or a class mode change.
  localparam int unsigned OutLatency = ExecLatency + 1;

  time_ns_t                out_time_q[OutLatency];
  logic     [OutLatency:0] quiet_q;
  logic                    enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OutLatency; i++) out_time_q[i] <= '0;
      quiet_q   <= '1;
      enabled_q <= 1'b0;
    end else begin
      out_time_q[0] <= time_ns;
      for (int i = 1; i < OutLatency; i++) out_time_q[i] <= out_time_q[i-1];
      quiet_q <= {
        quiet_q[OutLatency-1:0], time_step || !time_valid || gate_cfg_i.gate_enabled != enabled_q
      };
      enabled_q <= gate_cfg_i.gate_enabled;
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : g_exclusion
    /* verilator lint_off UNUSEDSIGNAL */
    class_cfg_t  cfg;  // only the mode is watched
    gate_info_t  info;  // the longest window is not watched
    /* verilator lint_on UNUSEDSIGNAL */
    time_ns_t    promise_q;
    class_mode_e mode_q;
    logic        restart;
    time_ns_t    span;

    assign cfg = class_cfg_i[c];
    assign info = gate_info_o[c];
    assign span = (info.time_left > time_left_t'(MaxFrameWireNs)) ? TimeWidth'(MaxFrameWireNs)
                                                                  : TimeWidth'(info.time_left);
    assign restart = |quiet_q || cfg.mode != mode_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        promise_q <= '0;
        mode_q    <= ModeStrict;
      end else begin
        mode_q <= cfg.mode;
        if (restart) begin
          promise_q <= '0;
        end else if (info.open && out_time_q[OutLatency-1] + span > promise_q) begin
          promise_q <= out_time_q[OutLatency-1] + span;
        end
      end
    end

    `TUL_ASSERT(gate_exclusion, !restart && out_time_q[OutLatency-1] < promise_q |-> info.open,
                clk_i, rst_ni)
  end
`endif

endmodule
