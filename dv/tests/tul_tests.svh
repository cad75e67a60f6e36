// HELPERS
localparam int QuietWaitCycles = 48;
localparam int DrainTimeoutCycles = 400000;

function automatic logic [15:0] class_register(input int class_index, input logic [15:0] offset);
  return RegClassBase + RegClassStride * 16'(class_index) + offset;
endfunction

task automatic expect_equal(input string what, input longint seen, input longint expected);
  if (seen != expected) tb_error($sformatf("%s: %0d, expected %0d", what, seen, expected));
endtask

task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                           input string what);
  logic [31:0] data;
  apb_read(address, data);
  if (data !== expected)
    tb_error($sformatf("%s (%04h) read %08h, expected %08h", what, address, data, expected));
endtask

task automatic set_cell_limits(input int class_index, input int reserved, input int maximum);
  apb_write(class_register(class_index, RegCellLimits), {6'h0, 10'(maximum), 6'h0, 10'(reserved)});
endtask

// Fabric done, stores finished and the port quiet long enough for the register checks.
task automatic wait_settled();
  fabric_wait_idle();
  wait_cycles(QuietWaitCycles);
endtask

// Expected CELLS_HELD per class for check_cells
int held_expected [ClassCount];

task automatic check_cells(input int free_expected, input string what);
  expect_read(RegFreeCells, 32'(free_expected), {what, " FREE_CELLS"});
  for (int c = 0; c < ClassCount; c++)
    expect_read(class_register(c, RegCellsHeld), 32'(held_expected[c]),
                $sformatf("%s CELLS_HELD[%0d]", what, c));
endtask

// Every test ends here: all admitted frames out and every cell back in the pool. The monitor
// compares the same reads with its own model, and must have done so.
task automatic finish_test();
  int unsigned read_checks;
  int unsigned conservation_checks;
  mac_ready_always();
  wait_drain(DrainTimeoutCycles);
  wait_cycles(QuietWaitCycles);
  read_checks = u_monitors.read_checks;
  conservation_checks = u_monitors.conservation_checks;
  for (int c = 0; c < ClassCount; c++) held_expected[c] = 0;
  check_cells(CellCount, "after drain");
  expect_equal("frames stored and not sent (monitor)", u_monitors.stored_waiting, 0);
  expect_equal("cell reads compared by the monitor", u_monitors.read_checks - read_checks, ClassCount + 1);
  expect_equal("pool sums checked by the monitor", u_monitors.conservation_checks - conservation_checks, 1);
endtask

// MONITOR LOG
// Frame n sent since time 0 (u_monitors.tx_frames_total counts them), modulo the log depth.
function automatic longint sent_port_time(input int unsigned index);
  return u_monitors.log_port_time[index % 4096];
endfunction

function automatic longint sent_tlast(input int unsigned index);
  return u_monitors.log_tlast[index % 4096];
endfunction

function automatic int sent_class(input int unsigned index);
  return u_monitors.log_class[index % 4096];
endfunction

function automatic int sent_length(input int unsigned index);
  return u_monitors.log_length[index % 4096];
endfunction

function automatic int sent_period(input int unsigned index);
  return u_monitors.log_period[index % 4096];
endfunction

function automatic int unsigned sent_tag(input int unsigned index);
  return u_monitors.log_tag[index % 4096];
endfunction

function automatic int unsigned sent_total();
  return u_monitors.tx_frames_total;
endfunction

// Wire cycles of a whole frame, from the specification table
function automatic int frame_wire_cycles(input int length, input int rate);
  int units = (8 + length + 4 + 12) * 10;
  int per_cycle = rate == 3 ? 40 : rate == 2 ? 20 : rate == 1 ? 10 : 4;
  return (units + per_cycle - 1) / per_cycle;
endfunction

function automatic int rate_period(input int rate);
  return rate == 3 ? 1 : rate == 2 ? 2 : rate == 1 ? 4 : 10;
endfunction

`include "test_smoke_all_classes.svh"
`include "test_random_traffic.svh"
`include "test_bad_frames.svh"
`include "test_buffer_full.svh"
`include "test_reset_mid_traffic.svh"
`include "test_line_rate_64.svh"
`include "test_rate_change.svh"
`include "test_apb_errors.svh"
`include "test_reg_reset_values.svh"
`include "test_release_timing.svh"
`include "test_release_cell_edge.svh"
`include "test_gate_common.svh"
`include "test_gate_accuracy.svh"
`include "test_gate_fit_64.svh"
`include "test_gate_fit_fraction.svh"
`include "test_gate_long_entries.svh"
`include "test_gate_ext_change.svh"
`include "test_gate_time_step.svh"
`include "test_gate_step_lead.svh"
`include "test_cbs_bandwidth.svh"
`include "test_cbs_rate_negative_credit.svh"
`include "test_cbs_rate_large_slope.svh"
`include "test_cqf_boundary_arrival.svh"
`include "test_cqf_overrun.svh"
`include "test_mode_change_queued.svh"
`include "test_mode_change_negative_credit.svh"
`include "test_config_reservation_full.svh"
`include "test_config_errors.svh"
`include "test_reset_cbs_traffic.svh"
`include "test_config_drop_nowindow.svh"
`include "test_config_list_locked.svh"
`include "test_preempt_common.svh"
`include "test_preempt_cut_sizes.svh"
`include "test_preempt_verified_drop.svh"
`include "test_preempt_status_change.svh"
`include "test_preempt_ready_low.svh"
`include "test_preempt_reset.svh"
`include "test_preempt_hold_window.svh"
`include "test_preempt_hold_left.svh"
`include "test_preempt_gate_never_reopens.svh"
`include "test_preempt_express_blocking.svh"
`include "test_preempt_random.svh"
`include "test_gate_base_past.svh"
`include "test_gate_copyback.svh"
`include "test_gate_last_entry_cut.svh"
`include "test_gate_reset_mid.svh"
`include "test_gate_cancel_boundary.svh"
`include "test_gate_change_on_wire.svh"
`include "test_gate_head_drop.svh"
`include "test_gate_pending_replace.svh"
`include "test_gate_random.svh"
`include "test_gate_random_steps.svh"
`include "test_gate_step_range.svh"
`include "test_gate_lock_edge_write.svh"
`include "test_gate_lock_last_entry.svh"
`include "test_gate_time_adjust.svh"
`include "test_gate_step_past_change.svh"
`include "test_gate_step_seconds_rollover.svh"
`include "test_gate_hold_only_window.svh"
`include "test_gate_cancel_lock_edge.svh"
`include "test_gate_late_arm.svh"
`include "test_preempt_express_prefetch.svh"
`include "test_gate_double_step.svh"
`include "test_gate_step_resync_end.svh"
`include "test_gate_two_forward_steps.svh"
`include "test_gate_step_during_change_calc.svh"
`include "test_gate_step_hold_boundary.svh"
`include "test_gate_reenable_locked.svh"
`include "test_cbs_credit_common.svh"
`include "test_cbs_head_drop_credit.svh"
`include "test_cbs_slope_rate_change.svh"
`include "test_cbs_remainder_zeroing.svh"
`include "test_cbs_preempt_overhead.svh"
`include "test_drop_refill_common.svh"
`include "test_drop_refill_sender_above.svh"
`include "test_drop_refill_sender_below.svh"
`include "test_drop_refill_timing.svh"
`include "test_gate_fit_window_edge.svh"
`include "test_gate_step_into_extension.svh"
`include "test_rate_leave_1g.svh"
`include "test_drop_storm_ports.svh"
`include "test_drop_storm_runts.svh"

// DISPATCH
// An if chain, because Icarus cannot compare strings in a case statement.
// TEST PROCESSES
// Every test runs in a process of its own. Called from one dispatch task, all tests were inlined
// into a single coroutine that took Verilator several minutes to compile.
event test_start;
bit   test_found;
bit   test_done;

`define TUL_TEST_PROCESS(name) \
  initial begin \
    @(test_start); \
    if (test_name == `"name`") begin \
      test_found = 1'b1; \
      void'($urandom(tb_seed)); \
      test_``name(); \
      test_done = 1'b1; \
    end \
  end

