// Steps of whole and fractional seconds that arrive 1 to 60 cycles before the seconds field of the
// time of day rolls over. Neither cycle time divides a second (1 s is 5,620 ns into a 12,345 ns
// cycle and 4,000 ns into a 12,000 ns one), so a gate instant taken from a time one second off
// misses its window.
localparam longint RolloverCycleNs = 12345;
localparam longint RolloverOtherCycleNs = 12000;
localparam longint RolloverSetupNs = 30000;    // time set this far before the rollover
localparam longint RolloverChangeSetupNs = 100000;
localparam longint RolloverChangeAheadNs = 40000;  // change time after the landing
localparam int     RolloverCases = 8;
localparam longint NsPerSecond = 64'd1000000000;

// Class 2 open for the first 3 us of the cycle
task automatic rollover_program(input longint cycle_ns, input longint base_ns);
  gate_list(2, cycle_ns, 0, base_ns);
  gate_entry(0, 8'hFF, 3000);
  gate_entry(1, 8'hFB, cycle_ns - 3000);
endtask

// A class 2 frame written in a closed stretch at least 2.5 us long must meet the opening that ends it
task automatic rollover_expect_opening(input string what);
  longint from;
  longint close;
  longint opening;
  int unsigned tag;

  from = gate_now_ps();
  for (int tries = 0; tries < 8; tries++) begin
    close = tul_tb_gate_model_pkg::gm_close_after(2, tul_tb_gate_model_pkg::gm_open_after(2, from));
    opening = tul_tb_gate_model_pkg::gm_open_after(2, close);
    gate_wait_until(close + 300000);
    if (opening - close >= 2500000 && u_monitors.stored_count[2] == 0) break;
    from = opening;
  end
  tag = fabric_frame(2, 200, $urandom);
  gate_wait_until(opening + 1000000);
  gate_expect_opening(tag, opening, what);
endtask

task automatic test_gate_step_seconds_rollover();
  longint step_ns [RolloverCases] = '{-64'sd1000000000, 64'sd1000000000, -64'sd500000000,
                                      64'sd750000000, -64'sd2000000000, 64'sd1000000000,
                                      -64'sd1250000000, 64'sd2500000000};
  int     lead [RolloverCases] = '{1, 2, 7, 15, 26, 27, 40, 60};
  bit     with_change [RolloverCases] = '{0, 1, 0, 1, 0, 0, 0, 1};
  longint base_ns;
  longint second;
  longint setup_ns;
  longint rollover_cycle;
  longint step_cycle;
  longint change_ns;
  longint offset;
  longint other_cycle;
  longint cycle_ns;
  string  what;
  bit     quick;

  quick = $test$plusargs("quick");
  tb_set_budget(quick ? 300000 : 800000);
  mac_ready_always();
  gate_start_clock();
  gate_set_mode(2, GateModeGated);

  base_ns = gate_round_us(gate_now_ns() + 100000);
  cycle_ns = RolloverCycleNs;
  rollover_program(cycle_ns, base_ns);
  gate_change_at(base_ns, "running list");
  gate_wait_unlocked("running list");

  for (int n = 0; n < RolloverCases; n++) begin
    if (quick && n != 0 && n != 4 && n != 7) continue;
    what = $sformatf("step of %0d ns %0d cycles before a rollover", step_ns[n], lead[n]);

    // CLOCK SET CLOSE TO A ROLLOVER
    second = gate_now_ns() / NsPerSecond + 2;
    setup_ns = with_change[n] ? RolloverChangeSetupNs : RolloverSetupNs;
    ptp_set(second - 1, int'(NsPerSecond - setup_ns), 0);
    wait_cycles(3 * TxLeadCycles);
    rollover_cycle = gate_cycle_of(second * NsPerSecond * 1000);
    step_cycle = rollover_cycle - lead[n];

    // a change that takes over 40 us after the landing, read back before the step
    if (with_change[n]) begin
      other_cycle = cycle_ns == RolloverCycleNs ? RolloverOtherCycleNs : RolloverCycleNs;
      change_ns = second * NsPerSecond + step_ns[n] + RolloverChangeAheadNs;
      rollover_program(other_cycle, change_ns);
      gate_change_at(change_ns, what);
      cycle_ns = other_cycle;
    end

    // STEP
    gate_wait_cycle(step_cycle - 1000);
    void'(fabric_frame(2, 1000, $urandom));
    void'(fabric_frame(2, 1000, $urandom));
    gate_wait_cycle(step_cycle - 20);
    offset = longint'(u_monitors.cycle) - longint'(tb_now());
    ptp_step_at(longint'(step_cycle - offset), step_ns[n]);
    gate_wait_cycle(step_cycle + 2);
    if (tul_tb_gate_model_pkg::gm_last_step() != step_cycle)
      tb_error($sformatf("%s: step seen at cycle %0d, meant for %0d", what,
                         tul_tb_gate_model_pkg::gm_last_step(), step_cycle));
    expect_equal({what, ": time of day after the step (ns)"}, gate_now_ns(),
                 (second * NsPerSecond * 1000 + step_ns[n] * 1000 + (2 - lead[n]) * ClockPs) / 1000);

    // AFTER THE RESYNC
    gate_wait_cycle(step_cycle + GateStepResyncCycles + 4);
    if (with_change[n]) begin
      expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'd3, 2'b00, 2'b01} | (32'(mac_verified_i) << 2),
                  {what, ": STATUS with the change still 38 us ahead"});
      rollover_expect_opening({what, ", before the change"});
      gate_wait_until((change_ns + 1000) * 1000);
      expect_read(RegStatus, {24'h0, 1'b1, 1'b0, 2'd3, 2'b00, 2'b00} | (32'(mac_verified_i) << 2),
                  {what, ": STATUS 1 us after the change time"});
      expect_read(GateRegOperCycleTime, 32'(cycle_ns), {what, ": OPER_CYCLE_TIME"});
    end
    rollover_expect_opening(what);
    rollover_expect_opening({what, ", next cycle"});
  end

  gate_release_all();
  finish_test();
endtask
