// Admin register writes and CONFIG_CHANGE placed on each cycle around the start of the swap, which
// begins two cycles before W, the first cycle whose sample instant lies 16,800 ns or less before the
// change time. A write before the swap begins is accepted and cancels or replaces the pending
// change, and one from the cycle the swap begins on is refused while the change goes ahead. Class 2
// opens for 200 ns at each cycle start of a 20 us list, and every change is to the same list with
// its base time 17,008 ns into a running cycle, so a frame queued before the change time leaves at
// the change time when the change goes ahead and 2,992 ns later when the old list keeps running.
localparam longint LockEdgeCycleNs = 20000;
localparam longint LockEdgeCutNs   = 17008;
localparam longint LockEdgeLockNs  = 16800;  // swap lead before the change time
localparam longint LockEdgeOpenNs  = 200;
localparam int     LockEdgeAhead   = 2;  // swap begins this many cycles before W

int lock_edge_first_refused [2];

function automatic string lock_edge_offset(input int offset);
  return $sformatf("%s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
endfunction

// The admin register at `index` (0x0044 to 0x005C) and the value it already holds
function automatic logic [15:0] lock_edge_address(input int index);
  return RegAdminGateStates + 16'(4 * (index % 7));
endfunction

function automatic logic [31:0] lock_edge_value(input int index, input longint base_ns);
  case (index % 7)
    0: return 32'hFF;
    1: return 32'd2;
    2: return 32'(LockEdgeCycleNs);
    3: return 32'd0;
    4: return 32'(base_ns % 64'd1000000000);
    5: return 32'(base_ns / 64'd1000000000);
    default: return 32'd0;
  endcase
endfunction