`TUL_TEST_PROCESS(smoke_all_classes)
`TUL_TEST_PROCESS(random_traffic)
`TUL_TEST_PROCESS(bad_frames)
`TUL_TEST_PROCESS(buffer_full)
`TUL_TEST_PROCESS(reset_mid_traffic)
`TUL_TEST_PROCESS(line_rate_64)
`TUL_TEST_PROCESS(rate_change)
`TUL_TEST_PROCESS(apb_errors)
`TUL_TEST_PROCESS(apb_list_errors)
`TUL_TEST_PROCESS(reg_reset_values)
`TUL_TEST_PROCESS(release_timing)
`TUL_TEST_PROCESS(release_cell_edge)
`TUL_TEST_PROCESS(gate_accuracy)
`TUL_TEST_PROCESS(gate_fit_64)
`TUL_TEST_PROCESS(gate_fit_fraction)
`TUL_TEST_PROCESS(gate_long_entries)
`TUL_TEST_PROCESS(gate_ext_change)
`TUL_TEST_PROCESS(gate_time_step)
`TUL_TEST_PROCESS(gate_step_lead)
`TUL_TEST_PROCESS(cbs_bandwidth)
`TUL_TEST_PROCESS(cbs_bandwidth_preempt)
`TUL_TEST_PROCESS(cbs_rate_negative_credit)
`TUL_TEST_PROCESS(cbs_rate_large_slope)
`TUL_TEST_PROCESS(cqf_boundary_arrival)
`TUL_TEST_PROCESS(cqf_overrun)
`TUL_TEST_PROCESS(mode_change_queued)
`TUL_TEST_PROCESS(mode_change_negative_credit)
`TUL_TEST_PROCESS(config_reservation_full)
`TUL_TEST_PROCESS(config_errors)
`TUL_TEST_PROCESS(reset_cbs_traffic)
`TUL_TEST_PROCESS(config_drop_nowindow)
`TUL_TEST_PROCESS(config_list_locked)
`TUL_TEST_PROCESS(preempt_cut_sizes)
`TUL_TEST_PROCESS(preempt_verified_drop)
`TUL_TEST_PROCESS(preempt_status_change)
`TUL_TEST_PROCESS(preempt_ready_low)
`TUL_TEST_PROCESS(preempt_reset)
`TUL_TEST_PROCESS(preempt_hold_window)
`TUL_TEST_PROCESS(preempt_hold_left)
`TUL_TEST_PROCESS(preempt_gate_never_reopens)
`TUL_TEST_PROCESS(preempt_express_blocking)
`TUL_TEST_PROCESS(preempt_random)
`TUL_TEST_PROCESS(gate_base_past)
`TUL_TEST_PROCESS(gate_copyback)
`TUL_TEST_PROCESS(gate_copyback_short_early)
`TUL_TEST_PROCESS(gate_copyback_short_late)
`TUL_TEST_PROCESS(gate_copyback_short_alone)
`TUL_TEST_PROCESS(gate_last_entry_cut)
`TUL_TEST_PROCESS(gate_reset_mid)
`TUL_TEST_PROCESS(gate_cancel_boundary)
`TUL_TEST_PROCESS(gate_change_on_wire)
`TUL_TEST_PROCESS(gate_head_drop)
`TUL_TEST_PROCESS(gate_pending_replace)
`TUL_TEST_PROCESS(gate_random)
`TUL_TEST_PROCESS(gate_random_steps)
`TUL_TEST_PROCESS(gate_step_range)
`TUL_TEST_PROCESS(gate_lock_edge_write)
`TUL_TEST_PROCESS(gate_lock_last_entry)
`TUL_TEST_PROCESS(gate_time_adjust)
`TUL_TEST_PROCESS(gate_step_past_change)
`TUL_TEST_PROCESS(gate_step_seconds_rollover)
`TUL_TEST_PROCESS(gate_hold_only_window)
`TUL_TEST_PROCESS(gate_cancel_lock_edge)
`TUL_TEST_PROCESS(gate_late_arm)
`TUL_TEST_PROCESS(preempt_express_prefetch)
`TUL_TEST_PROCESS(gate_double_step)
`TUL_TEST_PROCESS(gate_step_resync_end)
`TUL_TEST_PROCESS(gate_two_forward_steps)
`TUL_TEST_PROCESS(gate_step_during_change_calc)
`TUL_TEST_PROCESS(gate_step_hold_boundary)
`TUL_TEST_PROCESS(gate_reenable_locked)
`TUL_TEST_PROCESS(cbs_head_drop_credit)
`TUL_TEST_PROCESS(cbs_slope_rate_change)
`TUL_TEST_PROCESS(cbs_remainder_zeroing)
`TUL_TEST_PROCESS(cbs_preempt_overhead)
`TUL_TEST_PROCESS(drop_refill_sender_above)
`TUL_TEST_PROCESS(drop_refill_sender_below)
`TUL_TEST_PROCESS(drop_refill_timing)
`TUL_TEST_PROCESS(gate_fit_window_edge)
`TUL_TEST_PROCESS(gate_step_into_extension)
`TUL_TEST_PROCESS(rate_leave_1g)
`TUL_TEST_PROCESS(drop_storm_ports)
`TUL_TEST_PROCESS(drop_storm_runts)

task automatic run_test(input string name);
  -> test_start;
  #1;
  if (!test_found) tb_error($sformatf("unknown test %s", name));
  else wait (test_done);
endtask
