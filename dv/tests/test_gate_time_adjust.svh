// Time of day changes below the step threshold around short and long windows of class 3
localparam longint AdjustCycleNs    = 20000;
localparam longint AdjustClosedNs   = 5000;
localparam longint AdjustAdvance    = 209715;  // 3.2 ns in 2^-16 ns, rounded down
localparam longint AdjustFracPerNs  = 65536;
localparam longint AdjustCancelCycles = 26;
localparam int     AdjustClass      = 3;
localparam int     AdjustPreemptClass = 1;
localparam int     AdjustRateCycles = 6;  // list cycles per rate offset
localparam int     AdjustRateLength = 200;
localparam int     AdjustRatePerWindow = 3;

// Outcomes at the window
localparam int AdjustPlanned    = 0;  // no cancel, leaves at the planned start
localparam int AdjustRetried    = 1;  // cancelled, retried in the same window
localparam int AdjustNextWindow = 2;  // cancelled, leaves at the next opening

longint adjust_base_ns;
longint adjust_short_ns;
longint adjust_long_ns;
int     adjust_cases;

// Change of exactly `frac` 2^-16 ns between the inputs of at_cycle - 1 and at_cycle
task automatic adjust_change_at(input longint at_cycle, input longint frac);
  gate_tick();
  ptp_change_at(longint'(at_cycle - (longint'(u_monitors.cycle) - longint'(tb_now()))), frac);
endtask

function automatic bit adjust_is_advance(input longint frac);
  return frac >= 209460 && frac <= 209971;
endfunction

// LIST
// Closed, a short window, closed, a long window, closed to the end of the cycle
task automatic adjust_install(input longint short_ns, input longint long_ns);
  longint change_ns;
  adjust_short_ns = short_ns;
  adjust_long_ns  = long_ns;
  adjust_base_ns  = gate_round_us(gate_now_ns() + 100000);
  gate_list(5, AdjustCycleNs, 0, adjust_base_ns);
  gate_entry(0, 8'hF7, AdjustClosedNs);
  gate_entry(1, 8'hFF, short_ns);
  gate_entry(2, 8'hF7, AdjustClosedNs);
  gate_entry(3, 8'hFF, long_ns);
  gate_entry(4, 8'hF7, AdjustCycleNs - 2 * AdjustClosedNs - short_ns - long_ns);
  gate_change(change_ns);
  gate_wait_until(change_ns * 1000 + 1000000);
  adjust_base_ns = change_ns;
endtask

// Start of the next list cycle that begins at least `margin` ps from now
function automatic longint adjust_next_cycle(input longint margin);
  longint base = adjust_base_ns * 1000;
  longint period = AdjustCycleNs * 1000;
  return base + ((gate_now_ps() + margin - base) / period + 1) * period;
endfunction

function automatic longint adjust_short_open(input longint cycle_start);
  return cycle_start + AdjustClosedNs * 1000;
endfunction

function automatic longint adjust_long_open(input longint cycle_start);
  return cycle_start + (2 * AdjustClosedNs + adjust_short_ns) * 1000;
endfunction

// No frame of any class starts in the cycles that a change cancels
task automatic adjust_expect_quiet(input longint change_cycle, input string what);
  int unsigned total = sent_total();
  longint port;
  for (int unsigned k = 0; k < 4096 && k < total; k++) begin
    port = sent_port_time(total - 1 - k);
    if (port > change_cycle && port <= change_cycle + AdjustCancelCycles)
      tb_error($sformatf("%s: a frame starts at cycle %0d, %0d cycles after the change", what, port,
                         port - change_cycle));
  end
endtask

// The change arrived where it was meant to, and the gate model classed it
task automatic adjust_expect_arrival(input longint change_cycle, input longint frac,
                                     input longint last_change, input string what);
  longint seen_ps = gate_time_ps_at(change_cycle) - gate_time_ps_at(change_cycle - 1);
  longint meant_ps = frac * 1000 / AdjustFracPerNs;
  if (seen_ps < meant_ps - 1 || seen_ps > meant_ps + 1)
    tb_error($sformatf("%s: time changed by %0d ps at cycle %0d, meant %0d ps", what, seen_ps,
                       change_cycle, meant_ps));
  if (adjust_is_advance(frac))
    expect_equal({what, " last change seen by the gate model"},
                 tul_tb_gate_model_pkg::gm_last_step(), last_change);
  else
    expect_equal({what, " adjustment cycle seen by the gate model"},
                 tul_tb_gate_model_pkg::gm_last_step(), change_cycle);
endtask

function automatic longint gate_time_ps_at(input longint at_cycle);
  return tul_tb_gate_model_pkg::gm_time_at(at_cycle);
endfunction

// First cycle from `from` on whose time of day reaches `instant`, read from the recorded time
function automatic longint adjust_cycle_of(input longint instant, input longint from);
  longint at_cycle = from;
  while (gate_time_ps_at(at_cycle) < instant) at_cycle++;
  return at_cycle;
endfunction

// WINDOW CASE
// A frame of `length` bytes waits on class 3, and a change of `frac` arrives `ahead` cycles before
// the first sample that sees the window open.
task automatic adjust_window(input string what, input bit long_window, input int length,
                             input longint frac, input int ahead, input int outcome);
  longint cycle_start;
  longint open_ps;
  longint first;
  longint change_cycle;
  longint planned;
  longint expected;
  longint port;
  longint last_change;
  int unsigned tag;

  cycle_start = adjust_next_cycle(3000000);
  open_ps = long_window ? adjust_long_open(cycle_start) : adjust_short_open(cycle_start);
  gate_wait_until(open_ps - 2000000);
  tag = fabric_frame(AdjustClass, length, $urandom);
  first = gate_cycle_of(open_ps - TxLeadCycles * ClockPs + 1);
  planned = first + TxLeadCycles;
  change_cycle = first - ahead;
  last_change = tul_tb_gate_model_pkg::gm_last_step();
  adjust_change_at(change_cycle, frac);
  gate_wait_cycle(change_cycle + 1);
  adjust_expect_arrival(change_cycle, frac, last_change, what);

  // the later window, or the end of this one
  gate_wait_until(adjust_long_open(cycle_start) + adjust_long_ns * 1000 + 500000);
  port = gate_port_of(tag);
  if (!adjust_is_advance(frac)) adjust_expect_quiet(change_cycle, what);
  adjust_cases++;

  if (outcome == AdjustNextWindow) begin
    $display("MEASURED gate_time_adjust: %s: change %0d/65536 ns at cycle %0d, planned start %0d, first word %0d cycles after the next opening",
             what, frac, change_cycle, planned, port - gate_cycle_of(adjust_long_open(cycle_start)));
    gate_expect_opening(tag, adjust_long_open(cycle_start), {what, ", next window"});
    return;
  end

  expected = planned;
  if (outcome == AdjustRetried)
    while (expected > change_cycle && expected <= change_cycle + AdjustCancelCycles)
      expected += CancelRestartCycles;
  $display("MEASURED gate_time_adjust: %s: change %0d/65536 ns at cycle %0d, planned start %0d, first word at %0d (expected %0d)",
           what, frac, change_cycle, planned, port, expected);
  if (port != expected)
    tb_error($sformatf("%s: first word at cycle %0d, expected %0d (planned start %0d, change at %0d)",
                       what, port, expected, planned, change_cycle));
endtask

// RATE OFFSET
// Class 3 is backlogged with three frames for every long window. The frames leave back to back
// from the opening, so a cancelled start would show as a gap of 16 cycles.
task automatic adjust_rate(input int ppm);
  longint cycle_start;
  longint open_ps;
  longint previous;
  longint port;
  longint worst;
  int     started;
  int unsigned tags [AdjustRatePerWindow];

  ptp_set_rate(ppm);
  worst = 0;
  started = 0;
  for (int n = 0; n < AdjustRateCycles; n++) begin
    cycle_start = adjust_next_cycle(3000000);
    open_ps = adjust_long_open(cycle_start);
    gate_wait_until(open_ps - 3000000);
    foreach (tags[i]) tags[i] = fabric_frame(AdjustClass, AdjustRateLength, $urandom);
    gate_wait_until(open_ps + adjust_long_ns * 1000 + 500000);
    previous = -1;
    port = gate_port_of(tags[0]);
    if (port >= 0) port -= adjust_cycle_of(open_ps, port - 20);
    else port = -1000;
    if (port > worst) worst = port;
    if (port < 0 || port > GateAccuracyCycles)
      tb_error($sformatf("rate offset %0d ppm: window %0d first word %0d cycles from the opening (allowed 0 to %0d)",
                         ppm, n, port, GateAccuracyCycles));
    foreach (tags[i]) begin
      port = gate_port_of(tags[i]);
      if (port < 0) begin
        tb_error($sformatf("rate offset %0d ppm: frame %0d of window %0d never left", ppm, i, n));
        continue;
      end
      started++;
      if (previous >= 0 && port != previous + frame_wire_cycles(AdjustRateLength, 3))
        tb_error($sformatf("rate offset %0d ppm: window %0d frame %0d starts %0d cycles after the one before, expected %0d",
                           ppm, n, i, port - previous, frame_wire_cycles(AdjustRateLength, 3)));
      previous = port;
    end
  end
  ptp_set_rate(0);
  $display("MEASURED gate_time_adjust: rate offset %0d ppm: %0d of %0d frames started in %0d windows, first word at most %0d cycles after the opening",
           ppm, started, AdjustRateCycles * AdjustRatePerWindow, AdjustRateCycles, worst);
endtask

// PREEMPTABLE FRAME ON THE WIRE
// A 1,500-byte frame of class 1 is cut by the adjustment, which the block sees from the cycle after
// it arrives. The last word is presented two cycles later, and the remainder's planned start
// 14 cycles after that word is cancelled and resumed 13 cycles later.
task automatic adjust_preempt(input longint frac);
  localparam int Length = 1500;
  int unsigned tag;
  int from;
  longint port;
  longint change_cycle;
  longint last_change;
  int head_bytes;
  int index;
  longint remainder;

  from = frag_total();
  tag = fabric_frame(AdjustPreemptClass, Length, $urandom);
  wait_on_wire(tag, 100000);
  port = u_monitors.frag_port_time;
  change_cycle = port + 100;
  last_change = tul_tb_gate_model_pkg::gm_last_step();
  adjust_change_at(change_cycle, frac);
  gate_wait_cycle(change_cycle + 1);
  adjust_expect_arrival(change_cycle, frac, last_change, "preemptable frame on the wire");
  gate_wait_cycle(change_cycle + 2000);

  head_bytes = 4 * int'(change_cycle + 3 - port + 1);
  expect_sizes("preemptable frame on the wire", tag, from,
               $sformatf("%0d %0d", head_bytes, Length - head_bytes));
  index = fragment_index(tag, 1, from);
  if (index >= 0) begin
    // The encoder log counts cycles from the testbench clock. The offset to the monitor's count
    // is read 1 ps after the edge, because at the edge itself the monitor may not have counted it
    // yet, which on Verilator put the remainder one cycle early.
    remainder = frag_port(index) + longint'(u_monitors.cycle) - longint'(tb_now());
    $display("MEASURED gate_time_adjust: preemptable frame, change %0d/65536 ns %0d cycles into the frame, fragments %s, remainder %0d cycles after the change",
             frac, change_cycle - port, fragment_sizes(tag, from), remainder - change_cycle);
    expect_equal("preemptable frame on the wire, remainder start", remainder,
                 change_cycle + 3 + 2 + TxLeadCycles + 13);
  end
endtask

task automatic test_gate_time_adjust();
  tb_set_budget(900000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(AdjustClass, GateModeGated);
  adjust_cases = 0;

  // 10 GB/S
  adjust_install(64, 640);
  adjust_window("C7 change of 3.2 + 7 ns, short window", 1'b0, 60, AdjustAdvance + 7 * AdjustFracPerNs,
                5, AdjustNextWindow);
  adjust_window("change of 1 ns, short window", 1'b0, 60, AdjustFracPerNs, 3, AdjustNextWindow);
  adjust_window("change of 1 ns, long window", 1'b1, 60, AdjustFracPerNs, 3, AdjustRetried);
  adjust_window("change of 3.2 + 7 ns, long window", 1'b1, 60, AdjustAdvance + 7 * AdjustFracPerNs,
                5, AdjustRetried);
  adjust_window("advance at the upper tolerance", 1'b1, 60, 209971, 5, AdjustPlanned);
  adjust_window("adjustment just above the tolerance", 1'b1, 60, 209972, 5, AdjustRetried);
  adjust_window("advance at the lower tolerance", 1'b1, 60, 209460, 5, AdjustPlanned);
  adjust_window("adjustment just below the tolerance", 1'b1, 60, 209459, 5, AdjustRetried);
  adjust_window("largest adjustment", 1'b1, 60, 734003, 5, AdjustRetried);
  adjust_window("no change", 1'b1, 60, AdjustAdvance, 5, AdjustPlanned);

  // Icarus stops here, so that its run stays near a minute
  if ($test$plusargs("quick")) begin
    $display("MEASURED gate_time_adjust: %0d window cases, rate offsets and 2.5 Gb/s not run", adjust_cases);
    gate_release_all();
    finish_test();
    return;
  end

  // RATE OFFSET
  adjust_rate(0);
  adjust_rate(100);
  adjust_rate(-100);

  // PREEMPTION
  set_mode_preemptable(AdjustPreemptClass, GateModeGated, 1'b1);
  preemption_on(0);
  adjust_preempt(734003);
  apb_write(RegCtrl, 32'd0);
  set_mode_preemptable(AdjustPreemptClass, GateModeStrict, 1'b0);

  // 2.5 GB/S
  mac_set_rate(1);
  adjust_install(256, 2560);
  adjust_window("2.5 Gb/s, C7 change of 3.2 + 7 ns, short window", 1'b0, 60,
                AdjustAdvance + 7 * AdjustFracPerNs, 5, AdjustNextWindow);
  adjust_window("2.5 Gb/s, change of 1 ns, long window", 1'b1, 60, AdjustFracPerNs, 3, AdjustRetried);
  adjust_window("2.5 Gb/s, advance at the upper tolerance", 1'b1, 60, 209971, 5, AdjustPlanned);
  adjust_window("2.5 Gb/s, adjustment just above the tolerance", 1'b1, 60, 209972, 5, AdjustRetried);

  $display("MEASURED gate_time_adjust: %0d window cases", adjust_cases);
  gate_release_all();
  mac_set_rate(3);
  finish_test();
endtask
