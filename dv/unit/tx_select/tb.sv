module tb;

  import tul_pkg::*;

  // SETTINGS
  localparam int Classes = NumClasses;
  localparam int BoundaryTrials = 2000;
  localparam int FractionTrials = 4000;
  localparam int RaceCycles = 40_000;
  localparam int SettleCycles = 6;
  localparam int BusyCycles = 12;

  // DUT CONNECTIONS
  logic clk;
  logic rst_n;
  head_info_t head[Classes];
  gate_info_t gate_info[Classes];
  logic [Classes-1:0] shaper_eligible;
  class_cfg_t class_cfg[Classes];
  link_rate_e link_rate;
  logic hold;
  logic preempt_active;
  logic [Classes-1:0] class_busy;
  logic remainder_valid;
  class_t remainder_class;
  cand_t express_cand;
  cand_t preempt_cand;
  logic [Classes-1:0] head_drop;
  drop_event_t head_drop_event;

  tul_tx_select #(
      .Classes(Classes)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .head_i           (head),
      .gate_info_i      (gate_info),
      .shaper_eligible_i(shaper_eligible),
      .class_cfg_i      (class_cfg),
      .link_rate_i      (link_rate),
      .hold_i           (hold),
      .preempt_active_i (preempt_active),
      .class_busy_i     (class_busy),
      .remainder_valid_i(remainder_valid),
      .remainder_class_i(remainder_class),
      .express_cand_o   (express_cand),
      .preempt_cand_o   (preempt_cand),
      .head_drop_o      (head_drop),
      .head_drop_event_o(head_drop_event)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // STIMULUS STATE
  bit head_valid[Classes];
  int head_length[Classes];
  int longest[Classes];
  int released[Classes];
  logic [Classes-1:0] preemptable;
  int time_left[Classes];
  bit gate_open[Classes];
  int frac_tenths[Classes];  // tenths of a ns past the whole ns of the instant, rounded up

  function automatic class_cfg_t config_of(logic preemptable_class);
    class_cfg_t cfg;
    cfg = '0;
    cfg.preemptable = preemptable_class;
    return cfg;
  endfunction

  for (genvar c = 0; c < Classes; c++) begin : g_drive
    assign head[c] = {head_valid[c], len_t'(head_length[c])};
    assign gate_info[c] = {
      gate_open[c],
      time_left_t'(time_left[c]),
      time_left_t'(longest[c]),
      time_left_t'(released[c]),
      frac_tenths_t'(frac_tenths[c]),
      tenths_left_t'(time_left[c] * 10 - frac_tenths[c])
    };
    assign class_cfg[c] = config_of(preemptable[c]);
  end

  // RUN STATE
  int seed;
  int cycle;
  int errors;
  int drops_seen;
  int drops_expected;
  int boundary_fit;
  int boundary_miss;
  int held_only_drops;  // frames that fit the longest window but not the released one
  int released_trials;
  int race_drops;
  int race_cands;
  int fraction_fit;
  int fraction_miss;
  int paced_waits;  // samples with a frame to drop right after a drop
  int paced_switches;  // drops that went to a class other than the highest one waiting before
  bit model_dropped;  // the reference dropped a frame at the last sample
  logic [Classes-1:0] drop_last;
  bit cand_last[Classes];
  bit cand_now[Classes];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // REFERENCE
  // Wire time of preamble, data and FCS in picoseconds, against the window in picoseconds
  function automatic longint wire_ps(int length, link_rate_e rate);
    longint ps_per_byte;
    case (rate)
      Rate1G:  ps_per_byte = 8000;
      Rate2G5: ps_per_byte = 3200;
      Rate5G:  ps_per_byte = 1600;
      default: ps_per_byte = 800;
    endcase
    return longint'(PreambleBytes + length + FcsBytes) * ps_per_byte;
  endfunction

  // A head frame is kept when it fits the window less the drop margin of 3.3 ns
  localparam longint DropMarginPs = 3300;

  function automatic bit fits_window(int length, int window_ns, link_rate_e rate);
    return wire_ps(length, rate) <= longint'(window_ns) * 1000 - DropMarginPs;
  endfunction

  // Longest window, in ns, that a frame of this length at this rate just fails to fit
  function automatic int miss_window(int length, link_rate_e rate);
    return int'((wire_ps(length, rate) + DropMarginPs + 999) / 1000) - 1;
  endfunction

  // DROP SPACING
  // A drop at sample t blocks every class at t + 1, so two pulses never come in consecutive cycles.
  always @(negedge clk) begin
    if (rst_n && head_drop != '0 && drop_last != '0) begin
      fail($sformatf("drops in consecutive cycles (%b then %b)", drop_last, head_drop));
    end
    drop_last = rst_n ? head_drop : '0;
  end

  // BOUNDARY TRIALS
  // Every class gets a frame and a window at or just below its wire time, with no candidate in the
  // pipeline. Each class that misses must be dropped exactly once and the others never. Busy flags
  // change at random for the first cycles of a trial, and the reference picks at each sample the
  // highest class that misses, still shows its frame and is not busy, unless it dropped a frame at
  // the sample before. A preemptable class while preemption is active is judged on its released
  // window, which is then placed at the boundary with a longer open window beside it.
  task automatic boundary_trial();
    bit expect_drop[Classes];
    bit dropped[Classes];
    bit model_pending[Classes];
    logic [Classes-1:0] model_drop;
    int waiting_class;
    int held_class;
    int pending;
    link_rate = link_rate_e'($urandom_range(0, 3));
    preempt_active = $urandom_range(0, 1);
    if (preempt_active) released_trials++;
    pending = 0;
    for (int c = 0; c < Classes; c++) begin
      int length;
      int window;
      bit by_released;
      length = $urandom_range(60, 2044);
      window = miss_window(length, link_rate) + $urandom_range(0, 1);
      preemptable[c] = $urandom_range(0, 1);
      by_released = preempt_active && preemptable[c];
      head_valid[c] = ($urandom_range(0, 7) != 0);
      head_length[c] = length;
      if (by_released) begin
        released[c] = window;
        longest[c] = window + ($urandom_range(0, 1) ? $urandom_range(1, 20_000) : 0);
      end else begin
        longest[c] = window;
        released[c] = $urandom_range(0, window);
      end
      time_left[c] = $urandom_range(0, 1) ? window : 0;
      gate_open[c] = $urandom_range(0, 1);
      class_busy[c] = ($urandom_range(0, 5) == 0);
      expect_drop[c] = head_valid[c] && !fits_window(length, window, link_rate);
      dropped[c] = 1'b0;
      model_pending[c] = expect_drop[c];
      if (expect_drop[c]) pending++;
      if (expect_drop[c] && fits_window(length, longest[c], link_rate)) held_only_drops++;
      if (head_valid[c]) begin
        if (fits_window(length, window, link_rate)) boundary_fit++;
        else boundary_miss++;
      end
    end
    drops_expected += pending;
    held_class = -1;
    for (int t = 0; t < BusyCycles + Classes * 2 + SettleCycles; t++) begin
      // Reference for the coming sample
      model_drop = '0;
      waiting_class = -1;
      for (int c = 0; c < Classes; c++) begin
        if (model_pending[c] && head_valid[c] && !class_busy[c]) waiting_class = c;
      end
      if (waiting_class >= 0 && model_dropped) begin
        paced_waits++;
        held_class = waiting_class;
      end else if (waiting_class >= 0) begin
        model_drop[waiting_class] = 1'b1;
        model_pending[waiting_class] = 1'b0;
        if (held_class >= 0 && held_class != waiting_class) paced_switches++;
        held_class = -1;
      end else begin
        held_class = -1;
      end
      model_dropped = model_drop != '0;

      @(negedge clk);
      cycle++;
      if (express_cand.valid || preempt_cand.valid) fail("candidate with no eligible class");
      if (head_drop_event.valid != (head_drop != '0)) fail("drop event and drop pulse disagree");
      if ($countones(head_drop) > 1) fail($sformatf("two drops at once (%b)", head_drop));
      if (head_drop != model_drop) begin
        fail($sformatf("drop pulse %b, reference %b (busy %b)", head_drop, model_drop, class_busy));
      end
      for (int c = 0; c < Classes; c++) begin
        if (!head_drop[c]) continue;
        drops_seen++;
        if (head_drop_event.tclass != class_t'(c) || head_drop_event.reason != DropNoWindow) begin
          fail($sformatf("drop of class %0d reports class %0d reason %0d", c,
                         head_drop_event.tclass, head_drop_event.reason));
        end
        if (!expect_drop[c]) begin
          fail($sformatf("class %0d dropped: length %0d window %0d ns released %0d ns rate %0d busy %b preemptable %b active %b",
                         c, head_length[c], longest[c], released[c], link_rate, class_busy[c],
                         preemptable[c], preempt_active));
        end else if (dropped[c]) begin
          fail($sformatf("class %0d dropped twice", c));
        end
        dropped[c] = 1'b1;
      end

      // The buffer manager hides a dropped head from the next cycle on
      for (int c = 0; c < Classes; c++) begin
        if (head_drop[c]) head_valid[c] = 1'b0;
        class_busy[c] = (t < BusyCycles) && ($urandom_range(0, 3) == 0);
      end
    end
    for (int c = 0; c < Classes; c++) begin
      if (expect_drop[c] && !dropped[c]) begin
        fail($sformatf("class %0d not dropped: length %0d window %0d ns released %0d ns rate %0d preemptable %b active %b",
                       c, head_length[c], longest[c], released[c], link_rate, preemptable[c],
                       preempt_active));
      end
    end
  endtask

  // FRACTION TRIALS
  // One class at a time gets a frame whose wire time lies within a ns of the exact time left,
  // which is time_left ns less the fraction of the instant. It must become a candidate exactly
  // when its wire time is no longer than that.
  task automatic fraction_trial();
    int cls;
    int length;
    int fraction;
    int left_ns;
    bit expect_fit;
    bit seen;
    longint left_ps;
    cls = $urandom_range(0, Classes - 1);
    link_rate = link_rate_e'($urandom_range(0, 3));
    length = $urandom_range(60, 1500);
    fraction = $urandom_range(0, 10);
    left_ns = int'((wire_ps(length, link_rate) + longint'(fraction) * 100 + 999) / 1000)
        - $urandom_range(0, 1);
    left_ps = longint'(left_ns) * 1000 - longint'(fraction) * 100;
    expect_fit = wire_ps(length, link_rate) <= left_ps;
    head_valid[cls] = 1'b1;
    head_length[cls] = length;
    longest[cls] = 100_000;
    released[cls] = 100_000;
    time_left[cls] = left_ns;
    frac_tenths[cls] = fraction;
    gate_open[cls] = 1'b1;
    class_busy[cls] = 1'b0;
    shaper_eligible[cls] = 1'b1;
    seen = 1'b0;
    for (int t = 0; t < SettleCycles; t++) begin
      @(negedge clk);
      cycle++;
      if (express_cand.valid && express_cand.tclass == class_t'(cls)) seen = 1'b1;
      if (preempt_cand.valid || head_drop != '0) begin
        fail($sformatf("class %0d: preemptable candidate %b or drop %b in a fit trial", cls,
                       preempt_cand.valid, head_drop));
      end
    end
    if (seen != expect_fit) begin
      fail($sformatf("class %0d length %0d rate %0d time left %0d ns less %0d tenths: fit %b seen %b",
                     cls, length, link_rate, left_ns, fraction, expect_fit, seen));
    end
    if (expect_fit) fraction_fit++;
    else fraction_miss++;
    head_valid[cls] = 1'b0;
    gate_open[cls] = 1'b0;
    time_left[cls] = 0;
    frac_tenths[cls] = 0;
    longest[cls] = 0;
    shaper_eligible[cls] = 1'b0;
    repeat (SettleCycles) begin
      @(negedge clk);
      cycle++;
    end
  endtask

  // RACE WITH SELECTION
  // Eligible frames near their window while the rate changes every few cycles. A drop must never
  // hit a class that was a candidate in the same or the previous cycle, because the transmit path
  // may be reserving it.
  task automatic race_run();
    for (int c = 0; c < Classes; c++) begin
      cand_last[c] = 1'b0;
      head_valid[c] = 1'b1;
      head_length[c] = $urandom_range(60, 1500);
      longest[c] = miss_window(head_length[c], Rate5G) + 1;
      released[c] = longest[c];
      time_left[c] = longest[c];
      gate_open[c] = 1'b1;
      class_busy[c] = 1'b0;
    end
    shaper_eligible = '1;
    for (int t = 0; t < RaceCycles; t++) begin
      @(negedge clk);
      cycle++;
      for (int c = 0; c < Classes; c++) begin
        cand_now[c] = (express_cand.valid && express_cand.tclass == class_t'(c)) ||
            (preempt_cand.valid && preempt_cand.tclass == class_t'(c));
        if (cand_now[c]) race_cands++;
        if (head_drop[c]) begin
          race_drops++;
          if (cand_now[c] || cand_last[c]) begin
            fail($sformatf("class %0d dropped while it is a candidate", c));
          end
          head_valid[c] = 1'b0;
        end
        cand_last[c] = cand_now[c];
      end
      if ($urandom_range(0, 3) == 0) link_rate = link_rate_e'($urandom_range(0, 3));
      for (int c = 0; c < Classes; c++) begin
        if (!head_valid[c] && $urandom_range(0, 7) == 0) begin
          head_valid[c] = 1'b1;
          head_length[c] = $urandom_range(60, 1500);
          longest[c] = miss_window(head_length[c], Rate5G) + 1;
          released[c] = longest[c];
          time_left[c] = longest[c];
        end
        class_busy[c] = cand_now[c] || ($urandom_range(0, 15) == 0);
      end
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tx_select head drop, seed %0d", seed);
    errors = 0;
    cycle = 0;
    drops_seen = 0;
    drops_expected = 0;
    boundary_fit = 0;
    boundary_miss = 0;
    held_only_drops = 0;
    released_trials = 0;
    race_drops = 0;
    race_cands = 0;
    fraction_fit = 0;
    fraction_miss = 0;
    paced_waits = 0;
    paced_switches = 0;
    model_dropped = 1'b0;
    drop_last = '0;
    shaper_eligible = '0;
    link_rate = Rate10G;
    hold = 1'b0;
    preempt_active = 1'b0;
    class_busy = '0;
    remainder_valid = 1'b0;
    remainder_class = '0;
    for (int c = 0; c < Classes; c++) begin
      head_valid[c] = 1'b0;
      head_length[c] = 60;
      longest[c] = 0;
      released[c] = 0;
      preemptable[c] = 1'b0;
      time_left[c] = 0;
      gate_open[c] = 1'b0;
      frac_tenths[c] = 0;
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int trial = 0; trial < BoundaryTrials; trial++) boundary_trial();
    preempt_active = 1'b0;
    for (int c = 0; c < Classes; c++) begin
      head_valid[c]  = 1'b0;
      class_busy[c]  = 1'b0;
      gate_open[c]   = 1'b0;
      preemptable[c] = 1'b0;
      released[c]    = 0;
    end
    repeat (SettleCycles) @(negedge clk);
    cycle += SettleCycles;
    for (int trial = 0; trial < FractionTrials; trial++) fraction_trial();
    race_run();

    $display("boundary: %0d frames that just fit, %0d that just miss, %0d drops of %0d expected",
             boundary_fit, boundary_miss, drops_seen, drops_expected);
    $display("boundary: %0d trials with preemption active, %0d drops of frames that fit only a held window",
             released_trials, held_only_drops);
    $display("pacing: %0d samples held off after a drop, %0d drops to a class that was not waiting first",
             paced_waits, paced_switches);
    $display("fraction: %0d frames that just fit, %0d that just miss", fraction_fit, fraction_miss);
    $display("race: %0d candidate cycles, %0d drops", race_cands, race_drops);
    if (drops_seen != drops_expected) fail("drop count differs from the reference");
    if (boundary_fit == 0 || boundary_miss == 0 || held_only_drops == 0 || paced_waits == 0 ||
        paced_switches == 0 || race_drops == 0 || race_cands == 0 ||
        fraction_fit == 0 || fraction_miss == 0) begin
      fail("a required scenario was never exercised");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
