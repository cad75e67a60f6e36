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
      for (int c = 0; c < Classes; c++) begin
        bit         start;
        bit         sending;
        bit         cbs;
        bit         cbs_next;
        bit         gaining;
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
        now_incr = rate_changed ? incr_of(cf, link_rate) : model_incr[c];
        gaining = gate_now[c] && (hd.valid || sending || model_credit[c] < 0);

        sum = model_credit[c] + (gaining ? now_incr : 0) - debit;
        if (sum > CreditMax) sum = CreditMax;
        if (sum < CreditMin) sum = CreditMin;
        if (gate_now[c] && !hd.valid && !sending && sum > 0) sum = 0;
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
        if (!model_on[c] || start || rate_changed) begin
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
          model_total[c] = longint'(frag_cut.wire_bytes) * 8 * BitUnits;
          cuts++;
        end
        if (start) begin
          model_on[c] = 1'b1;
          model_k[c] = 1;
          model_total[c] = longint'(frag_start.wire_bytes) * 8 * BitUnits;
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
  // worked out for the largest frame cut into 60-byte fragments and the 13-cycle lead.
  localparam longint MaxData = MaxFrameLimit - FcsBytes;
  localparam longint WorstCharge = (MaxData + OverheadBytes * (MaxData / MinFragDataBytes)) * 8;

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

  task automatic send(int unsigned c, int unsigned wire_bytes);
    frag_start.valid = 1'b1;
    frag_start.tclass = class_t'(c);
    frag_start.wire_bytes = (LenWidth + 1)'(wire_bytes);
    frag_start.rate = link_rate;
    wire_free = cycle + wire_cycles(link_rate, wire_bytes);
    sent_bytes[c] += wire_bytes;
    sent_cycle = cycle;
    sent_class = c;
    sent_wire = wire_bytes;
    sent_rate = link_rate;
    cut_allowed = 1'b1;
  endtask

  // Cut the fragment on the wire to a whole number of words ahead of what has been charged
  task automatic cut_fragment();
    int unsigned tenths_done;
    int unsigned low;
    int unsigned high;
    int unsigned words;
    tenths_done = int'(wire_units_per_cycle(sent_rate)) * (cycle - sent_cycle + 3) + 40;
    low = (tenths_done + 9) / 10;
    if (low < MinFragDataBytes + OverheadBytes) low = MinFragDataBytes + OverheadBytes;
    low = (low - OverheadBytes + 3) / 4;
    if (sent_wire < OverheadBytes + 8) return;
    high = (sent_wire - OverheadBytes - 1) / 4;
    if (low > high) return;
    words = low + pick(high - low + 1);
    frag_cut.valid = 1'b1;
    frag_cut.tclass = class_t'(sent_class);
    frag_cut.wire_bytes = (LenWidth + 1)'(4 * words + OverheadBytes);
    frag_cut.rate = sent_rate;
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
        if (pick(4000) == 0) begin
          class_mode_e mode;
          mode = (pick(3) == 0) ?
              class_mode_e'(pick(5)) : ((pick(2) == 0) ? ModeCbs : ModeGatedCbs);
          class_cfg[c] = make_cfg(mode, (pick(4) == 0) ? 64'(pick(1 << 20)) : 64'(pick(1 << 18)));
        end
        gate_info[c] = gate_info_t'($urandom);
      end
      frag_cut.valid = 1'b0;
      if (cycle >= wire_free && pick(3) == 0) begin
        send(pick(Classes), random_bytes());
      end else if (cut_allowed && cycle < wire_free && pick(40) == 0) begin
        cut_fragment();
      end
    end

    // Bandwidth of one backlogged class at a quarter of the port rate
    @(negedge clk);
    #1;
    frag_start.valid = 1'b0;
    frag_cut.valid = 1'b0;
    link_rate = Rate10G;
    for (int c = 0; c < Classes; c++) begin
      head_info_t h;
      class_cfg[c] = make_cfg(ModeStrict, 0);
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
