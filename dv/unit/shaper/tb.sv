// Unit testbench of the shaper bank, checked cycle by cycle against a credit model.
`timescale 1ps / 1ps

module tb;

  import tul_pkg::*;

  localparam int unsigned Classes = NumClasses;
  localparam int unsigned Watchdog = 400_000;
  localparam longint BitUnits = longint'(1) << CreditFracBits;
  localparam longint CreditMax = (longint'(1) << (CreditWidth - 1)) - 1;
  localparam longint CreditMin = -(longint'(1) << (CreditWidth - 1));
  localparam longint LeadFactor = TxLeadCycles + 1;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  int unsigned seed = 1;

  always #1600 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  global_cfg_t               global_cfg = '0;
  class_cfg_t                class_cfg           [Classes];
  link_rate_e                link_rate = Rate10G;
  logic        [Classes-1:0] gate_now = '1;
  gate_info_t                gate_info           [Classes];
  head_info_t                head                [Classes];
  frag_start_t               frag_start = '0;
  frag_start_t               frag_cut = '0;
  logic                      remainder_valid = 1'b0;
  class_t                    remainder_class = '0;
  credit_t                   credit              [Classes];
  logic        [Classes-1:0] eligible;
  logic        [Classes-1:0] cqf_overrun;

  tul_shaper_bank #(
      .Classes(Classes)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .global_cfg_i(global_cfg),
      .class_cfg_i (class_cfg),
      .link_rate_i (link_rate),
      .gate_now_i  (gate_now),
      .gate_info_i (gate_info),
      .head_i      (head),
      .frag_start_i(frag_start),
      .frag_cut_i  (frag_cut),
      .remainder_valid_i(remainder_valid),
      .remainder_class_i(remainder_class),
      .credit_o    (credit),
      .eligible_o  (eligible),
      .cqf_overrun_o(cqf_overrun)
  );

  function automatic int unsigned pick(int unsigned range);
    return $urandom % range;
  endfunction

  task automatic fail(input string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
  endtask

  function automatic bit is_cbs(class_mode_e mode);
    return mode == ModeCbs || mode == ModeGatedCbs;
  endfunction

  // Class configuration from an idle slope, worked out here from the port bits per cycle
  function automatic class_cfg_t make_cfg(class_mode_e mode, longint unsigned slope);
    class_cfg_t cfg;
    cfg = '0;
    cfg.mode = mode;
    cfg.idle_slope = IdleSlopeWidth'(slope);
    cfg.incr_1g = incr_t'((slope * 32 + 5) / 10);
    cfg.cells_max = cell_count_t'(NumCells);
    return cfg;
  endfunction

  function automatic longint incr_of(class_cfg_t cfg, link_rate_e rate);
    case (rate)
      Rate10G: return longint'(cfg.idle_slope) * 32;
      Rate5G:  return longint'(cfg.idle_slope) * 16;
      Rate2G5: return longint'(cfg.idle_slope) * 8;
      default: return longint'(cfg.incr_1g);
    endcase
  endfunction

  // Bits charged by the end of cycle k of a fragment, in credit units: the port bits per cycle
  // times k, rounded up, never more than the fragment's own bits
  function automatic longint charged(link_rate_e rate, longint k, longint total);
    longint value;
    case (rate)
      Rate10G: value = k * 32 * BitUnits;
      Rate5G:  value = k * 16 * BitUnits;
      Rate2G5: value = k * 8 * BitUnits;
      default: value = (k * 16 * BitUnits + 4) / 5;
    endcase
    return (value < total) ? value : total;
  endfunction

  function automatic int unsigned wire_cycles(link_rate_e rate, int unsigned wire_bytes);
    int unsigned tenths;
    tenths = 10 * wire_bytes;
    case (rate)
      Rate10G: return (tenths + 39) / 40;
      Rate5G:  return (tenths + 19) / 20;
      Rate2G5: return (tenths + 9) / 10;
      default: return (tenths + 3) / 4;
    endcase
  endfunction

  // A continuation fragment is charged for its data only
  function automatic longint charged_bits(frag_start_t frag);
    longint bytes;
    bytes = longint'(frag.wire_bytes) - (frag.first ? 0 : OverheadBytes);
    return bytes * 8 * BitUnits;
  endfunction

  // IDLE_SLOPE WRITES
  // The 1 Gb/s increment of a written slope reaches the class configuration SlopeStages cycles
  // after the slope itself, as from the register file.
  bit          incr_pending[Classes];
  incr_t       incr_next   [Classes];
  int unsigned slope_cycle [Classes];  // cycle from which the written slope is seen

  task automatic write_slope(int unsigned c, class_mode_e mode, longint unsigned slope);
    class_cfg_t cfg;
    class_cfg_t old;
    old = class_cfg[c];
    cfg = make_cfg(mode, slope);
    incr_next[c] = cfg.incr_1g;
    cfg.incr_1g = old.incr_1g;
    class_cfg[c] = cfg;
    incr_pending[c] = 1'b1;
    slope_cycle[c] = cycle;
  endtask

  always @(negedge clk) begin
    #2;
    for (int c = 0; c < Classes; c++) begin
      if (incr_pending[c] && cycle == slope_cycle[c] + SlopeStages) begin
        class_cfg_t cfg;
        cfg = class_cfg[c];
        cfg.incr_1g = incr_next[c];
        class_cfg[c] = cfg;
        incr_pending[c] = 1'b0;
      end
    end
  end

  // MODEL
  longint     model_credit  [Classes];
  bit         model_eligible[Classes];
  longint     model_lead    [Classes];
  class_cfg_t model_cfg     [Classes];
  longint     model_incr    [Classes];
  bit         model_on      [Classes];
  longint     model_k       [Classes];
  longint     model_total   [Classes];
  link_rate_e model_rate    [Classes];
  longint     total_charged [Classes];
  bit         model_overrun [Classes];
  bit         gate_before   [Classes];
  int unsigned overruns = 0;
  int unsigned cuts = 0;
  link_rate_e  rate_before = Rate10G;
  int unsigned last_rate_change = 0;
  int unsigned incr_follows = 0;
  int unsigned window_exits = 0;

  task automatic model_reset();
    for (int c = 0; c < Classes; c++) begin
      model_credit[c] = 0;
      model_eligible[c] = 1'b1;
      model_lead[c] = 0;
      model_cfg[c] = '0;
      model_incr[c] = 0;
      model_on[c] = 1'b0;
      model_k[c] = 0;
      model_total[c] = 0;
      model_rate[c] = Rate10G;
      total_charged[c] = 0;
      model_overrun[c] = 1'b0;
      gate_before[c] = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      rate_before = Rate10G;
    end else begin
      bit rate_changed;
      rate_changed = link_rate != rate_before;
      rate_before  = link_rate;
      if (rate_changed) last_rate_change = cycle;
      for (int c = 0; c < Classes; c++) begin
        bit         start;
        bit         sending;
        bit         cbs;
        bit         cbs_next;
        bit         gaining;
        bit         queued;
        bit         slope_arrives;
        longint     debit;
        longint     owed;
        longint     now_incr;
        longint     sum;
        longint     projected;
        head_info_t hd;
        class_cfg_t cf;
        class_cfg_t held;

        hd = head[c];
        cf = class_cfg[c];

        // A frame of a CQF pair class still queued as its gate closes
        model_overrun[c] = global_cfg.cqf_enable && gate_before[c] && !gate_now[c] && hd.valid &&
            (int'(global_cfg.cqf_odd) == c || int'(global_cfg.cqf_even) == c);
        gate_before[c] = gate_now[c];

        held = model_cfg[c];
        start = frag_start.valid && frag_start.tclass == class_t'(c);
        sending = model_on[c] || start;
        debit = 0;
        owed = 0;
        if (model_on[c]) begin
          debit = charged(model_rate[c], model_k[c], model_total[c]) -
              charged(model_rate[c], model_k[c] - 1, model_total[c]);
          owed = model_total[c] - charged(model_rate[c], model_k[c] - 1, model_total[c]);
        end
        total_charged[c] += debit;

        cbs = is_cbs(held.mode);
        cbs_next = (!model_on[c] || start) ? is_cbs(cf.mode) : cbs;
        // A change of the link rate takes the slope written before it, so a change to 1 Gb/s
        // while its increment is worked out takes that increment as it arrives.
        slope_arrives = !rate_changed && link_rate == Rate1G && slope_cycle[c] != 0 &&
            cycle == slope_cycle[c] + SlopeStages && last_rate_change >= slope_cycle[c] &&
            last_rate_change < slope_cycle[c] + SlopeStages;
        if (slope_arrives) incr_follows++;
        now_incr = (rate_changed || slope_arrives) ? incr_of(cf, link_rate) : model_incr[c];
        queued = hd.valid || (remainder_valid && remainder_class == class_t'(c));
        gaining = gate_now[c] && (queued || sending || model_credit[c] < 0);

        sum = model_credit[c] + (gaining ? now_incr : 0) - debit;
        if (sum > CreditMax) sum = CreditMax;
        if (sum < CreditMin) sum = CreditMin;
        if (gate_now[c] && !queued && !sending && sum > 0) sum = 0;
        if (!cbs || !cbs_next) sum = 0;

        projected = model_credit[c] + (gate_now[c] ? model_lead[c] : 0) - owed;
        model_eligible[c] = !cbs || projected >= 0;
        model_lead[c] = LeadFactor * now_incr;
        model_credit[c] = sum;

        // A frame boundary is a cycle with no fragment being charged, or a fragment start
        if (!model_on[c] || start) begin
          model_cfg[c] = cf;
        end
        // The increment of the new rate is taken from the registers at once
        if (!model_on[c] || start || rate_changed || slope_arrives) begin
          model_incr[c] = incr_of(cf, link_rate);
        end

        if (model_on[c]) begin
          if (charged(model_rate[c], model_k[c], model_total[c]) == model_total[c]) begin
            model_on[c] = 1'b0;
            if (total_charged[c] != model_total[c]) begin
              fail($sformatf(
                   "class %0d charged %0d tenths for %0d", c, total_charged[c], model_total[c]));
            end
          end
          model_k[c]++;
        end
        // A cut shortens the fragment on the wire, whose charge so far stays
        if (frag_cut.valid && frag_cut.tclass == class_t'(c)) begin
          model_total[c] = charged_bits(frag_cut);
          cuts++;
        end
        if (start) begin
          model_on[c] = 1'b1;
          model_k[c] = 1;
          model_total[c] = charged_bits(frag_start);
          model_rate[c] = frag_start.rate;
          total_charged[c] = 0;
        end
      end
    end
  end

  // Outputs against the model, sampled between the edges
  bit check_on = 1'b0;

  always @(negedge clk) begin
    if (rst_n && check_on) begin
      for (int c = 0; c < Classes; c++) begin
        if (cqf_overrun[c] !== model_overrun[c]) begin
          fail($sformatf("class %0d cqf_overrun %b, model %b", c, cqf_overrun[c], model_overrun[c]));
        end
        if (cqf_overrun[c]) begin
          overruns++;
        end
        if (longint'(credit[c]) != model_credit[c] || eligible[c] !== model_eligible[c]) begin
          fail($sformatf(
               "class %0d credit %0d eligible %b, model %0d %b",
               c,
               credit[c],
               eligible[c],
               model_credit[c],
               model_eligible[c]
               ));
        end
      end
    end
  end

  // CREDIT BOUND
  // In the phases where fragments start only on eligibility, credit stays at or above loCredit,
  // worked out for the largest frame and the 13-cycle lead.
  localparam longint MaxData = MaxFrameLimit - FcsBytes;
  localparam longint WorstCharge = (MaxData + OverheadBytes) * 8;

  bit bound_on = 1'b0;

  function automatic longint lo_credit(int unsigned c);
    class_cfg_t held;
    held = model_cfg[c];
    return -(WorstCharge * BitUnits + LeadFactor * longint'(held.idle_slope) * 32);
  endfunction

  // hiCredit of the highest CBS class, which holds in the phases where every other class is
  // strict and at most one lower frame is on the wire when the class becomes eligible. Only
  // CBS mode is checked, as no bound phase runs gated with CBS.
  localparam longint HiBits = (MaxData + OverheadBytes + 3) / 4 * 32 + LeadFactor * 32;

  longint credit_peak = 0;

  function automatic longint hi_credit(int unsigned c);
    class_cfg_t held;
    held = model_cfg[c];
    return (longint'(held.idle_slope) * HiBits * BitUnits) >>> IdleSlopeWidth;
  endfunction

  function automatic bit hi_checked(int unsigned c);
    class_cfg_t held;
    held = model_cfg[c];
    return bound_on && held.mode == ModeCbs;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Classes; c++) begin
        if (hi_checked(c) && longint'(credit[c]) > credit_peak) begin
          credit_peak = longint'(credit[c]);
        end
        if (hi_checked(c) && longint'(credit[c]) > hi_credit(c)) begin
          fail($sformatf("class %0d credit %0d above hiCredit %0d", c, credit[c], hi_credit(c)));
        end
      end
    end
  end

`ifdef VERILATOR
  for (genvar c = 0; c < Classes; c++) begin : g_bound
    CreditAboveLo :
    assert property (@(posedge clk) disable iff (!rst_n || !bound_on)
                     longint'(credit[c]) >= lo_credit(c))
    else $error("class %0d credit %0d below loCredit", c, credit[c]);

    CreditBelowHi :
    assert property (@(posedge clk) disable iff (!rst_n || !hi_checked(c))
                     longint'(credit[c]) <= hi_credit(c))
    else $error("class %0d credit %0d above hiCredit", c, credit[c]);
  end
`endif

  // FRAGMENT SOURCE
  int unsigned wire_free = 0;
  int unsigned sent_bytes[Classes];

  int unsigned sent_cycle = 0;
  int unsigned sent_class = 0;
  int unsigned sent_wire = 0;
  link_rate_e  sent_rate = Rate10G;
  bit          cut_allowed = 1'b0;

  task automatic send_fragment(int unsigned c, int unsigned wire_bytes, bit first);
    frag_start.valid = 1'b1;
    frag_start.tclass = class_t'(c);
    frag_start.wire_bytes = (LenWidth + 1)'(wire_bytes);
    frag_start.rate = link_rate;
    frag_start.first = first;
    wire_free = cycle + wire_cycles(link_rate, wire_bytes);
    sent_bytes[c] += wire_bytes;
    sent_cycle = cycle;
    sent_class = c;
    sent_wire = wire_bytes;
    sent_rate = link_rate;
    cut_allowed = 1'b1;
  endtask

  task automatic send(int unsigned c, int unsigned wire_bytes);
    send_fragment(c, wire_bytes, 1'b1);
  endtask

  task automatic tick();
    @(negedge clk);
    #1;
    frag_start.valid = 1'b0;
    frag_cut.valid = 1'b0;
  endtask

  // Cut the fragment on the wire to a whole number of words ahead of what has been charged
  task automatic cut_fragment();
    int unsigned tenths_done;
    int unsigned low;
    int unsigned high;
    int unsigned words;
    tenths_done = int'(wire_units_per_cycle(sent_rate)) * (cycle - sent_cycle + 3) + 40;
    low = (tenths_done + 9) / 10;
    if (frag_start.first) low = (low > OverheadBytes) ? low - OverheadBytes : 0;
    if (low < MinFragDataBytes) low = MinFragDataBytes;
    low = (low + 3) / 4;
    if (sent_wire < OverheadBytes + 8) return;
    high = (sent_wire - OverheadBytes - 1) / 4;
    if (low > high) return;
    words = low + pick(high - low + 1);
    frag_cut.valid = 1'b1;
    frag_cut.tclass = class_t'(sent_class);
    frag_cut.wire_bytes = (LenWidth + 1)'(4 * words + OverheadBytes);
    frag_cut.rate = sent_rate;
    frag_cut.first = frag_start.first;
    sent_bytes[sent_class] -= sent_wire - (4 * words + OverheadBytes);
    sent_wire = 4 * words + OverheadBytes;
    wire_free = sent_cycle + wire_cycles(sent_rate, sent_wire);
    cut_allowed = 1'b0;
  endtask

  function automatic int unsigned random_bytes();
    case (pick(
        4
    ))
      0: return MinFabricBytes + OverheadBytes;
      1: return MaxFrameLimit - FcsBytes + OverheadBytes;
      default: return MinFabricBytes + OverheadBytes + pick(1500);
    endcase
  endfunction

  // Backlogged class sent whenever it is eligible and the wire is free
  task automatic run_backlogged(input int unsigned c, input int unsigned wire_bytes,
                                input int unsigned cycles, output longint sent_bits);
    int unsigned bytes_before;
    bytes_before = sent_bytes[c];
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      #1;
      frag_start.valid = 1'b0;
      if (cycle >= wire_free && eligible[c]) begin
        send(c, wire_bytes);
      end
    end
    sent_bits = longint'(sent_bytes[c] - bytes_before) * 8;
  endtask

  function automatic longint port_bits(link_rate_e rate, int unsigned cycles);
    case (rate)
      Rate10G: return longint'(cycles) * 32;
      Rate5G:  return longint'(cycles) * 16;
      Rate2G5: return longint'(cycles) * 8;
      default: return longint'(cycles) * 16 / 5;
    endcase
  endfunction

  // Share of the port after a rate change, checked against the slope fraction. The window
  // error is at most one frame either way plus the credit swing, which the tolerance allows.
  task automatic check_share(input string what, input int unsigned c, input longint slope,
                             input link_rate_e rate, input int unsigned wire_bytes,
                             input int unsigned cycles);
    longint sent_bits;
    longint expected_bits;
    longint tolerance;
    run_backlogged(c, wire_bytes, cycles, sent_bits);
    expected_bits = port_bits(rate, cycles) * slope / (longint'(1) << IdleSlopeWidth);
    tolerance = 3 * longint'(wire_bytes) * 8;
    $display("%s: %0d bits sent, %0d expected, error %0.3f%%", what, sent_bits, expected_bits,
             100.0 * real'(sent_bits - expected_bits) / real'(expected_bits));
    if (sent_bits > expected_bits + tolerance || sent_bits + tolerance < expected_bits) begin
      fail($sformatf("%s: sent %0d bits, expected %0d within %0d", what, sent_bits, expected_bits,
                     tolerance));
    end
  endtask

  // TESTS
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    begin
      int unsigned state;
      state = seed;
      void'($urandom(state));
    end

    for (int c = 0; c < Classes; c++) begin
      class_cfg[c] = make_cfg(ModeStrict, 0);
      gate_info[c] = '0;
      head[c] = '0;
      sent_bytes[c] = 0;
      incr_pending[c] = 1'b0;
      slope_cycle[c] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check_on = 1'b1;

    // Random traffic, gates, modes and rates
    for (int n = 0; n < 60_000; n++) begin
      @(negedge clk);
      #1;
      frag_start.valid = 1'b0;
      if (pick(6000) == 0) begin
        link_rate = link_rate_e'(pick(4));
      end
      if (pick(3000) == 0) begin
        global_cfg.cqf_enable = pick(4) != 0;
        global_cfg.cqf_odd = class_t'(pick(Classes));
        global_cfg.cqf_even = class_t'(pick(Classes));
      end
      for (int c = 0; c < Classes; c++) begin
        head_info_t h;
        h = head[c];
        if (pick(40) == 0) gate_now[c] = !gate_now[c];
        if (pick(30) == 0) h.valid = !h.valid;
        h.length = len_t'(pick(1500));
        head[c]  = h;
        if (pick(4000) == 0 && !incr_pending[c]) begin
          class_mode_e mode;
          mode = (pick(3) == 0) ?
              class_mode_e'(pick(5)) : ((pick(2) == 0) ? ModeCbs : ModeGatedCbs);
          write_slope(c, mode, (pick(4) == 0) ? 64'(pick(1 << 20)) : 64'(pick(1 << 18)));
        end
        gate_info[c] = gate_info_t'($urandom);
      end
      frag_cut.valid = 1'b0;
      if (pick(50) == 0) begin
        remainder_valid = pick(2) == 0;
        remainder_class = class_t'(pick(Classes));
      end
      if (cycle >= wire_free && pick(3) == 0) begin
        send_fragment(pick(Classes), random_bytes(), pick(3) != 0);
      end else if (cut_allowed && cycle < wire_free && pick(40) == 0) begin
        cut_fragment();
      end
    end

    // Bandwidth of one backlogged class at a quarter of the port rate
    @(negedge clk);
    #1;
    frag_start.valid = 1'b0;
    frag_cut.valid = 1'b0;
    remainder_valid = 1'b0;
    link_rate = Rate10G;
    for (int c = 0; c < Classes; c++) begin
      head_info_t h;
      class_cfg[c] = make_cfg(ModeStrict, 0);
      incr_pending[c] = 1'b0;
      gate_now[c] = 1'b1;
      h = '0;
      head[c] = h;
    end
    // A fragment started at 1 Gb/s can still be charged here and gains at the new rate
    while (cycle < wire_free) @(negedge clk);
    repeat (3000) @(negedge clk);
    bound_on = 1'b1;
    begin
      head_info_t  h;
      int unsigned start;
      int unsigned bytes_before;
      longint      expected_bits;
      longint      sent_bits;

      h.valid = 1'b1;
      h.length = len_t'(1000);
      head[7] = h;
      class_cfg[7] = make_cfg(ModeCbs, 1 << 18);
      repeat (20) @(negedge clk);
      start = cycle;
      bytes_before = sent_bytes[7];
      for (int n = 0; n < 40_000; n++) begin
        @(negedge clk);
        #1;
        frag_start.valid = 1'b0;
        if (cycle >= wire_free && eligible[7]) begin
          send(7, 1000 + OverheadBytes);
        end
      end
      sent_bits = longint'(sent_bytes[7] - bytes_before) * 8;
      expected_bits = longint'(cycle - start) * 32 / 4;
      if (sent_bits * 100 < expected_bits * 97 || sent_bits * 100 > expected_bits * 103) begin
        fail($sformatf(
             "CBS class sent %0d bits in %0d cycles, expected about %0d",
             sent_bits,
             cycle - start,
             expected_bits
             ));
      end
    end

    // hiCredit with a maximum lower frame put on the wire each time the class becomes eligible
    begin
      head_info_t h;
      credit_peak = 0;
      for (int n = 0; n < 50; n++) begin
        while (!(cycle >= wire_free && eligible[7])) begin
          @(negedge clk);
          #1;
          frag_start.valid = 1'b0;
        end
        send(0, MaxData + OverheadBytes);
        @(negedge clk);
        #1;
        frag_start.valid = 1'b0;
        while (!(cycle >= wire_free && eligible[7])) begin
          @(negedge clk);
          #1;
          frag_start.valid = 1'b0;
        end
        send(7, 1000 + OverheadBytes);
      end
      $display("peak credit %0d bits, hiCredit %0d bits", credit_peak / BitUnits,
               hi_credit(7) / BitUnits);
      if (credit_peak * 2 < hi_credit(7)) begin
        fail("credit stayed below half of hiCredit behind the lower frames");
      end
    end

    // Saturation at both limits
    bound_on = 1'b0;
    @(negedge clk);
    #1;
    frag_start.valid = 1'b0;
    class_cfg[7] = make_cfg(ModeStrict, 0);
    repeat (600) @(negedge clk);
    class_cfg[6] = make_cfg(ModeGatedCbs, (1 << 20) - 1);
    begin
      head_info_t h;
      h.valid  = 1'b1;
      h.length = len_t'(100);
      head[6]  = h;
    end
    repeat (17_000) @(negedge clk);
    if (longint'(credit[6]) != CreditMax) fail("credit did not saturate at the upper limit");
    gate_now[6] = 1'b0;
    for (int n = 0; n < 34_000; n++) begin
      @(negedge clk);
      #1;
      frag_start.valid = 1'b0;
      if (cycle >= wire_free) begin
        send(6, MaxFrameLimit - FcsBytes + OverheadBytes);
      end
    end
    if (longint'(credit[6]) != CreditMin) fail("credit did not saturate at the lower limit");
    @(negedge clk);
    #1;
    frag_start.valid = 1'b0;
    gate_now[6] = 1'b1;
    class_cfg[6] = make_cfg(ModeStrict, 0);
    repeat (600) @(negedge clk);
    if (credit[6] != '0 || !eligible[6]) fail("leaving CBS did not clear the credit");

    // Link-rate change with negative credit and a large idle slope
    bound_on = 1'b1;
    @(negedge clk);
    #1;
    frag_start.valid = 1'b0;
    link_rate = Rate10G;
    for (int c = 0; c < Classes; c++) begin
      class_cfg[c] = make_cfg(ModeStrict, 0);
      head[c] = '0;
      gate_now[c] = 1'b1;
    end
    repeat (100) @(negedge clk);
    begin
      head_info_t h;
      longint     slope;
      h.valid = 1'b1;
      h.length = len_t'(MinFabricBytes);
      head[5] = h;
      slope = longint'(3) << (IdleSlopeWidth - 2);
      class_cfg[5] = make_cfg(ModeCbs, slope);
      check_share("share at 10 Gb/s", 5, slope, Rate10G, MinFabricBytes + OverheadBytes, 20_000);
      while (!(cycle >= wire_free && eligible[5])) begin
        @(negedge clk);
        #1;
        frag_start.valid = 1'b0;
      end
      send(5, MinFabricBytes + OverheadBytes);
      @(negedge clk);
      #1;
      frag_start.valid = 1'b0;
      repeat (2) @(negedge clk);
      if (credit[5] >= 0) fail("credit not negative at the rate change");
      link_rate = Rate1G;
      check_share("share at 1 Gb/s after the change", 5, slope, Rate1G,
                  MinFabricBytes + OverheadBytes, 60_000);
      link_rate = Rate5G;
      check_share("share at 5 Gb/s after the change", 5, slope, Rate5G,
                  MinFabricBytes + OverheadBytes, 20_000);

      // Mode change with a frame on the wire, frames queued and credit negative
      wait (!(cycle >= wire_free && eligible[5]));
      while (!(cycle >= wire_free && eligible[5])) begin
        @(negedge clk);
        #1;
        frag_start.valid = 1'b0;
      end
      link_rate = Rate10G;
      send(5, 1000 + OverheadBytes);
      @(negedge clk);
      #1;
      frag_start.valid = 1'b0;
      repeat (4) @(negedge clk);
      if (credit[5] >= 0) fail("credit not negative at the mode change");
      class_cfg[5] = make_cfg(ModeStrict, 0);
      repeat (100) @(negedge clk);
      if (credit[5] >= 0) fail("credit cleared before the end of the frame on the wire");
      repeat (300) @(negedge clk);
      if (credit[5] != '0 || !eligible[5]) fail("credit not cleared at the frame boundary");
      head[5] = '0;
    end

    // IDLE_SLOPE WRITE BEFORE A CHANGE TO 1 GB/S
    // The write completes while a frame of the class is charged at 2.5 Gb/s, and the rate
    // changes two cycles later. From the arrival of the new 1 Gb/s increment the credit must
    // rise by it, not by the old slope's.
    bound_on = 1'b0;
    while (cycle < wire_free) tick();
    link_rate = Rate2G5;
    for (int c = 0; c < Classes; c++) begin
      class_cfg[c] = make_cfg(ModeStrict, 0);
      head[c] = '0;
    end
    repeat (100) tick();
    begin
      head_info_t h;
      class_cfg_t new_cfg;
      longint     slope_old;
      longint     slope_new;
      longint     start_credit;
      longint     expected;

      slope_old = (longint'(45) << IdleSlopeWidth) / 100;
      slope_new = (longint'(1) << IdleSlopeWidth) / 10;
      new_cfg = make_cfg(ModeCbs, slope_new);
      h.valid = 1'b1;
      h.length = len_t'(1500);
      head[5] = h;
      class_cfg[5] = make_cfg(ModeCbs, slope_old);
      repeat (20) tick();
      send(5, 1500 + OverheadBytes);
      tick();
      head[5] = '0;
      repeat (200) tick();
      write_slope(5, ModeCbs, slope_new);
      repeat (2) tick();
      link_rate = Rate1G;
      repeat (10) tick();
      start_credit = longint'(credit[5]);
      repeat (500) tick();
      expected = 500 * (longint'(new_cfg.incr_1g) - 8 * BitUnits);
      if (longint'(credit[5]) - start_credit != expected) begin
        fail($sformatf("credit moved %0d units in 500 cycles after the slope write, expected %0d",
                       longint'(credit[5]) - start_credit, expected));
      end
      while (cycle < wire_free) tick();
      repeat (10) tick();
      link_rate = Rate10G;
      class_cfg[5] = make_cfg(ModeStrict, 0);
    end

    // POSITIVE CREDIT OF A PREEMPTED FRAME
    // The head leaves two cycles after the first fragment starts, and the remainder then counts
    // as queued until its last fragment is done.
    repeat (20) tick();
    begin
      head_info_t h;
      longint     start_credit;
      longint     slope;

      slope = longint'(1) << (IdleSlopeWidth - 1);
      h.valid = 1'b1;
      h.length = len_t'(MinFabricBytes + 100);
      head[3] = h;
      class_cfg[3] = make_cfg(ModeCbs, slope);
      repeat (500) tick();
      send_fragment(3, MinFabricBytes + OverheadBytes, 1'b1);
      tick();
      head[3] = '0;
      remainder_valid = 1'b1;
      remainder_class = class_t'(3);
      while (cycle < wire_free) tick();
      repeat (10) tick();
      start_credit = longint'(credit[3]);
      if (start_credit <= 0) fail($sformatf("credit %0d of a waiting remainder is not positive", start_credit));
      repeat (100) tick();
      if (longint'(credit[3]) - start_credit != 100 * slope * 32) begin
        fail($sformatf("credit of a waiting remainder rose %0d units in 100 cycles, expected %0d",
                       longint'(credit[3]) - start_credit, 100 * slope * 32));
      end
      send_fragment(3, 100 + OverheadBytes, 1'b0);
      for (int n = 0; n < 4; n++) begin
        tick();
        if (credit[3] <= 0) fail("positive credit cleared as the remainder resumed");
      end
      while (cycle < wire_free) tick();
      remainder_valid = 1'b0;
      repeat (10) tick();
      if (credit[3] != '0) fail("positive credit not cleared after the last fragment");
      class_cfg[3] = make_cfg(ModeStrict, 0);
    end

    // CHARGE OF A FRAME CUT ONCE
    // 1,500 data bytes at 10 Gb/s with no idle slope: the frame's own 24 bytes of overhead are
    // charged once, and the continuation's are not.
    repeat (20) tick();
    begin
      head_info_t h;
      longint     expected;

      h.valid = 1'b1;
      h.length = len_t'(1500);
      head[2] = h;
      class_cfg[2] = make_cfg(ModeCbs, 0);
      repeat (20) tick();
      if (credit[2] != '0) fail("credit not 0 before the cut frame");
      send_fragment(2, 1500 + OverheadBytes, 1'b1);
      repeat (100) tick();
      frag_cut.valid = 1'b1;
      frag_cut.tclass = class_t'(2);
      frag_cut.wire_bytes = (LenWidth + 1)'(500 + OverheadBytes);
      frag_cut.rate = Rate10G;
      frag_cut.first = 1'b1;
      cuts++;
      tick();
      head[2] = '0;
      remainder_valid = 1'b1;
      remainder_class = class_t'(2);
      repeat (100) tick();
      send_fragment(2, 1000 + OverheadBytes, 1'b0);
      repeat (300) tick();
      remainder_valid = 1'b0;
      repeat (10) tick();
      expected = -longint'(1500 + OverheadBytes) * 8 * BitUnits;
      if (longint'(credit[2]) != expected) begin
        fail($sformatf("frame cut once charged %0d units, expected %0d", -longint'(credit[2]),
                       -expected));
      end
      class_cfg[2] = make_cfg(ModeStrict, 0);
    end

    // RATE CHANGES INSIDE THE SETTLE WINDOW
    // Every rate is entered from each other rate and left again 1 to SlopeStages cycles later for
    // each other rate. Classes 0 to 3 gain every cycle and class 4 recovers from its charges, so
    // the per-cycle model check sees the increment taken in each of these cycles. The new
    // incr_1g of a slope write two cycles before each change to 1 Gb/s arrives before, in or after
    // the cycle in which the rate leaves 1 Gb/s.
    repeat (20) tick();
    while (cycle < wire_free) tick();
    repeat (20) tick();
    for (int c = 0; c < Classes; c++) begin
      class_cfg[c] = make_cfg(ModeStrict, 0);
      head[c] = '0;
      gate_now[c] = 1'b1;
    end
    for (int c = 0; c < 4; c++) begin
      head_info_t h;
      h.valid = 1'b1;
      h.length = len_t'(200);
      head[c] = h;
      class_cfg[c] = make_cfg((c == 1) ? ModeGatedCbs : ModeCbs,
                              longint'(c + 1) << (IdleSlopeWidth - 5));
    end
    class_cfg[4] = make_cfg(ModeCbs, longint'(1) << (IdleSlopeWidth - 2));
    for (int rate = 0; rate < 4; rate++) begin
      for (int from_rate = 0; from_rate < 4; from_rate++) begin
        for (int to_rate = 0; to_rate < 4; to_rate++) begin
          if (from_rate == rate || to_rate == rate) continue;
          for (int hold = 1; hold <= SlopeStages; hold++) begin
            link_rate = link_rate_e'(from_rate);
            repeat (SlopeStages + 2) tick();
            if (link_rate_e'(rate) == Rate1G && !incr_pending[1]) begin
              write_slope(1, ModeGatedCbs, longint'(2 + hold % 2) << (IdleSlopeWidth - 5));
            end
            repeat (2) tick();
            if (cycle >= wire_free) send(4, MinFabricBytes + OverheadBytes);
            link_rate = link_rate_e'(rate);
            repeat (hold) tick();
            link_rate = link_rate_e'(to_rate);
            window_exits++;
            repeat (SlopeStages + 4) tick();
          end
        end
      end
    end
    if (window_exits != 4 * 3 * 3 * SlopeStages) fail("settle window sequence incomplete");
    if (credit[0] <= 0 || credit[3] <= 0) fail("gaining classes show no credit after the window");

    // RATE SET SHORTLY AFTER RESET
    // The rate input reads 0 (1 Gb/s) through reset, which is a change from the reset rate in the
    // first cycle, and takes another rate 1 to SlopeStages cycles later.
    for (int to_rate = 1; to_rate < 4; to_rate++) begin
      for (int hold = 1; hold <= SlopeStages; hold++) begin
        while (cycle < wire_free) tick();
        repeat (10) tick();
        rst_n = 1'b0;
        link_rate = Rate1G;
        repeat (3) tick();
        rst_n = 1'b1;
        repeat (hold) tick();
        link_rate = link_rate_e'(to_rate);
        window_exits++;
        repeat (SlopeStages + 20) tick();
        if (credit[0] <= 0) fail("class 0 gained no credit after reset");
      end
    end
    for (int c = 0; c < Classes; c++) begin
      class_cfg[c] = make_cfg(ModeStrict, 0);
      head[c] = '0;
    end
    $display("%0d rate changes inside the settle window", window_exits);

    if (incr_follows == 0) fail("no change to 1 Gb/s met an increment still on its way");
    if (overruns == 0) fail("no CQF overrun was seen");
    if (cuts == 0) fail("no fragment was cut");
    $display("%0d fragments cut, %0d CQF overruns", cuts, overruns);

    if (errors == 0) begin
      $display("TEST PASSED seed %0d, %0d cycles", seed, cycle);
    end else begin
      $display("ERROR %0d checks failed", errors);
    end
    $finish;
  end

endmodule
