// Admin register writes and CONFIG_CHANGE placed around the start of the swap of a change that
// extends a cycle in which no gate is open across the start of the last entry. The swap then begins
// two cycles before L, the first cycle whose sample instant lies in that entry. Class 2 is open for
// 10 us in entry 1 and for 400 ns in the last entry, and entry 0 keeps it closed, so a 1,000-byte
// frame (810 ns at 10 Gb/s) that waits for the last entry fits there only on the extension. A write
// in L - 4 or L - 3 is accepted and drops the extension, and the frame must then wait for entry 1
// of the next cycle. A write in L - 2 is refused, and the frame counts on the extension from the
// third cycle after LIST_LOCKED is set, so it leaves exactly 12 cycles after the sample of L + 1.
localparam longint LastEntryCycleNs   = 20000;
localparam longint LastEntryExtNs     = 30000;
localparam longint LastEntryOpenNs    = 400;    // last entry
localparam longint LastEntryWindowNs  = 10000;  // entry 1
localparam longint LastEntryFirstNs   = 4000;   // entry 0
localparam longint LastEntryStretchNs = 18000;  // change time after the nominal cycle end
localparam int     LastEntryBytes     = 1000;
localparam int     LastEntryAhead     = 2;      // swap begins this many cycles before L

task automatic lock_last_entry_attempt(input bit is_change, input int offset, inout longint running_ns);
  longint nominal_ns;
  longint base_ns;
  longint change_ns;
  longint replaced_ns;
  longint last_cycle;
  longint write_cycle;
  logic [15:0] address;
  logic [31:0] value;
  logic [31:0] rdata;
  logic [31:0] status;
  bit refused;
  int waits;
  int unsigned tag;
  string what;

  what = $sformatf("%s in L %s%0d", is_change ? "CONFIG_CHANGE" : "admin register write",
                   offset < 0 ? "- " : "+ ", offset < 0 ? -offset : offset);

  // change that stretches the cycle ending at nominal_ns
  nominal_ns = running_ns + ((gate_now_ns() + 110000 - running_ns) / LastEntryCycleNs + 1) * LastEntryCycleNs;
  base_ns = nominal_ns + LastEntryStretchNs;
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  gate_change(change_ns);
  expect_equal({what, ": change time"}, change_ns, base_ns);
  last_cycle = gate_sample_cycle(nominal_ns - LastEntryOpenNs);

  // class 2 frame queued after entry 1 has closed
  gate_wait_until((nominal_ns - LastEntryOpenNs - 4000) * 1000);
  tag = fabric_frame(2, LastEntryBytes, $urandom);

  // the write on its cycle
  address = is_change ? RegGateCtrl : RegAdminGateStates;
  value = is_change ? 32'h3 : 32'hFF;
  apb_wait_idle();
  gate_wait_cycle(last_cycle - LastEntryAhead - 1 + offset - 2);
  apb_access(1'b1, address, value, 4'hF, rdata, refused, waits);
  write_cycle = u_monitors.last_apb_cycle;
  if (is_change && !refused) gate_write_ps = gate_now_ps();
  apb_read(RegStatus, status);
  tb_info($sformatf("%s: access phase in cycle %0d (L %0d), PSLVERR %0d, then STATUS[1:0] %b", what,
                    write_cycle, last_cycle, refused, status[1:0]));
  expect_equal({what, ": access cycle"}, write_cycle, last_cycle - LastEntryAhead - 1 + offset);
  expect_equal({what, ": PSLVERR"}, refused, offset > 0);
  if (refused && status[1:0] !== 2'b11)
    tb_error($sformatf("%s: refused, but STATUS[1:0] reads %b", what, status[1:0]));
  if (!refused && !is_change && status[1:0] !== 2'b00)
    tb_error($sformatf("%s: accepted, but the change was not cancelled (STATUS[1:0] %b)", what, status[1:0]));
  if (!refused && is_change && status[1:0] !== 2'b01)
    tb_error($sformatf("%s: accepted, but no replacing change is pending and unlocked (STATUS[1:0] %b)",
                       what, status[1:0]));

  // the frame on the extension, or in entry 1 of the next cycle
  gate_wait_until((nominal_ns + LastEntryFirstNs + 2000) * 1000);
  if (refused)
    expect_equal({what, ": first word of the class 2 frame"}, gate_port_of(tag),
                 last_cycle + 1 + TxLeadCycles);
  else
    gate_expect_opening(tag, (nominal_ns + LastEntryFirstNs) * 1000, {what, ": class 2 frame"});

  // A replacing change has the same base time, which is then too close and moves on by whole
  // cycles. It is read back so that the gate model learns it.
  if (refused) begin
    running_ns = change_ns;
  end else if (is_change) begin
    gate_read_change_time(replaced_ns);
    expect_equal({what, ": replacing change time"}, replaced_ns, base_ns + LastEntryCycleNs);
    gate_wait_until(replaced_ns * 1000);
    running_ns = replaced_ns;
  end
  gate_wait_unlocked(what);
endtask

task automatic test_gate_lock_last_entry();
  longint running_ns;
  int passes;

  passes = $test$plusargs("writes_only") ? 1 : 2;
  tb_set_budget(150000 + passes * 3 * 110000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);

  // Only class 2 has a gate bit, so no other gate is open across the start of the last entry.
  running_ns = (gate_now_ns() + 110000) / 16000 * 16000 + 8;
  gate_list(4, LastEntryCycleNs, LastEntryExtNs, running_ns);
  gate_entry(0, 8'h00, LastEntryFirstNs);
  gate_entry(1, 8'h04, LastEntryWindowNs);
  gate_entry(2, 8'h00, LastEntryCycleNs - LastEntryFirstNs - LastEntryWindowNs - LastEntryOpenNs);
  gate_entry(3, 8'h04, LastEntryOpenNs);
  gate_change_at(running_ns, "running list");
  gate_wait_unlocked("running list");

  for (int pass = 0; pass < passes; pass++)
    for (int offset = -1; offset <= 1; offset++)
      lock_last_entry_attempt(pass == 1, offset, running_ns);

  gate_release_all();
  finish_test();
endtask
