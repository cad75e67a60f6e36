// GATE LIST REGISTERS
localparam logic [15:0] GateRegOperListLen   = 16'h0064;
localparam logic [15:0] GateRegOperCycleTime = 16'h0068;
localparam logic [15:0] GateRegOperCycleExt  = 16'h006C;
localparam logic [15:0] GateRegOperBaseNsec  = 16'h0070;
localparam logic [15:0] GateRegOperBaseSecLo = 16'h0074;
localparam logic [15:0] GateRegOperBaseSecHi = 16'h0078;
localparam logic [15:0] GateRegChangeTimeLo  = 16'h007C;
localparam logic [15:0] GateRegChangeTimeHi  = 16'h0080;

localparam int     GateModeStrict = 0;
localparam int     GateModeGated  = 3;
localparam longint GateStartSec   = 1000;
localparam longint GateAccuracyCycles = 2;

longint gate_write_ps;
longint gate_worst_offset;
int     gate_openings_measured;

// TIME
function automatic longint gate_now_ps();
  return tul_tb_gate_model_pkg::gm_time_at(u_monitors.cycle);
endfunction

function automatic longint gate_now_ns();
  return gate_now_ps() / 1000;
endfunction

// First monitor cycle whose time of day is at least `instant` (ps)
function automatic longint gate_cycle_of(input longint instant);
  return tul_tb_gate_model_pkg::gm_cycle_of(instant);
endfunction

// First cycle whose sample instant, the 1588 time at the ports plus exactly 12 x 3.2 ns, is at or
// after `instant_ns`. The ports carry the fraction truncated to 2^-16 ns, so where the lead reaches
// the instant exactly in ps it falls a few fs short, and the instant is reached one cycle later.
// The time in ps is exact only while every time set and step is whole ns, as in the gate tests.
function automatic longint gate_sample_cycle(input longint instant_ns);
  longint at_cycle = gate_cycle_of(instant_ns * 1000 - tul_tb_gate_model_pkg::LeadPs);
  while (!gate_sample_reaches(at_cycle, instant_ns)) at_cycle++;
  return at_cycle;
endfunction

// Compared in fifths of 2^-16 ns, in which 3.2 ns is exactly 2^20
function automatic bit gate_sample_reaches(input longint at_cycle, input longint instant_ns);
  longint offset_ps = tul_tb_gate_model_pkg::gm_time_at(at_cycle) - instant_ns * 1000;
  longint port_units = offset_ps * 65536;
  port_units = port_units >= 0 ? port_units / 1000 : -((999 - port_units) / 1000);
  return 5 * port_units + longint'(TxLeadCycles) * 1048576 >= 0;
endfunction

task automatic gate_tick();
  @(posedge u_monitors.clk_i);
  #1;
endtask

task automatic gate_wait_until(input longint instant);
  while (gate_now_ps() < instant) gate_tick();
endtask

task automatic gate_wait_cycle(input longint at_cycle);
  while (u_monitors.cycle < at_cycle) gate_tick();
endtask

// Whole nanoseconds, well clear of the present
task automatic gate_start_clock();
  ptp_set(GateStartSec, 0, 0);
  wait_cycles(8);
endtask

function automatic longint gate_round_us(input longint ns);
  return (ns + 999) / 1000 * 1000;
endfunction

// LIST PROGRAMMING
task automatic gate_entry(input int index, input logic [7:0] gates, input longint interval_ns,
                          input int operation = 0);
  apb_write(AdminWindowBase + 16'(8 * index), {22'h0, 2'(operation), gates});
  apb_write(AdminWindowBase + 16'(8 * index + 4), 32'(interval_ns));
endtask

task automatic gate_list(input int length, input longint cycle_ns, input longint ext_ns,
                         input longint base_ns);
  apb_write(RegAdminListLen, 32'(length));
  apb_write(RegAdminCycleTime, 32'(cycle_ns));
  apb_write(RegAdminCycleExt, 32'(ext_ns));
  apb_write(RegAdminBaseNsec, 32'(base_ns % 64'd1000000000));
  apb_write(RegAdminBaseSecLo, 32'(base_ns / 64'd1000000000));
  apb_write(RegAdminBaseSecHi, 32'((base_ns / 64'd1000000000) >> 32));
endtask

