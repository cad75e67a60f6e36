// A step of 38,414 ns forward or back at every point of the change-time calculation, for a base
// time 10 to 60 cycles in the past. Lists alternate between a two-entry list that closes classes 0
// to 3 for 9 us of 10 us and a one-entry list of 3,472 ns that keeps them open.
localparam longint CalcStepNs = 38414;
localparam longint CalcOldCycleNs = 10000;
localparam longint CalcNewCycleNs = 3472;
localparam int     CalcReadCycles = 1500;        // CHANGE_TIME read every other cycle this long
localparam longint CalcResampleCycles = 11;      // step to the earliest new time sample
localparam longint CalcSampleLagCycles = 64;     // time sample to CHANGE_TIME, measured up to 50
localparam longint CalcCompileCycles = 20700;    // compile bound, in cycles
localparam int     CalcSweepPoints = 24;

longint calc_value [$];
longint calc_read_cycle [$];
longint calc_previous_cycle [$];

// Every CHANGE_TIME value other than the old one, with the cycle of its first read and of the read
// before it. CHANGE_TIME_HI is read at once after a new low word.
task automatic calc_watch(input longint until_cycle, input logic [31:0] old_low);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] last_low;
  longint      previous;
  last_low = old_low;
  previous = u_monitors.cycle;
  calc_value.delete();
  calc_read_cycle.delete();
  calc_previous_cycle.delete();
  while (u_monitors.cycle < until_cycle) begin
    apb_read(GateRegChangeTimeLo, low);
    if (low != last_low) begin
      calc_read_cycle.push_back(u_monitors.last_apb_cycle);
      calc_previous_cycle.push_back(previous);
      apb_read(GateRegChangeTimeHi, high);
      calc_value.push_back(longint'({high, low}));
      last_low = low;
    end
    previous = u_monitors.last_apb_cycle;
  end
endtask

// Margin of every published value. A step that arrives two cycles or more before the first cycle
// that reads the new value makes the block sample the time again, CalcResampleCycles or more after
// the step, and a later step keeps the value. A step between the last read of the old value and
// the first read of the new one may be either, so it is not judged. The block may sample the time
// some cycles before it publishes CHANGE_TIME (CalcSampleLagCycles). The value must be the first
// cycle start at least 18,592 ns after that sample instant, so less than a cycle time beyond the
// margin after its own read.
task automatic calc_check_margin(input longint step_cycle, input longint cycle_ns, input string what);
  longint earliest;
  longint latest;
  longint from_cycle;
  for (int i = 0; i < calc_value.size(); i++) begin
    if (step_cycle >= calc_previous_cycle[i] && step_cycle < calc_read_cycle[i]) continue;
    from_cycle = calc_previous_cycle[i] - CalcSampleLagCycles;
    if (step_cycle >= 0 && step_cycle < calc_previous_cycle[i] && from_cycle < step_cycle + CalcResampleCycles)
      from_cycle = step_cycle + CalcResampleCycles;
    earliest = tul_tb_gate_model_pkg::gm_time_at(from_cycle) + tul_tb_gate_model_pkg::LeadPs +
               tul_tb_gate_model_pkg::ChangeMarginNs * 1000;
    latest = tul_tb_gate_model_pkg::gm_time_at(calc_read_cycle[i]) + tul_tb_gate_model_pkg::LeadPs +
             tul_tb_gate_model_pkg::ChangeMarginNs * 1000;
    if (calc_value[i] * 1000 < earliest)
      tb_error($sformatf("%s: CHANGE_TIME %0d ns read at cycle %0d is %0d ns short of the margin after the step",
                         what, calc_value[i], calc_read_cycle[i], (earliest - calc_value[i] * 1000) / 1000));
    else if ((calc_value[i] - cycle_ns) * 1000 >= latest)
      tb_error($sformatf("%s: CHANGE_TIME %0d ns read at cycle %0d is a cycle later than the margin after the step needs",
                         what, calc_value[i], calc_read_cycle[i]));
  end
endtask

// One change with a step `step_offset` cycles after CONFIG_CHANGE (none if negative). Returns the
// cycle from CONFIG_CHANGE to the first new CHANGE_TIME.
task automatic calc_case(input bit to_short, input longint step_offset, input longint delta_ns,
                         output longint published);
  longint cycle_ns;
  longint base_ns;
  longint change_ns;
  longint write_cycle;
  longint step_cycle;
  longint old_base_ns;
  longint phase;
  logic [31:0] old_low;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] status;
  int unsigned tags [4];
  string  what;

  what = $sformatf("%s list, step %0d ns %0d cycles after CONFIG_CHANGE",
                   to_short ? "one-entry" : "two-entry", delta_ns, step_offset);
  cycle_ns = to_short ? CalcNewCycleNs : CalcOldCycleNs;
  old_base_ns = longint'(tul_tb_gate_model_pkg::list_base[tul_tb_gate_model_pkg::SlotOper] / 1000);

  // ADMIN LIST
  base_ns = gate_now_ns() - (10 + longint'($urandom_range(50))) * cycle_ns - longint'($urandom_range(999));
  if (to_short) begin
    gate_list(1, CalcNewCycleNs, 0, base_ns);
    gate_entry(0, 8'hFF, CalcNewCycleNs);
  end else begin
    gate_list(2, CalcOldCycleNs, 0, base_ns);
    gate_entry(0, 8'hFF, 1000);
    gate_entry(1, 8'hF0, CalcOldCycleNs - 1000);
  end
  apb_read(GateRegChangeTimeLo, old_low);

  // CONFIG_CHANGE AND STEP
  write_cycle = u_monitors.cycle + 40;
  step_cycle = step_offset >= 0 ? write_cycle + step_offset : -1;
  if (step_offset >= 0) ptp_step_in(step_cycle, delta_ns);
  gate_write_at(write_cycle, RegGateCtrl, 32'h3, 1'b0);
  gate_write_ps = tul_tb_gate_model_pkg::gm_time_at(write_cycle);
  calc_watch(write_cycle + CalcReadCycles, old_low);
  if (step_offset >= 0 && tul_tb_gate_model_pkg::gm_last_step() != step_cycle)
    tb_error($sformatf("%s: step seen at cycle %0d, meant for %0d", what,
                       tul_tb_gate_model_pkg::gm_last_step(), step_cycle));
  if (calc_value.size() == 0) begin
    tb_error($sformatf("%s: CHANGE_TIME unchanged %0d cycles after CONFIG_CHANGE", what, CalcReadCycles));
    published = CalcReadCycles;
    return;
  end
  published = calc_read_cycle[0] - write_cycle;
  if (calc_value.size() != 1)
    tb_error($sformatf("%s: CHANGE_TIME took %0d new values, the first read at cycle %0d", what,
                       calc_value.size(), calc_read_cycle[0]));
  change_ns = calc_value[calc_value.size() - 1];
  tb_info($sformatf("%s: CHANGE_TIME %0d ns first read %0d cycles after CONFIG_CHANGE, %0d values", what,
                    change_ns, published, calc_value.size()));
  calc_check_margin(step_cycle, cycle_ns, what);

  // CHANGE MADE AT ITS CHANGE TIME
  // For the one-entry list a class 0 frame held by the closed entry of the old list leaves at
  // the change time.
  phase = (change_ns - old_base_ns) % CalcOldCycleNs;
  if (phase < 0) phase += CalcOldCycleNs;
  if (change_ns * 1000 > gate_now_ps() + 3000000) begin
    gate_wait_until(change_ns * 1000 - 2000000);
    if (to_short && phase >= 3000)
      foreach (tags[i]) tags[i] = fabric_frame(i, 200, $urandom);
    gate_wait_until(change_ns * 1000 - 500000);
    apb_read(RegStatus, status);
    if (!status[0]) tb_error($sformatf("%s: CONFIG_PENDING clear 500 ns before the change time", what));
    gate_wait_until(change_ns * 1000 + 500000);
    apb_read(RegStatus, status);
    if (status[0]) tb_error($sformatf("%s: CONFIG_PENDING set 500 ns after the change time", what));
    if (to_short && phase >= 3000)
      gate_expect_opening(tags[3], change_ns * 1000, {what, ", class 3 at the change time"});
  end else begin
    // Only a step from the last read of the old value on can keep a change time this close, and
    // one that lands past it makes the swap at once
    if (step_cycle < calc_previous_cycle[0])
      tb_error($sformatf("%s: CHANGE_TIME %0d ns is less than 3 us ahead of the time of day %0d ns",
                         what, change_ns, gate_now_ns()));
    gate_wait_until(gate_now_ps() + 2000000);
    apb_read(RegStatus, status);
    if (status[0]) tb_error($sformatf("%s: CONFIG_PENDING set 2 us after a step past the change time", what));
  end

  // READ BACK AFTER THE COMPILE BOUND
  gate_wait_cycle(write_cycle + CalcCompileCycles);
  apb_read(GateRegChangeTimeLo, low);
  apb_read(GateRegChangeTimeHi, high);
  expect_equal({what, ": CHANGE_TIME after the compile bound"}, longint'({high, low}), change_ns);
  gate_wait_until(change_ns * 1000 + 2000000);
  expect_read(GateRegOperCycleTime, 32'(cycle_ns), {what, ": OPER_CYCLE_TIME"});
  gate_wait_unlocked(what);
endtask

task automatic test_gate_step_during_change_calc();
  longint published;
  longint calc_cycles;
  longint stride;
  int     points;
  bit     quick;

  quick = $test$plusargs("quick");
  points = quick ? 3 : CalcSweepPoints;
  tb_set_budget(quick ? 1200000 : 12000000);
  mac_ready_always();
  gate_start_clock();
  for (int c = 0; c < 4; c++) gate_set_mode(c, GateModeGated);

  // TWO-ENTRY LIST RUNNING, THEN THE CALCULATION WITHOUT A STEP
  calc_case(1'b0, -1, 0, published);
  calc_case(1'b1, -1, 0, published);
  calc_cycles = published;
  $display("MEASURED gate_step_during_change_calc: CHANGE_TIME first read %0d cycles after CONFIG_CHANGE",
           calc_cycles);
  calc_case(1'b0, -1, 0, published);

  // SWEEP
  // Steps from the cycle after CONFIG_CHANGE to a few cycles past the publication, each forward
  // and back, every change to the one-entry list
  stride = (calc_cycles + 8) / points;
  if (stride < 1) stride = 1;
  for (longint at = 1; at <= calc_cycles + 8; at += stride) begin
    for (int direction = 0; direction < 2; direction++) begin
      calc_case(1'b1, at, direction == 0 ? CalcStepNs : -CalcStepNs, published);
      calc_case(1'b0, -1, 0, published);
    end
  end

  for (int c = 0; c < 4; c++) gate_set_mode(c, GateModeStrict);
  gate_release_all();
  finish_test();
endtask