// One change whose swap begins in cycle W, with a write whose access phase is in W + offset.
// `running_ns` is a cycle start of the list in force and `running_base_ns` its base time. Both
// move to the list that runs after this change.
task automatic lock_edge_attempt(input bit is_change, input int offset, inout longint running_ns,
                                 inout longint running_base_ns);
  longint change_ns;
  longint base_ns;
  longint swap_cycle;
  longint write_cycle;
  longint replaced_ns;
  longint opening;
  logic [15:0] address;
  logic [31:0] value;
  logic [31:0] rdata;
  logic [31:0] status;
  logic [31:0] oper_base;
  bit refused;
  bit went_ahead;
  int waits;
  int unsigned tag;
  string what;

  // next change far enough ahead for the compile bound and the change margin
  base_ns = running_ns + ((gate_now_ns() + 90000 - running_ns) / LockEdgeCycleNs + 1) * LockEdgeCycleNs +
            LockEdgeCutNs;
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  apb_write(RegGateCtrl, 32'h3);
  gate_write_ps = gate_now_ps();
  gate_read_change_time(change_ns);
  swap_cycle = gate_sample_cycle(change_ns - LockEdgeLockNs);
  what = $sformatf("%s in W %s", is_change ? "CONFIG_CHANGE" : "admin register write",
                   lock_edge_offset(offset));
  expect_equal({what, ": change time"}, change_ns, base_ns);

  // the write on its cycle
  address = is_change ? RegGateCtrl : lock_edge_address(offset + 8);
  value = is_change ? 32'h3 : lock_edge_value(offset + 8, base_ns);
  apb_wait_idle();
  gate_wait_cycle(swap_cycle + offset - 2);
  apb_access(1'b1, address, value, 4'hF, rdata, refused, waits);
  write_cycle = u_monitors.last_apb_cycle;
  if (is_change) gate_write_ps = gate_now_ps();
  apb_read(RegStatus, status);
  tb_info($sformatf("%s: access phase in cycle %0d (W %0d), PSLVERR %0d, then STATUS[1:0] %b", what,
                    write_cycle, swap_cycle, refused, status[1:0]));
  expect_equal({what, ": access cycle"}, write_cycle, swap_cycle + offset);
  if (refused && status[1] !== 1'b1)
    tb_error({what, ": refused while LIST_LOCKED reads 0"});
  if (!refused && !is_change && status[1:0] !== 2'b00)
    tb_error($sformatf("%s: accepted, but the change was not cancelled (STATUS[1:0] %b)", what, status[1:0]));
  if (!refused && is_change && status[1:0] !== 2'b01)
    tb_error($sformatf("%s: accepted, but no replacing change is pending and unlocked (STATUS[1:0] %b)",
                       what, status[1:0]));
  if (refused != (offset >= -LockEdgeAhead))
    tb_error($sformatf("%s: PSLVERR %0d, but writes are refused exactly from the cycle the swap begins, W - %0d",
                       what, refused, LockEdgeAhead));
  if (refused && lock_edge_first_refused[is_change] > offset) lock_edge_first_refused[is_change] = offset;

  // a class 2 frame for the first opening after the change time
  gate_wait_until((change_ns - 10000) * 1000);
  tag = fabric_frame(2, 100, $urandom);
  opening = refused ? change_ns : change_ns - LockEdgeCutNs + LockEdgeCycleNs;
  gate_wait_until((opening + 2 * LockEdgeOpenNs) * 1000);
  gate_expect_opening(tag, opening * 1000, {what, ": class 2 frame"});
  apb_read(GateRegOperBaseNsec, oper_base);
  went_ahead = oper_base == 32'(change_ns % 64'd1000000000);
  expect_equal({what, ": OPER_BASE_NSEC after the change time"}, oper_base,
               (refused ? change_ns : running_base_ns) % 64'd1000000000);

  // An accepted CONFIG_CHANGE is read back, which also keeps the gate model in step. The
  // replacing change starts the same list again, whole cycles later.
  replaced_ns = 0;
  if (is_change && !refused) begin
    gate_read_change_time(replaced_ns);
    if (!went_ahead && (replaced_ns <= change_ns || (replaced_ns - change_ns) % LockEdgeCycleNs != 0))
      tb_error($sformatf("%s: the replacing change time %0d ns is not whole cycles after %0d ns", what,
                         replaced_ns, change_ns));
  end
  if (went_ahead) begin
    running_ns = change_ns;
    running_base_ns = change_ns;
  end else if (replaced_ns > change_ns) begin
    gate_wait_until(replaced_ns * 1000);
    running_ns = replaced_ns;
    running_base_ns = base_ns;
  end
  gate_wait_unlocked(what);

  // After a response or a list that the rule does not give, the gate model can hold another list
  // than the design, so one more change is left to run to bring both to the same list.
  if (refused != (offset >= -LockEdgeAhead) || went_ahead != refused) begin
    base_ns = running_ns + ((gate_now_ns() + 90000 - running_ns) / LockEdgeCycleNs + 1) * LockEdgeCycleNs;
    apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
    apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
    gate_change_at(base_ns, {what, ": list set again"});
    gate_wait_until(base_ns * 1000 + 1000000);
    gate_wait_unlocked({what, ": list set again"});
    running_ns = base_ns;
    running_base_ns = base_ns;
  end
endtask

task automatic test_gate_lock_edge_write();
  int first_offset;
  int last_offset;
  longint running_ns;
  longint running_base_ns;

  if (!$value$plusargs("edge_first=%d", first_offset)) first_offset = -8;
  if (!$value$plusargs("edge_last=%d", last_offset)) last_offset = 4;
  tb_set_budget(150000 + 2 * (last_offset - first_offset + 1) * 120000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);
  lock_edge_first_refused[0] = last_offset + 1;
  lock_edge_first_refused[1] = last_offset + 1;

  // Change times 8 ns past a multiple of 16 ns lie half a clock period off the grid of the time of
  // day, so the cycle in which the swap begins does not hang on the rounding of the lead.
  running_ns = (gate_now_ns() + 110000) / 16000 * 16000 + 8;
  gate_list(2, LockEdgeCycleNs, 0, running_ns);
  gate_entry(0, 8'hFF, LockEdgeOpenNs);
  gate_entry(1, 8'hFB, LockEdgeCycleNs - LockEdgeOpenNs);
  gate_change_at(running_ns, "running list");
  running_base_ns = running_ns;
  gate_wait_unlocked("running list");

  for (int pass = 0; pass < 2; pass++)
    for (int offset = first_offset; offset <= last_offset; offset++)
      lock_edge_attempt(pass == 1, offset, running_ns, running_base_ns);

  $display("MEASURED gate_lock_edge_write: register writes refused from W %s, CONFIG_CHANGE from W %s, writes placed in W %s to W %s",
           lock_edge_offset(lock_edge_first_refused[0]), lock_edge_offset(lock_edge_first_refused[1]),
           lock_edge_offset(first_offset), lock_edge_offset(last_offset));
  gate_release_all();
  finish_test();
endtask