task automatic gate_set_mode(input int class_index, input int mode);
  apb_write(class_register(class_index, RegClassMode), 32'(mode));
endtask

// CONFIG_CHANGE with the list enabled, then CHANGE_TIME once the compile bound is over
task automatic gate_change(output longint change_ns);
  apb_write(RegGateCtrl, 32'h3);
  gate_write_ps = gate_now_ps();
  gate_read_change_time(change_ns);
endtask

task automatic gate_read_change_time(output longint change_ns);
  logic [31:0] low;
  logic [31:0] high;
  gate_wait_until(gate_write_ps + tul_tb_gate_model_pkg::CompileBoundNs * 1000 + 10000);
  apb_read(GateRegChangeTimeLo, low);
  apb_read(GateRegChangeTimeHi, high);
  change_ns = longint'({high, low});
  tb_info($sformatf("gate list change time %0d ns, %0d ns after CONFIG_CHANGE", change_ns,
                    change_ns - gate_write_ps / 1000));
endtask

// One plain write that completes exactly in `at_cycle`. The access is posted two cycles ahead.
task automatic gate_write_at(input longint at_cycle, input logic [15:0] addr,
                             input logic [31:0] data, input bit expect_error);
  apb_wait_idle();
  if (u_monitors.cycle > at_cycle - 2) begin
    tb_error($sformatf("gate_write_at: cycle %0d already passed", at_cycle));
    return;
  end
  gate_wait_cycle(at_cycle - 2);
  apb_post(1'b1, addr, data, 4'hF, expect_error);
  apb_wait_idle();
  if (u_monitors.last_apb_cycle != at_cycle)
    tb_error($sformatf("gate_write_at: write completed at cycle %0d, meant for %0d",
                       u_monitors.last_apb_cycle, at_cycle));
endtask

// TRANSMIT LOG
// Port cycle of the frame whose first word carries `tag`, -1 if it has not left
function automatic longint gate_port_of(input int unsigned tag);
  int unsigned total = sent_total();
  for (int unsigned k = 0; k < 4096 && k < total; k++)
    if (sent_tag(total - 1 - k) == tag) return sent_port_time(total - 1 - k);
  return -1;
endfunction

// A frame that waited on a gate opening at `instant` sends its first word within the accuracy
// target of the first cycle at or after it.
task automatic gate_expect_opening(input int unsigned tag, input longint instant, input string what);
  longint port = gate_port_of(tag);
  longint due = gate_cycle_of(instant);
  longint offset = port - due;
  if (port < 0) begin
    tb_error($sformatf("%s: frame %0d never left", what, tag));
    return;
  end
  gate_openings_measured++;
  if (offset > gate_worst_offset) gate_worst_offset = offset;
  if (offset < 0 || offset > GateAccuracyCycles)
    tb_error($sformatf("%s: first word at cycle %0d, %0d cycles from the opening at %0d ns (allowed 0 to %0d)",
                       what, port, offset, instant / 1000, GateAccuracyCycles));
endtask

// The frame fits exactly, so it must leave in the very cycle of the instant.
task automatic gate_expect_exact(input int unsigned tag, input longint instant, input string what);
  longint port = gate_port_of(tag);
  if (port != gate_cycle_of(instant))
    tb_error($sformatf("%s: first word at cycle %0d, expected exactly cycle %0d (%0d ns)", what, port,
                       gate_cycle_of(instant), instant / 1000));
endtask

// Left no earlier than `instant`
task automatic gate_expect_not_before(input int unsigned tag, input longint instant, input string what);
  longint port = gate_port_of(tag);
  if (port < 0) tb_error($sformatf("%s: frame %0d never left", what, tag));
  else if (port < gate_cycle_of(instant))
    tb_error($sformatf("%s: first word at cycle %0d, before cycle %0d (%0d ns)", what, port,
                       gate_cycle_of(instant), instant / 1000));
endtask

function automatic longint gate_byte_ps(input int rate);
  return rate == 3 ? 800 : rate == 2 ? 1600 : rate == 1 ? 3200 : 8000;
endfunction

// Time a frame of `length` fabric bytes needs before its gate closes: preamble, data and FCS
function automatic longint gate_need_ps(input int length, input int rate);
  return longint'(8 + length + 4) * gate_byte_ps(rate);
endfunction

// The list back to disabled with every class strict, so the drain at the end is not gated
task automatic gate_release_all();
  apb_wait_idle();
  apb_write(RegGateCtrl, 32'h0);
  for (int c = 0; c < ClassCount; c++) gate_set_mode(c, GateModeStrict);
endtask

// STATUS until the change has swapped and its copy-back has ended
task automatic gate_wait_unlocked(input string what);
  logic [31:0] status;
  for (int k = 0; k < 2000; k++) begin
    apb_read(RegStatus, status);
    if (status[1:0] == 2'b00) return;
    wait_cycles(16);
  end
  tb_error($sformatf("%s: STATUS still shows the change pending or locked", what));
endtask

// A list change at base_ns, which lies far enough ahead to be the change time itself
task automatic gate_change_at(input longint base_ns, input string what);
  longint change_ns;
  gate_change(change_ns);
  expect_equal({what, " change time"}, change_ns, base_ns);
endtask
