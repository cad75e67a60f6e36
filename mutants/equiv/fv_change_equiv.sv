// Equivalence harness: the change flow and the compiler with and without the mutation, sharing
// one time base, each copy with its own reducer, from reset. The RAM grant and read data are free.
module fv_change_equiv
  import tul_pkg::*;
  import tul_gate_pkg::*;
(
    input logic                           clk_i,
    input logic        [ PtpSecWidth-1:0] ptp_sec_i,
    input logic        [PtpNsecWidth-1:0] ptp_nsec_i,
    input logic        [PtpFracWidth-1:0] ptp_frac_i,
    input gate_cfg_t                      gate_cfg_i,
    input logic                           config_change_i,
    input logic                           admin_write_i,
    input logic                           exec_near_i,
    input logic                           exec_swap_i,
    input logic                           exec_leap_i,
    input logic                           gnt_i,
    input list_entry_t                    rdata_i
);

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // TIME BASE
  logic                         time_valid;
  time_ns_t                     time_ns;
  logic     [IntervalWidth-1:0] time_delta;
  logic                         time_step;
  logic                         time_step_early;

  tul_gate_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ptp_sec_i   (ptp_sec_i),
      .ptp_nsec_i  (ptp_nsec_i),
      .ptp_frac_i  (ptp_frac_i),
      .valid_o     (time_valid),
      .time_o      (time_ns),
      .delta_o     (time_delta),
      .step_o      (time_step),
      .step_early_o(time_step_early)
  );

  // GOLD
  logic                           gold_compile_start;
  logic                           gold_compile_abort;
  logic        [ListLenWidth-1:0] gold_compile_len;
  interval_t                      gold_compile_cycle;
  logic                           gold_compile_done;
  logic        [ListLenWidth-1:0] gold_compile_effective;
  time_left_t                     gold_compile_longest   [NumClasses];
  logic                           gold_copy_start;
  logic                           gold_copy_done;
  logic                           gold_pend_valid;
  time_ns_t                       gold_pend_time;
  interval_t                      gold_pend_cycle;
  interval_t                      gold_pend_ext;
  time_ns_t                       gold_pend_base;
  logic        [ListLenWidth-1:0] gold_pend_effective;
  logic        [ListLenWidth-1:0] gold_pend_len;
  time_left_t                     gold_pend_longest      [NumClasses];
  logic                           gold_swap_ok;
  logic                           gold_install;
  logic                           gold_oper_bank;
  logic                           gold_list_locked;
  logic                           gold_config_pending;
  logic                           gold_change_done;
  logic        [ListLenWidth-1:0] gold_oper_len;
  interval_t                      gold_oper_cycle;
  interval_t                      gold_oper_ext;
  logic        [ PtpSecWidth-1:0] gold_oper_base_sec;
  logic        [PtpNsecWidth-1:0] gold_oper_base_nsec;
  time_ns_t                       gold_change_time;
  logic        [            15:0] gold_change_errors;
  logic                           gold_req;
  logic                           gold_we;
  list_addr_t                     gold_addr;
  list_entry_t                    gold_wdata;
  reduce_req_t                    gold_reduce_req;
  reduce_rsp_t                    gold_reduce_rsp;

  tul_gate_change u_gold_change (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .gate_cfg_i         (gate_cfg_i),
      .config_change_i    (config_change_i),
      .admin_write_i      (admin_write_i),
      .time_i             (time_ns),
      .time_valid_i       (time_valid),
      .step_i             (time_step),
      .step_early_i       (time_step_early),
      .compile_start_o    (gold_compile_start),
      .compile_abort_o    (gold_compile_abort),
      .compile_len_o      (gold_compile_len),
      .compile_cycle_o    (gold_compile_cycle),
      .compile_done_i     (gold_compile_done),
      .compile_effective_i(gold_compile_effective),
      .copy_start_o       (gold_copy_start),
      .copy_done_i        (gold_copy_done),
      .compile_longest_i  (gold_compile_longest),
      .pend_valid_o       (gold_pend_valid),
      .pend_time_o        (gold_pend_time),
      .pend_cycle_o       (gold_pend_cycle),
      .pend_ext_o         (gold_pend_ext),
      .pend_base_o        (gold_pend_base),
      .pend_effective_o   (gold_pend_effective),
      .pend_len_o         (gold_pend_len),
      .pend_longest_o     (gold_pend_longest),
      .swap_ok_o          (gold_swap_ok),
      .exec_near_i        (exec_near_i),
      .exec_swap_i        (exec_swap_i),
      .exec_leap_i        (exec_leap_i),
      .install_o          (gold_install),
      .reduce_req_o       (gold_reduce_req),
      .reduce_rsp_i       (gold_reduce_rsp),
      .oper_bank_o        (gold_oper_bank),
      .list_locked_o      (gold_list_locked),
      .config_pending_o   (gold_config_pending),
      .change_done_o      (gold_change_done),
      .oper_len_o         (gold_oper_len),
      .oper_cycle_o       (gold_oper_cycle),
      .oper_ext_o         (gold_oper_ext),
      .oper_base_sec_o    (gold_oper_base_sec),
      .oper_base_nsec_o   (gold_oper_base_nsec),
      .change_time_o      (gold_change_time),
      .change_errors_o    (gold_change_errors)
  );

  // The resync side of the reducer is idle, as the resync is not part of the miter.
  tul_gate_modreduce u_gold_reduce (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .resync_req_i('0),
      .resync_rsp_o(),
      .change_req_i(gold_reduce_req),
      .change_rsp_o(gold_reduce_rsp)
  );

  tul_gate_compiler u_gold_compiler (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (gold_compile_start),
      .abort_i     (gold_compile_abort),
      .len_i       (gold_compile_len),
      .cycle_i     (gold_compile_cycle),
      .oper_bank_i (gold_oper_bank),
      .done_o      (gold_compile_done),
      .effective_o (gold_compile_effective),
      .longest_o   (gold_compile_longest),
      .copy_start_i(gold_copy_start),
      .copy_len_i  (gold_pend_len),
      .copy_done_o (gold_copy_done),
      .req_o       (gold_req),
      .we_o        (gold_we),
      .addr_o      (gold_addr),
      .wdata_o     (gold_wdata),
      .gnt_i       (gnt_i),
      .rdata_i     (rdata_i)
  );

  // GATE
  logic                           gate_compile_start;
  logic                           gate_compile_abort;
  logic        [ListLenWidth-1:0] gate_compile_len;
  interval_t                      gate_compile_cycle;
  logic                           gate_compile_done;
  logic        [ListLenWidth-1:0] gate_compile_effective;
  time_left_t                     gate_compile_longest   [NumClasses];
  logic                           gate_copy_start;
  logic                           gate_copy_done;
  logic                           gate_pend_valid;
  time_ns_t                       gate_pend_time;
  interval_t                      gate_pend_cycle;
  interval_t                      gate_pend_ext;
  time_ns_t                       gate_pend_base;
  logic        [ListLenWidth-1:0] gate_pend_effective;
  logic        [ListLenWidth-1:0] gate_pend_len;
  time_left_t                     gate_pend_longest      [NumClasses];
  logic                           gate_swap_ok;
  logic                           gate_install;
  logic                           gate_oper_bank;
  logic                           gate_list_locked;
  logic                           gate_config_pending;
  logic                           gate_change_done;
  logic        [ListLenWidth-1:0] gate_oper_len;
  interval_t                      gate_oper_cycle;
  interval_t                      gate_oper_ext;
  logic        [ PtpSecWidth-1:0] gate_oper_base_sec;
  logic        [PtpNsecWidth-1:0] gate_oper_base_nsec;
  time_ns_t                       gate_change_time;
  logic        [            15:0] gate_change_errors;
  logic                           gate_req;
  logic                           gate_we;
  list_addr_t                     gate_addr;
  list_entry_t                    gate_wdata;
  reduce_req_t                    gate_reduce_req;
  reduce_rsp_t                    gate_reduce_rsp;

  tul_gate_change_mutant u_gate_change (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .gate_cfg_i         (gate_cfg_i),
      .config_change_i    (config_change_i),
      .admin_write_i      (admin_write_i),
      .time_i             (time_ns),
      .time_valid_i       (time_valid),
      .step_i             (time_step),
      .step_early_i       (time_step_early),
      .compile_start_o    (gate_compile_start),
      .compile_abort_o    (gate_compile_abort),
      .compile_len_o      (gate_compile_len),
      .compile_cycle_o    (gate_compile_cycle),
      .compile_done_i     (gate_compile_done),
      .compile_effective_i(gate_compile_effective),
      .copy_start_o       (gate_copy_start),
      .copy_done_i        (gate_copy_done),
      .compile_longest_i  (gate_compile_longest),
      .pend_valid_o       (gate_pend_valid),
      .pend_time_o        (gate_pend_time),
      .pend_cycle_o       (gate_pend_cycle),
      .pend_ext_o         (gate_pend_ext),
      .pend_base_o        (gate_pend_base),
      .pend_effective_o   (gate_pend_effective),
      .pend_len_o         (gate_pend_len),
      .pend_longest_o     (gate_pend_longest),
      .swap_ok_o          (gate_swap_ok),
      .exec_near_i        (exec_near_i),
      .exec_swap_i        (exec_swap_i),
      .exec_leap_i        (exec_leap_i),
      .install_o          (gate_install),
      .reduce_req_o       (gate_reduce_req),
      .reduce_rsp_i       (gate_reduce_rsp),
      .oper_bank_o        (gate_oper_bank),
      .list_locked_o      (gate_list_locked),
      .config_pending_o   (gate_config_pending),
      .change_done_o      (gate_change_done),
      .oper_len_o         (gate_oper_len),
      .oper_cycle_o       (gate_oper_cycle),
      .oper_ext_o         (gate_oper_ext),
      .oper_base_sec_o    (gate_oper_base_sec),
      .oper_base_nsec_o   (gate_oper_base_nsec),
      .change_time_o      (gate_change_time),
      .change_errors_o    (gate_change_errors)
  );

  // The resync side of the reducer is idle, as the resync is not part of the miter.
  tul_gate_modreduce u_gate_reduce (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .resync_req_i('0),
      .resync_rsp_o(),
      .change_req_i(gate_reduce_req),
      .change_rsp_o(gate_reduce_rsp)
  );

  tul_gate_compiler u_gate_compiler (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (gate_compile_start),
      .abort_i     (gate_compile_abort),
      .len_i       (gate_compile_len),
      .cycle_i     (gate_compile_cycle),
      .oper_bank_i (gate_oper_bank),
      .done_o      (gate_compile_done),
      .effective_o (gate_compile_effective),
      .longest_o   (gate_compile_longest),
      .copy_start_i(gate_copy_start),
      .copy_len_i  (gate_pend_len),
      .copy_done_o (gate_copy_done),
      .req_o       (gate_req),
      .we_o        (gate_we),
      .addr_o      (gate_addr),
      .wdata_o     (gate_wdata),
      .gnt_i       (gnt_i),
      .rdata_i     (rdata_i)
  );

  // OUTPUTS
  always_comb begin
    if (rst_n) begin
      assert (gold_pend_valid == gate_pend_valid);
      assert (gold_pend_time == gate_pend_time);
      assert (gold_pend_cycle == gate_pend_cycle);
      assert (gold_pend_ext == gate_pend_ext);
      assert (gold_pend_base == gate_pend_base);
      assert (gold_pend_effective == gate_pend_effective);
      assert (gold_pend_len == gate_pend_len);
      assert (gold_swap_ok == gate_swap_ok);
      assert (gold_install == gate_install);
      assert (gold_oper_bank == gate_oper_bank);
      assert (gold_list_locked == gate_list_locked);
      assert (gold_config_pending == gate_config_pending);
      assert (gold_change_done == gate_change_done);
      assert (gold_oper_len == gate_oper_len);
      assert (gold_oper_cycle == gate_oper_cycle);
      assert (gold_oper_ext == gate_oper_ext);
      assert (gold_oper_base_sec == gate_oper_base_sec);
      assert (gold_oper_base_nsec == gate_oper_base_nsec);
      assert (gold_change_time == gate_change_time);
      assert (gold_change_errors == gate_change_errors);
      assert (gold_req == gate_req);
      assert (gold_we == gate_we);
      assert (gold_addr == gate_addr);
      assert (gold_wdata == gate_wdata);
      for (int c = 0; c < NumClasses; c++) assert (gold_pend_longest[c] == gate_pend_longest[c]);
    end
  end

  // STATE
  // Equal registers make the output check one-step inductive.
  always_comb begin
    if (rst_n) begin
      assert (u_gold_change.base_q == u_gate_change.base_q);
      assert (u_gold_change.base_step_q == u_gate_change.base_step_q);
      assert (u_gold_change.change_q == u_gate_change.change_q);
      assert (u_gold_change.copied_q == u_gate_change.copied_q);
      assert (u_gold_change.disabled_swap_q == u_gate_change.disabled_swap_q);
      assert (u_gold_change.done_q == u_gate_change.done_q);
`ifdef EARLIEST_DIFFERS
      // The reset value of earliest_q differs, and it is loaded before it is read.
      assert (u_gold_change.earliest_q == u_gate_change.earliest_q
              || u_gold_change.state_q inside {4'd0, 4'd1, 4'd2});
`else
      assert (u_gold_change.earliest_q == u_gate_change.earliest_q);
`endif
      assert (u_gold_change.errors_q == u_gate_change.errors_q);
      assert (u_gold_change.flight_q == u_gate_change.flight_q);
      assert (u_gold_change.future_q == u_gate_change.future_q);
      assert (u_gold_change.oper_bank_q == u_gate_change.oper_bank_q);
      assert (u_gold_change.oper_cycle_q == u_gate_change.oper_cycle_q);
      assert (u_gold_change.oper_ext_q == u_gate_change.oper_ext_q);
      assert (u_gold_change.oper_len_q == u_gate_change.oper_len_q);
      assert (u_gold_change.oper_nsec_q == u_gate_change.oper_nsec_q);
      assert (u_gold_change.oper_sec_q == u_gate_change.oper_sec_q);
      assert (u_gold_change.oper_valid_q == u_gate_change.oper_valid_q);
      assert (u_gold_change.past_q == u_gate_change.past_q);
      assert (u_gold_change.release_count_q == u_gate_change.release_count_q);
      assert (u_gold_change.snap_cycle_q == u_gate_change.snap_cycle_q);
      assert (u_gold_change.snap_effective_q == u_gate_change.snap_effective_q);
      assert (u_gold_change.snap_ext_q == u_gate_change.snap_ext_q);
      assert (u_gold_change.snap_len_q == u_gate_change.snap_len_q);
      for (int c = 0; c < NumClasses; c++)
      assert (u_gold_change.snap_longest_q[c] == u_gate_change.snap_longest_q[c]);
      assert (u_gold_change.snap_nsec_q == u_gate_change.snap_nsec_q);
      assert (u_gold_change.snap_sec_q == u_gate_change.snap_sec_q);
      assert (u_gold_change.state_q == u_gate_change.state_q);
      assert (u_gold_reduce.dividend_q == u_gate_reduce.dividend_q);
      assert (u_gold_reduce.divisor_q == u_gate_reduce.divisor_q);
      assert (u_gold_reduce.rem_q == u_gate_reduce.rem_q);
      assert (u_gold_reduce.negative_q == u_gate_reduce.negative_q);
      assert (u_gold_reduce.count_q == u_gate_reduce.count_q);
      assert (u_gold_reduce.load_q == u_gate_reduce.load_q);
      assert (u_gold_reduce.busy_q == u_gate_reduce.busy_q);
      assert (u_gold_reduce.fix_q == u_gate_reduce.fix_q);
      assert (u_gold_reduce.done_q == u_gate_reduce.done_q);
      assert (u_gold_reduce.owner_resync_q == u_gate_reduce.owner_resync_q);
      assert (u_gold_reduce.served_q == u_gate_reduce.served_q);
      assert (u_gold_compiler.bank_q == u_gate_compiler.bank_q);
      assert (u_gold_compiler.copy_done_q == u_gate_compiler.copy_done_q);
      assert (u_gold_compiler.cycle_q == u_gate_compiler.cycle_q);
      assert (u_gold_compiler.done_q == u_gate_compiler.done_q);
      assert (u_gold_compiler.dst_bank_q == u_gate_compiler.dst_bank_q);
      assert (u_gold_compiler.effective_q == u_gate_compiler.effective_q);
      assert (u_gold_compiler.entry_q == u_gate_compiler.entry_q);
      assert (u_gold_compiler.hold_run_q == u_gate_compiler.hold_run_q);
      assert (u_gold_compiler.hold_seen_q == u_gate_compiler.hold_seen_q);
      assert (u_gold_compiler.index_q == u_gate_compiler.index_q);
      assert (u_gold_compiler.len_q == u_gate_compiler.len_q);
      for (int c = 0; c < NumClasses; c++)
      assert (u_gold_compiler.longest_q[c] == u_gate_compiler.longest_q[c]);
      assert (u_gold_compiler.offset_q == u_gate_compiler.offset_q);
      assert (u_gold_compiler.state_q == u_gate_compiler.state_q);
      assert (u_gold_compiler.succ_close_q == u_gate_compiler.succ_close_q);
      assert (u_gold_compiler.succ_dur_q == u_gate_compiler.succ_dur_q);
      assert (u_gold_compiler.succ_gates_q == u_gate_compiler.succ_gates_q);
      for (int c = 0; c < NumClasses; c++)
      assert (u_gold_compiler.succ_run_q[c] == u_gate_compiler.succ_run_q[c]);
      assert (u_gold_compiler.win_dur_q == u_gate_compiler.win_dur_q);
      assert (u_gold_compiler.win_gates_q == u_gate_compiler.win_gates_q);
      for (int c = 0; c < NumClasses; c++)
      assert (u_gold_compiler.win_run_q[c] == u_gate_compiler.win_run_q[c]);
      assert (u_gold_compiler.wrap_hold_q == u_gate_compiler.wrap_hold_q);
      assert (u_gold_compiler.write_q == u_gate_compiler.write_q);
    end
  end

endmodule
