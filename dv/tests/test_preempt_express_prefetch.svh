// Express frames while the preemptable read channel prefetches. At 10 Gb/s with preemption active,
// 64-byte preemptable class 1 frames (68 bytes on the wire) are kept back to back while the fabric
// writes a word every cycle, the words that class 1 does not need going to preemptable class 0,
// which waits below it. Express class 6 is strict in the first part and gated behind a hold in the
// second.
localparam int     PrefetchBytes      = 64;
localparam int     PrefetchSinkBytes  = 256;
localparam int     PrefetchDepth      = 6;     // class 1 frames kept stored
localparam longint PrefetchCycleNs    = 20000;
localparam longint PrefetchWindowNs   = 2000;  // express window under the hold
localparam longint PrefetchFeedNs     = 3000;  // fabric load before each opening

bit prefetch_feed;

// Class 1 backlogged, every other fabric word to class 0
task automatic prefetch_tick();
  if (prefetch_feed && fabric_pending() < 32) begin
    if (queue_count[PreemptClass] < PrefetchDepth) void'(fabric_frame(PreemptClass, PrefetchBytes, $urandom));
    else void'(fabric_frame(0, PrefetchSinkBytes, $urandom));
  end
  wait_cycles(1);
endtask

task automatic prefetch_wait(input int cycles);
  for (int k = 0; k < cycles; k++) prefetch_tick();
endtask

task automatic prefetch_wait_until(input longint instant);
  while (gate_now_ps() < instant) prefetch_tick();
endtask

task automatic test_preempt_express_prefetch();
  int     frames;
  int     openings;
  int     from;
  int     index;
  int     bound;
  int     behind;
  longint delay;
  longint waited;
  longint worst;
  longint base_ns;
  longint change_ns;
  longint hold_ns;
  longint opening;
  int unsigned tag;
  int unsigned first_tag;

  if (!$value$plusargs("frames=%d", frames)) frames = 40;
  if (!$value$plusargs("openings=%d", openings)) openings = 8;
  tb_set_budget(300000 + frames * 400 + openings * PrefetchCycleNs * 1000 / ClockPs);
  mac_ready_always();
  gate_start_clock();
  mac_set_rate(3);
  set_mode_preemptable(0, ModeStrict, 1'b1);
  set_mode_preemptable(PreemptClass, ModeStrict, 1'b1);
  set_mode_preemptable(ExpressClass, ModeStrict, 1'b0);
  preemption_on(0);
  bound = blocking_bound(3, 0);
  behind = frame_wire_cycles(PrefetchBytes, 3) - 1;
  idle_release_delay(delay);

  // EXPRESS FRAMES BEHIND SHORT PREEMPTABLE FRAMES
  // The preemptable frames cannot be cut, so by the bound's own argument an express frame waits at
  // most the wire time of one of them less a cycle.
  prefetch_feed = 1'b1;
  prefetch_wait(400);
  worst = 0;
  for (int k = 0; k < frames; k++) begin
    prefetch_wait(60 + $urandom_range(120));
    from = frag_total();
    tag = fabric_frame(ExpressClass, 60, $urandom);
    for (int c = 0; c < 5000 && fragment_index(tag, 0, from) < 0; c++) prefetch_tick();
    index = fragment_index(tag, 0, from);
    if (index < 0) begin
      tb_error($sformatf("express frame %0d never left", k));
      continue;
    end
    waited = frag_port(index) - (longint'(fr_tlast_cycle[tag_frame[tag % MaxFrames] - 1]) + delay);
    if (waited > worst) worst = waited;
    if (waited > behind)
      tb_error($sformatf("express frame %0d waited %0d cycles behind %0d-byte preemptable frames (at most %0d, bound %0d)",
                         k, waited, PrefetchBytes, behind, bound));
  end
  prefetch_feed = 1'b0;
  wait_drain(400000);
  $display("MEASURED express_prefetch: worst wait %0d cycles over %0d express frames behind %0d-byte preemptable frames with the fabric at line rate (at most %0d, bound %0d, idle release %0d cycles)",
           worst, frames, PrefetchBytes, behind, bound, delay);

  // GATED EXPRESS WINDOW
  // The hold starts HOLD_ADVANCE before the window, so the wire is free at the opening and the
  // express frame must meet it while class 1 is held with its next frame prefetched.
  hold_ns = (longint'(bound) * 32 + 9) / 10;
  expect_read(RegHoldAdvance, 32'(hold_ns), "HOLD_ADVANCE");
  set_mode_preemptable(ExpressClass, ModeGated, 1'b0);
  base_ns = gate_round_us(gate_now_ns() + 100000);
  gate_list(3, PrefetchCycleNs, 0, base_ns);
  gate_entry(0, 8'hBF, PrefetchCycleNs - hold_ns - PrefetchWindowNs, OpRelease);
  gate_entry(1, 8'hBF, hold_ns, OpHold);
  gate_entry(2, 8'h40, PrefetchWindowNs, OpHold);
  gate_change(change_ns);
  expect_equal("change time of the express window list", change_ns, base_ns);
  gate_worst_offset = 0;
  gate_openings_measured = 0;
  for (int k = 0; k < openings; k++) begin
    opening = (change_ns + longint'(k + 1) * PrefetchCycleNs - PrefetchWindowNs) * 1000;
    gate_wait_until(opening - (PrefetchFeedNs + 1000) * 1000);
    first_tag = fabric_frame(ExpressClass, 60 + $urandom_range(240), $urandom);
    void'(fabric_frame(ExpressClass, 60 + $urandom_range(240), $urandom));
    prefetch_wait_until(opening - PrefetchFeedNs * 1000);
    prefetch_feed = 1'b1;
    prefetch_wait_until(opening + 1000000);
    prefetch_feed = 1'b0;
    gate_expect_opening(first_tag, opening, $sformatf("express opening %0d", k));
  end
  $display("MEASURED express_prefetch: worst first word %0d cycles after the opening over %0d express openings with the fabric at line rate (requirement %0d)",
           gate_worst_offset, gate_openings_measured, GateAccuracyCycles);
  if (gate_openings_measured != openings)
    tb_error($sformatf("express_prefetch: %0d openings measured, %0d planned", gate_openings_measured, openings));

  gate_release_all();
  finish_test();
endtask
