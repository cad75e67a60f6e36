// Unit testbench of the gate control engine, checked against its own schedule model.
`timescale 1ps / 1ps

module tb;

  import tul_pkg::*;

  localparam int unsigned Classes = NumClasses;
  localparam int unsigned GateLatency = 15;  // 1588 input to gate_info_o, in cycles
  localparam int unsigned TimeLatency = 11;  // 1588 input to the internal instant
  localparam int unsigned History = 64;
  localparam longint unsigned FracPerNs = 65536;
  localparam longint unsigned LeadMilliUnits = longint'(TxLeadCycles + GateLatency) * 3200 * 65536;
  localparam longint unsigned StepUnits = longint'(3200 + 8000) * 65536 / 1000;
  localparam longint unsigned PeriodMilliUnits = 3200 * 65536;
  localparam longint unsigned ToleranceMilliUnits = 256 * 1000;
  localparam longint unsigned Watchdog = 7_000_000;
  localparam int unsigned ReleaseSlack = 64;  // lock release after the first new-list cycle

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1600 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  logic         [ PtpSecWidth-1:0] ptp_sec;
  logic         [PtpNsecWidth-1:0] ptp_nsec;
  logic         [PtpFracWidth-1:0] ptp_frac;
  gate_cfg_t                       gate_cfg;
  logic                            config_change;
  class_cfg_t                      class_cfg        [Classes];
  list_req_t                       list_req;
  list_rsp_t                       list_rsp;
  gate_status_t                    gate_status;
  logic                            list_change_done;
  gate_info_t                      gate_info        [Classes];
  logic         [     Classes-1:0] gate_now;
  logic                            hold;
  logic                            step;

  tul_gate_engine #(
      .Classes(Classes)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ptp_sec_i         (ptp_sec),
      .ptp_nsec_i        (ptp_nsec),
      .ptp_frac_i        (ptp_frac),
      .gate_cfg_i        (gate_cfg),
      .config_change_i   (config_change),
      .class_cfg_i       (class_cfg),
      .list_req_i        (list_req),
      .list_rsp_o        (list_rsp),
      .gate_status_o     (gate_status),
      .list_change_done_o(list_change_done),
      .gate_info_o       (gate_info),
      .gate_now_o        (gate_now),
      .hold_o            (hold),
      .step_o            (step)
  );

  // TIME SOURCE
  // The time is held as whole ns and 2^-16 ns. Five cycles advance exactly 16 ns.
  longint unsigned now_ns = 64'd1_700_000_000_000_000_000;
  int unsigned     now_frac = 0;
  int unsigned     phase = 0;
  longint unsigned hist_ns                                [History];
  int unsigned     hist_frac                              [History];
  logic            hist_en                                [History];
  longint unsigned since_reset = 0;

  // A fixed change in 2^-16 ns replaces the regular pattern when it is given, and the sweep
  // adds 13,107 units every cycle, which is odd, so the fraction visits all 65,536 values.
  bit sweep = 1'b0;

  function automatic void advance(longint signed extra_ns, longint signed change_units);
    int unsigned add;
    longint unsigned total;
    if (change_units >= 0) begin
      total = longint'(now_frac) + longint'(change_units);
      now_ns = now_ns + total / FracPerNs;
      now_frac = int'(total % FracPerNs);
      return;
    end
    add = sweep ? 13107 : (phase == 4) ? 13108 : 13107;
    phase = (phase + 1) % 5;
    now_frac = now_frac + add;
    now_ns = now_ns + 3 + extra_ns + (now_frac >> 16);
    now_frac = now_frac & 16'hFFFF;
  endfunction

  function automatic void drive_time();
    ptp_sec  = PtpSecWidth'(now_ns / 1_000_000_000);
    ptp_nsec = PtpNsecWidth'(now_ns % 1_000_000_000);
    ptp_frac = PtpFracWidth'(now_frac);
  endfunction

  // Instant seen by the outputs of cycle c: the time of cycle c - GateLatency plus the full lead,
  // kept exact in thousandths of a 2^-16 ns unit
  function automatic longint unsigned instant_of(longint unsigned c, int unsigned latency);
    longint unsigned idx;
    longint unsigned total;
    idx   = (c - latency) % History;
    total = longint'(hist_frac[idx]) * 1000 + LeadMilliUnits;
    return hist_ns[idx] + total / (FracPerNs * 1000);
  endfunction

  // Tenths of a ns past the whole ns of that instant, rounded up
  function automatic int unsigned tenths_of(longint unsigned c, int unsigned latency);
    longint unsigned idx;
    longint unsigned fraction;
    idx = (c - latency) % History;
    fraction = (longint'(hist_frac[idx]) * 1000 + LeadMilliUnits) % (FracPerNs * 1000);
    return int'((fraction * 10 + FracPerNs * 1000 - 1) / (FracPerNs * 1000));
  endfunction

  function automatic bit is_step(longint unsigned c);
    longint unsigned a;
    longint unsigned b;
    longint unsigned a_units;
    longint unsigned b_units;
    a = c % History;
    b = (c - 1) % History;
    if (hist_ns[a] < hist_ns[b] || (hist_ns[a] == hist_ns[b] && hist_frac[a] < hist_frac[b])) begin
      return 1'b1;
    end
    if (hist_ns[a] - hist_ns[b] > 64'd1000) begin
      return 1'b1;
    end
    a_units = (hist_ns[a] - hist_ns[b]) * FracPerNs + hist_frac[a];
    b_units = hist_frac[b];
    return (a_units - b_units) > StepUnits;
  endfunction

  // A change that is not a step and lies more than 1/256 ns from 3.2 ns
  function automatic bit is_adjust(longint unsigned c);
    longint unsigned a;
    longint unsigned b;
    longint signed   offset;
    if (is_step(c)) return 1'b0;
    a = c % History;
    b = (c - 1) % History;
    offset = longint'(((hist_ns[a] - hist_ns[b]) * FracPerNs + hist_frac[a] - hist_frac[b]) * 1000)
        - longint'(PeriodMilliUnits);
    return offset > longint'(ToleranceMilliUnits) || -offset > longint'(ToleranceMilliUnits);
  endfunction

  // Inputs for cycle c are driven at its falling edge.
  longint signed pending_jump = 0;
  longint signed pending_change = -1;

  always @(negedge clk) begin
    advance(pending_jump, pending_change);
    pending_jump = 0;
    pending_change = -1;
    drive_time();
    hist_ns[cycle%History]   = now_ns;
    hist_frac[cycle%History] = now_frac;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else since_reset <= since_reset + 1;
  end

  // SECONDS PRODUCT
  // A sample whose seconds are neither those of the product nor one more starts a multiply, and
  // that sample and the MultiplyCycles after it have no valid time. Each sample is taken at the
  // rising edge that registers it.
  localparam int unsigned MultiplyCycles = 48;
  longint unsigned m_product_sec = 0;
  int unsigned     m_multiply = 0;  // multiply cycles left
  bit              hist_valid[History];

  always @(posedge clk) begin
    longint unsigned seconds;
    seconds = hist_ns[cycle%History] / 64'd1_000_000_000;
    if (!rst_n) begin
      m_product_sec = 0;
      m_multiply = 0;
      hist_valid[cycle%History] = 1'b0;
    end else if (m_multiply != 0) begin
      m_multiply--;
      hist_valid[cycle%History] = 1'b0;
    end else if (seconds == m_product_sec || seconds == m_product_sec + 1) begin
      m_product_sec = seconds;
      hist_valid[cycle%History] = 1'b1;
    end else begin
      m_product_sec = seconds;
      m_multiply = MultiplyCycles;
      hist_valid[cycle%History] = 1'b0;
    end
  end

  // SCHEDULE MODEL
  // Slot 0 is the operational list, slot 1 the pending one. Both are compiled here from the admin
  // entries the testbench wrote, following the list rules rather than the hardware passes.
  localparam int unsigned Entries = ListEntries;
  localparam longint signed LeftMax = 262143;
  localparam longint signed CloseSat = 65535;

  logic [7:0] adm_gates[Entries];
  logic [1:0] adm_op[Entries];
  longint signed adm_interval[Entries];

  bit m_valid[2];
  longint signed m_base[2];
  longint signed m_cycle[2];
  longint signed m_ext[2];
  int m_len[2];
  int m_eff[2];
  longint signed m_start[2][Entries];
  longint signed m_end[2][Entries];
  logic [7:0] m_gates[2][Entries];
  bit m_hold[2][Entries];
  int m_close[2][Entries][Classes];
  longint signed m_longest[2][Classes];
  longint signed m_released[2][Classes];
  bit m_hold_free[2];  // some entry has no hold

  logic [7:0] m_initial;  // admin gate states at the enable
  int m_pend;  // 0 none, 1 requested, 2 change time known, 3 either
  longint signed m_change;

  task automatic compile_slot(input int slot, input longint signed base, input longint signed cycle,
                              input longint signed ext, input int len);
    longint signed acc;
    int last_op;
    m_valid[slot] = 1'b1;
    m_base[slot] = base;
    m_cycle[slot] = cycle;
    m_ext[slot] = ext;
    m_len[slot] = len;
    acc = 0;
    m_eff[slot] = 0;
    for (int i = 0; i < len; i++) begin
      if (acc >= cycle) break;
      m_start[slot][i] = acc;
      m_end[slot][i] = (acc + adm_interval[i] >= cycle || i == len - 1) ? cycle
                                                                         : acc + adm_interval[i];
      m_gates[slot][i] = adm_gates[i];
      m_eff[slot] = i + 1;
      acc = acc + adm_interval[i];
    end
    // hold: the latest hold or release entry at or before i, cyclically
    last_op = 0;
    for (int i = 0; i < m_eff[slot]; i++) begin
      if (adm_op[i] != 0) last_op = adm_op[i];
    end
    for (int i = 0; i < m_eff[slot]; i++) begin
      if (adm_op[i] != 0) last_op = adm_op[i];
      m_hold[slot][i] = last_op == 1;
    end
    m_hold_free[slot] = 1'b0;
    for (int i = 0; i < m_eff[slot]; i++) if (!m_hold[slot][i]) m_hold_free[slot] = 1'b1;
    // close time from the end of each entry, walking the successors
    for (int i = 0; i < m_eff[slot]; i++) begin
      for (int c = 0; c < Classes; c++) begin
        longint signed sum;
        int j;
        bit found;
        sum = 0;
        found = 1'b0;
        j = i;
        for (int step = 0; step < m_eff[slot] && !found && sum < CloseSat; step++) begin
          j = (j + 1) % m_eff[slot];
          if (!m_gates[slot][j][c]) found = 1'b1;
          else sum = sum + m_end[slot][j] - m_start[slot][j];
        end
        m_close[slot][i][c] = (!found || sum > CloseSat) ? CloseSat : sum;
      end
    end
    // longest open window of each class, joined across the wrap, infinite if never closed
    for (int c = 0; c < Classes; c++) begin
      bit ever_closed;
      longint signed run;
      ever_closed = 1'b0;
      for (int i = 0; i < m_eff[slot]; i++) if (!m_gates[slot][i][c]) ever_closed = 1'b1;
      m_longest[slot][c] = ever_closed ? 0 : LeftMax;
      m_released[slot][c] = 0;
      for (int i = 0; i < m_eff[slot]; i++) begin
        int j;
        if (!m_gates[slot][i][c]) continue;
        if (!ever_closed) begin
          if (!m_hold[slot][i]) m_released[slot][c] = LeftMax;
          continue;
        end
        run = 0;
        j = i;
        while (m_gates[slot][j][c] && run <= LeftMax) begin
          run = run + m_end[slot][j] - m_start[slot][j];
          j = (j + 1) % m_eff[slot];
        end
        if (run > LeftMax) run = LeftMax;
        if (run > m_longest[slot][c]) m_longest[slot][c] = run;
        // released window: from the start of an entry with no hold to the close
        if (!m_hold[slot][i] && run > m_released[slot][c]) m_released[slot][c] = run;
      end
    end
  endtask

  function automatic longint signed floor_div(longint signed a, longint signed b);
    longint signed q;
    q = a / b;
    if (a % b != 0 && a < 0) q = q - 1;
    return q;
  endfunction

  // Entry in force at instant t of a list slot whose cycles start at origin, with an optional
  // last cycle that ends at the change time. stretched is set when that cycle runs past its own
  // end (nominal_end) to the change. The extension can hold whole cycles.
  task automatic locate(input int slot, input longint signed origin, input longint signed t,
                        input bit cut, output int index, output longint signed entry_end,
                        output longint signed nominal_end, output bit stretched);
    longint signed start;
    longint signed cycle_end;
    int low;
    int high;
    start = origin + floor_div(t - origin, m_cycle[slot]) * m_cycle[slot];
    cycle_end = start + m_cycle[slot];
    if (cut && m_change <= start + m_ext[slot] && start - m_cycle[slot] >= origin) begin
      while (m_change <= start + m_ext[slot] && start - m_cycle[slot] >= origin) begin
        start = start - m_cycle[slot];
      end
      cycle_end = m_change;
    end else if (cut && m_change <= start + m_cycle[slot] + m_ext[slot]) begin
      cycle_end = m_change;
    end
    low  = 0;
    high = m_eff[slot] - 1;
    while (low < high) begin
      int mid;
      mid = (low + high + 1) / 2;
      if (m_start[slot][mid] <= t - start) low = mid;
      else high = mid - 1;
    end
    index = low;
    entry_end = (index == m_eff[slot] - 1 || start + m_end[slot][index] >= cycle_end)
              ? cycle_end : start + m_end[slot][index];
    nominal_end = start + m_cycle[slot];
    stretched = cycle_end > nominal_end;
  endtask

  // A gate open to the nominal end of a stretched cycle, also in its last entry, counts on the
  // change from this many cycles after LIST_LOCKED is seen set, and on the nominal end before.
  localparam int unsigned LockToFinal = 3;
  bit locked_hist[History];
  bit change_final;

  // Expected state of every class at instant t. left_loose is the value before the change time
  // is known to the executor, which is accepted only while the model is in state 1 or 3.
  longint signed left[Classes];
  longint signed left_loose[Classes];

  task automatic model_at(input longint signed t, output logic [7:0] open, output bit hold_out);
    int index;
    longint signed entry_end;
    longint signed nominal_end;
    bit stretched;
    bit known;
    known = m_pend == 2 || m_pend == 3;
    if (known && t >= m_change) begin
      locate(1, m_change, t, 1'b0, index, entry_end, nominal_end, stretched);
      open = m_gates[1][index];
      hold_out = m_hold[1][index];
      for (int c = 0; c < Classes; c++) begin
        left[c] = (m_eff[1] == 1) ? LeftMax : entry_end + m_close[1][index][c] - t;
        left_loose[c] = left[c];
      end
    end else if (!m_valid[0]) begin
      open = m_initial;
      hold_out = 1'b0;
      for (int c = 0; c < Classes; c++) begin
        left[c] = known ? m_change - t + extra_of(c) : LeftMax;
        left_loose[c] = LeftMax;
      end
    end else begin
      int uncut_index;
      longint signed uncut_end;
      longint signed uncut_nominal;
      bit uncut_stretched;
      bit ended;
      locate(0, m_base[0], t, known, index, entry_end, nominal_end, stretched);
      open = m_gates[0][index];
      hold_out = m_hold[0][index];
      // The executor cuts the cycle only once the change is armed, so the value accepted before
      // that uses the entry end of the uncut cycle.
      locate(0, m_base[0], t, 1'b0, uncut_index, uncut_end, uncut_nominal, uncut_stretched);
      if (uncut_index != index) uncut_end = entry_end;
      // A cancel would end the last entry at the nominal end, so it runs to the change only once
      // the change is final. From the nominal end until then a gate of that entry stays open up to
      // its close under the old list, and reads closed past it unless the close falls at or after
      // the change.
      ended = 1'b0;
      if (stretched && !change_final && entry_end > nominal_end) begin
        entry_end = nominal_end;
        ended = t >= nominal_end;
      end
      for (int c = 0; c < Classes; c++) begin
        longint signed close_at;
        close_at = (m_eff[0] == 1) ? 64'sh7FFF_FFFF_FFFF_FFFF : entry_end + m_close[0][index][c];
        left_loose[c] = (m_eff[0] == 1) ? LeftMax : uncut_end + m_close[0][index][c] - t;
        // A gate open to the nominal end of a stretched cycle stays open until the change.
        if (known && (close_at >= m_change
                      || (stretched && change_final && close_at >= nominal_end))) begin
          left[c] = m_change - t + extra_of(c);
        end else if (ended && close_at <= t) begin
          open[c] = 1'b0;
          left[c] = 0;
        end else begin
          left[c] = (m_eff[0] == 1) ? LeftMax : close_at - t;
        end
      end
    end
    for (int c = 0; c < Classes; c++) begin
      if (left[c] > LeftMax) left[c] = LeftMax;
      if (left_loose[c] > LeftMax) left_loose[c] = LeftMax;
    end
  endtask

  function automatic longint signed longest_at(longint signed t, int c);
    if ((m_pend == 2 || m_pend == 3) && t >= m_change) return m_longest[1][c];
    if (!m_valid[0]) return LeftMax;
    return m_longest[0][c];
  endfunction

  function automatic longint signed released_at(longint signed t, int c);
    if ((m_pend == 2 || m_pend == 3) && t >= m_change) return m_released[1][c];
    if (!m_valid[0]) return LeftMax;
    return m_released[0][c];
  endfunction

  // A class that is not gated still sees the hold while the list is enabled
  function automatic longint signed ungated_released_at(longint signed t);
    bit free;
    if ((m_pend == 2 || m_pend == 3) && t >= m_change) free = m_hold_free[1];
    else free = !m_valid[0] || m_hold_free[0];
    return (gate_cfg.gate_enabled && !free) ? 0 : LeftMax;
  endfunction

  function automatic longint signed extra_of(int c);
    longint signed value;
    if (!m_gates[1][0][c]) return 0;
    value = m_end[1][0] + m_close[1][0][c];
    return value > LeftMax ? LeftMax : value;
  endfunction

  // Icarus runs a shorter sequence, see the test list at the end
  bit short_run = 1'b0;

  // CHECKS ON EVERY CYCLE
  // A cancel in cycle x reaches the outputs in cycle x + CancelLatency, like a swap.
  localparam longint unsigned CancelLatency = 5;
  longint unsigned cancel_cycle = 0;
  logic check_time = 1'b1;
  logic check_gates = 1'b0;
  longint unsigned time_checks = 0;
  longint unsigned invalid_checks = 0;
  longint unsigned gate_checks = 0;
  longint unsigned steps_seen = 0;
  longint unsigned adjusts_seen = 0;
  longint signed loose_until = 0;  // earlier instants accept closed gates (resync)
  // A step that lands less than 1,024 ns before the change swaps at once, so from its landing
  // point the windows of either list are accepted until the change time.
  longint signed leap_from = 64'sh7FFF_FFFF_FFFF_FFFF;
  logic [7:0] expected_open_hist[History];
  bit open_known_hist[History];

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $display("ERROR too many errors");
      $fatal(1);
    end
  endtask

  function automatic bit class_gated(int c);
    class_cfg_t cfg;
    cfg = class_cfg[c];
    return gate_cfg.gate_enabled && (cfg.mode == ModeCqf || cfg.mode == ModeGated
                                     || cfg.mode == ModeGatedCbs);
  endfunction

  // The enable reaches the outputs over a few cycles, which are not checked.
  int   settle = 0;
  logic enabled_seen = 1'b0;

  // step_o is high in the cycle after a step while gating is enabled, and is then held for 15
  // more cycles while gating stays enabled.
  int unsigned step_model = 0;

  // Sampled just before the rising edge that ends cycle c, with cycle still equal to c.
  always @(posedge clk) begin
    if (!rst_n || !hist_en[(cycle-1)%History]) step_model = 0;
    else if (is_step(cycle - 2) || is_adjust(cycle - 2)) step_model = 15;
    else if (step_model != 0) step_model--;
    hist_en[cycle%History] = gate_cfg.gate_enabled;
    if (gate_cfg.gate_enabled != enabled_seen) settle = 0;
    else if (settle < 1000) settle++;
    enabled_seen = gate_cfg.gate_enabled;
    open_known_hist[cycle%History] = 1'b0;
    locked_hist[cycle%History] = gate_status.list_locked;
    change_final = locked_hist[(cycle-LockToFinal)%History];
    if (rst_n && since_reset > 20 && check_time) begin
      longint unsigned expected;
      bit expected_step;
      expected = instant_of(cycle, TimeLatency);
      if (u_dut.time_valid !== hist_valid[(cycle-TimeLatency)%History]) begin
        fail($sformatf("time valid %0b, expected %0b", u_dut.time_valid,
                       hist_valid[(cycle-TimeLatency)%History]));
      end else if (u_dut.time_valid && u_dut.time_ns !== expected) begin
        fail($sformatf("instant %0d, expected %0d", u_dut.time_ns, expected));
      end
      if (!u_dut.time_valid) invalid_checks++;
      time_checks++;
      expected_step = step_model != 0
          || ((is_step(cycle - 1) || is_adjust(cycle - 1)) && gate_cfg.gate_enabled);
      if (step !== expected_step) begin
        fail($sformatf("step_o %0b, expected %0b", step, expected_step));
      end
      if (step) steps_seen++;
      if (is_adjust(cycle - 1) && gate_cfg.gate_enabled) adjusts_seen++;
    end
    if (rst_n && since_reset > 40 && check_gates && settle > 20) begin
      longint signed t;
      logic [7:0] open;
      bit hold_exp;
      bit loose;
      t = longint'(instant_of(cycle, GateLatency));
      loose = t < loose_until;
      if (cancel_cycle != 0 && cycle >= cancel_cycle + CancelLatency) begin
        m_pend = 0;
        cancel_cycle = 0;
      end
      if (gate_cfg.gate_enabled) begin
        model_at(t, open, hold_exp);
      end else begin
        open = 8'hFF;
        hold_exp = 1'b0;
        for (int c = 0; c < Classes; c++) begin
          left[c] = LeftMax;
          left_loose[c] = LeftMax;
        end
      end
      for (int c = 0; c < Classes; c++) begin
        gate_info_t info;
        bit exp_open;
        longint signed exp_left;
        bit closed_ok;
        bit new_windows;
        info = gate_info[c];
        exp_open = !class_gated(c) || open[c];
        exp_left = !class_gated(c) ? LeftMax : open[c] ? left[c] : 0;
        closed_ok = loose && class_gated(c) && !info.open && info.time_left == 0;
        new_windows = class_gated(c) && t >= leap_from && t < m_change
                      && longint'(info.longest) == m_longest[1][c]
                      && longint'(info.released) == m_released[1][c];
        if (!new_windows
            && longint'(info.longest) != (class_gated(c) ? longest_at(t, c) : LeftMax)) begin
          fail($sformatf("class %0d at instant %0d: longest window %0d, expected %0d", c, t,
                         info.longest, class_gated(c) ? longest_at(t, c) : LeftMax));
        end
        if (!new_windows
            && longint'(info.released) != (class_gated(c) ? released_at(t, c) : ungated_released_at(t))) begin
          fail($sformatf("class %0d at instant %0d: released window %0d, expected %0d", c, t,
                         info.released, class_gated(c) ? released_at(t, c) : ungated_released_at(t)));
        end
        if (int'(info.frac_tenths) != ((class_gated(c) && info.open) ? tenths_of(cycle, GateLatency) : 0)
            || longint'(info.tenths_left) != longint'(info.time_left) * 10 - longint'(info.frac_tenths)) begin
          fail($sformatf("class %0d at instant %0d: %0d tenths and %0d tenths left, expected %0d tenths",
                         c, t, info.frac_tenths, info.tenths_left, tenths_of(cycle, GateLatency)));
        end
        if (!closed_ok) begin
          if (info.open !== exp_open) begin
            fail($sformatf(
                 "class %0d at instant %0d: open %0b, expected %0b", c, t, info.open, exp_open));
          end else if (longint'(info.time_left) != exp_left
                       && !((m_pend == 1 || m_pend == 3) && class_gated(
                  c
              ) && open[c] && longint'(info.time_left) == left_loose[c])) begin
            fail($sformatf(
                 "class %0d at instant %0d: time left %0d, expected %0d (loose %0d)",
                 c,
                 t,
                 info.time_left,
                 exp_left,
                 left_loose[c]
                 ));
          end
        end
      end
      if (!loose && hold !== hold_exp && gate_cfg.gate_enabled) begin
        fail($sformatf("hold_o %0b at instant %0d, expected %0b", hold, t, hold_exp));
      end
      expected_open_hist[cycle%History] = open;
      open_known_hist[cycle%History] = !loose;
      if (open_known_hist[(cycle-12)%History] && gate_cfg.gate_enabled && settle > 40) begin
        for (int c = 0; c < Classes; c++) begin
          if (class_gated(c) && gate_now[c] !== expected_open_hist[(cycle-12)%History][c]) begin
            fail($sformatf("gate_now class %0d is %0b", c, gate_now[c]));
          end
        end
      end
      gate_checks++;
    end
  end

  // DISABLED GATES FROM RESET
  // Checked from the first cycle after reset, once the disable has been registered.
  logic disabled_before = 1'b1;
  longint unsigned disabled_checks = 0;

  always @(posedge clk) begin
    if (rst_n && disabled_before && !gate_cfg.gate_enabled) begin
      for (int c = 0; c < Classes; c++) begin
        gate_info_t info;
        info = gate_info[c];
        if (info.open !== 1'b1 || longint'(info.time_left) != LeftMax) begin
          fail($sformatf("class %0d with gating disabled: open %0b, time left %0d", c, info.open,
                         info.time_left));
        end
      end
      if (gate_now !== '1 || hold !== 1'b0 || step !== 1'b0) begin
        fail($sformatf("gating disabled: gate_now %b, hold_o %0b, step_o %0b", gate_now, hold, step
             ));
      end
      disabled_checks++;
    end
    disabled_before = !rst_n || !gate_cfg.gate_enabled;
  end

  // SWAP INSTANT
  // A list swaps on a valid time at or past its change time, never on a sample of a multiply. A
  // swap owed to a step may come up to 1,024 ns before the change time, because the resync that
  // follows keeps the gates closed until then.
  always @(posedge clk) begin
    if (rst_n && u_dut.exec_swap
        && (!u_dut.time_valid || (u_dut.time_ns < u_dut.pend_time
                                  && !(u_dut.exec_leap
                                       && u_dut.pend_time - u_dut.time_ns < 64'd1024)))) begin
      fail($sformatf("swap at instant %0d (valid %0b) before the change time %0d",
                     u_dut.time_ns, u_dut.time_valid, u_dut.pend_time));
    end
  end

  // LIST WINDOW
  task automatic list_access(input bit write, input bit oper, input int unsigned index,
                             input bit word, input logic [31:0] wdata, output bit error,
                             output logic [31:0] rdata);
    int unsigned waited;
    @(negedge clk);
    list_req.valid = 1'b1;
    list_req.write = write;
    list_req.oper = oper;
    list_req.index = ListIndexWidth'(index);
    list_req.word = word;
    list_req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > 200) begin
        fail("list window never answered");
        $fatal(1);
      end
    end while (!list_rsp.done);
    error = list_rsp.error;
    rdata = list_rsp.rdata;
    @(negedge clk);
    list_req = '0;
  endtask

  task automatic write_entry(input int unsigned index, input logic [7:0] gates,
                             input logic [1:0] op, input logic [31:0] interval);
    bit error;
    logic [31:0] rdata;
    list_access(1'b1, 1'b0, index, 1'b0, {22'd0, op, gates}, error, rdata);
    if (error) fail($sformatf("admin write of entry %0d refused", index));
    list_access(1'b1, 1'b0, index, 1'b1, interval, error, rdata);
    if (error) fail($sformatf("admin interval write of entry %0d refused", index));
  endtask

  task automatic expect_access(input bit write, input bit oper, input int unsigned index,
                               input bit word, input logic [31:0] wdata, input bit error_exp,
                               input logic [31:0] rdata_exp, input string what);
    bit error;
    logic [31:0] rdata;
    list_access(write, oper, index, word, wdata, error, rdata);
    if (error !== error_exp) fail($sformatf("%s: error %0b, expected %0b", what, error, error_exp));
    if (!write && !error && rdata !== rdata_exp) begin
      fail($sformatf("%s: read %h, expected %h", what, rdata, rdata_exp));
    end
  endtask

  // OUTPUT CHECKS FOR A FIXED STATE
  task automatic expect_static(input logic [7:0] states, input string what);
    for (int c = 0; c < Classes; c++) begin
      bit open;
      gate_info_t info;
      info = gate_info[c];
      open = !class_gated(c) || states[c];
      if (info.open !== open) begin
        fail($sformatf("%s: class %0d open %0b, expected %0b", what, c, info.open, open));
      end
      if (info.time_left !== (open ? TimeLeftMax : '0)) begin
        fail($sformatf("%s: class %0d time left %0d", what, c, info.time_left));
      end
      if (gate_now[c] !== open) begin
        fail($sformatf("%s: class %0d gate_now %0b, expected %0b", what, c, gate_now[c], open));
      end
    end
    if (hold !== 1'b0) fail($sformatf("%s: hold_o set", what));
  endtask

  function automatic class_mode_e mode_of(int m);
    case (m)
      0: return ModeStrict;
      1: return ModeCbs;
      2: return ModeCqf;
      3: return ModeGated;
      default: return ModeGatedCbs;
    endcase
  endfunction

  // TESTS
  task automatic test_reset_state();
    $display("test: reset state");
    repeat (30) @(negedge clk);
    expect_static(8'hFF, "reset");
    if (gate_status.gate_enabled || gate_status.config_pending || gate_status.list_locked) begin
      fail("status not idle after reset");
    end
  endtask

  task automatic test_steps();
    $display("test: time steps");
    @(negedge clk);
    pending_jump = -1000;
    repeat (20) @(negedge clk);
    pending_jump = 8;  // 11.2 ns in total: not a step
    repeat (20) @(negedge clk);
    pending_jump = 9;  // about 12.2 ns: a step
    repeat (20) @(negedge clk);
    pending_jump = -1;  // about 2.2 ns: not a step
    repeat (20) @(negedge clk);
    pending_jump = -4;  // backward
    repeat (20) @(negedge clk);
    now_ns = now_ns + 64'd3_000_000_000;  // seconds carry
    repeat (20) @(negedge clk);

    // SECOND BOUNDARIES
    // Set at a rising edge, so that the next falling edge advances from the value set here.
    @(posedge clk);
    now_ns = next_second(now_ns) - 10;  // then carried into the next second: no step
    repeat (20) @(posedge clk);
    now_ns = next_second(now_ns) - 40;
    repeat (12) @(posedge clk);
    pending_jump = 9;  // about 12.2 ns across the boundary: a step
    repeat (20) @(posedge clk);
    now_ns = next_second(now_ns) - 40;
    repeat (13) @(posedge clk);
    pending_jump = -5;  // back across the boundary: a step
    repeat (20) @(posedge clk);
    pending_jump = 1_000_000_000;  // the seconds field alone advances: a step
    repeat (20) @(posedge clk);
  endtask

  function automatic longint unsigned next_second(longint unsigned ns);
    return (ns / 64'd1_000_000_000 + 1) * 64'd1_000_000_000;
  endfunction

  task automatic test_list_window();
    $display("test: list window");
    write_entry(0, 8'hA5, 2'd1, 32'd1000);
    write_entry(1023, 8'h3C, 2'd2, 32'd32);
    write_entry(512, 8'h01, 2'd0, 32'hFFFF_FFFF);
    expect_access(1'b0, 1'b0, 0, 1'b0, 0, 1'b0, 32'h1A5, "read entry 0 ctrl");
    expect_access(1'b0, 1'b0, 0, 1'b1, 0, 1'b0, 32'd1000, "read entry 0 interval");
    expect_access(1'b0, 1'b0, 1023, 1'b0, 0, 1'b0, 32'h23C, "read entry 1023 ctrl");
    expect_access(1'b0, 1'b0, 1023, 1'b1, 0, 1'b0, 32'd32, "read entry 1023 interval");
    expect_access(1'b0, 1'b0, 512, 1'b1, 0, 1'b0, 32'hFFFF_FFFF, "read entry 512 interval");
    expect_access(1'b1, 1'b0, 0, 1'b1, 31, 1'b1, 0, "interval 31 refused");
    expect_access(1'b1, 1'b0, 0, 1'b0, 32'h3FF, 1'b1, 0, "operation 3 refused");
    expect_access(1'b1, 1'b1, 0, 1'b0, 32'h0FF, 1'b1, 0, "operational write refused");
    expect_access(1'b0, 1'b0, 0, 1'b1, 0, 1'b0, 32'd1000, "entry 0 interval kept");
    expect_access(1'b0, 1'b0, 0, 1'b0, 0, 1'b0, 32'h1A5, "entry 0 ctrl kept");
    expect_access(1'b1, 1'b0, 0, 1'b1, 32, 1'b0, 0, "interval 32 accepted");
    expect_access(1'b0, 1'b0, 0, 1'b1, 0, 1'b0, 32'd32, "entry 0 interval updated");
    expect_access(1'b0, 1'b0, 0, 1'b0, 0, 1'b0, 32'h1A5, "entry 0 ctrl after interval write");
  endtask

  task automatic test_modes();
    $display("test: modes with no list installed");
    for (int c = 0; c < Classes; c++) begin
      class_cfg_t cfg;
      cfg = class_cfg[c];
      cfg.mode = mode_of(c % 5);
      class_cfg[c] = cfg;
    end
    gate_cfg.admin_gate_states = 8'h5A;
    @(negedge clk);
    gate_cfg.gate_enabled = 1'b1;
    repeat (40) @(negedge clk);
    expect_static(8'h5A, "enabled, no list");
    gate_cfg.admin_gate_states = 8'hFF;  // sampled only at enable
    repeat (40) @(negedge clk);
    expect_static(8'h5A, "admin states changed after enable");
    for (int i = 0; i < 6; i++) begin
      pending_jump = (i % 2 == 0) ? 100 : -7 - i;
      repeat (40) @(negedge clk);
    end
    pending_jump = 8;
    repeat (40) @(negedge clk);
    gate_cfg.gate_enabled = 1'b0;
    repeat (40) @(negedge clk);
    expect_static(8'hFF, "disabled again");
  endtask

  // LIST CHANGES
  longint signed last_change_time = 0;
  int            expected_errors = 0;
  longint signed compile_cycles = 0;
  longint signed copy_cycles = 0;
  longint unsigned release_seen = 0;

  function automatic longint signed now_instant();
    return longint'(instant_of(cycle, GateLatency));
  endfunction

  task automatic set_admin(input int len, input longint signed cycle_ns,
                           input longint signed ext_ns, input longint signed base);
    gate_cfg.admin_list_len   = ListLenWidth'(len);
    gate_cfg.admin_cycle_time = 32'(cycle_ns);
    gate_cfg.admin_cycle_ext  = 32'(ext_ns);
    gate_cfg.admin_base_sec   = PtpSecWidth'(base / 1_000_000_000);
    gate_cfg.admin_base_nsec  = PtpNsecWidth'(base % 1_000_000_000);
  endtask

  task automatic write_list(input int len);
    for (int i = 0; i < len; i++) begin
      write_entry(i, adm_gates[i], adm_op[i], 32'(adm_interval[i]));
    end
  endtask

  // Requests the change with the admin values in force and learns the change time when the
  // engine publishes it. The time is checked against the change rules before the model uses it.
  task automatic request_change(input bit expect_error);
    longint signed request_at;
    longint signed base;
    longint signed cycle_ns;
    int waited;
    base = longint'(gate_cfg.admin_base_sec) * 1_000_000_000 + longint'(gate_cfg.admin_base_nsec);
    cycle_ns = longint'(gate_cfg.admin_cycle_time);
    compile_slot(1, base, cycle_ns, longint'(gate_cfg.admin_cycle_ext),
                 int'(gate_cfg.admin_list_len));
    @(negedge clk);
    config_change = 1'b1;
    request_at = now_instant();
    m_pend = 1;
    @(negedge clk);
    config_change = 1'b0;
    waited = 0;
    while (longint'(gate_status.config_change_time) == last_change_time
           || !gate_status.config_pending) begin
      @(negedge clk);
      waited++;
      if (waited > 40000) begin
        fail("change time never published");
        $fatal(1);
      end
    end
    compile_cycles = waited;
    m_change = longint'(gate_status.config_change_time);
    m_pend = 3;
    repeat (30) @(negedge clk);
    last_change_time = m_change;
    if (m_change < base || (m_change - base) % cycle_ns != 0) begin
      fail($sformatf("change time %0d not base %0d plus whole cycles", m_change, base));
    end
    if (m_change < request_at + 16544) begin
      fail($sformatf("change time %0d earlier than the frame margin after %0d", m_change, request_at
           ));
    end
    if (m_change != base && m_change - cycle_ns >= now_instant() + 18592 + 1000) begin
      fail($sformatf("change time %0d moved further than needed", m_change));
    end
    if (expect_error) expected_errors++;
    if (int'(gate_status.config_change_error) != expected_errors) begin
      fail($sformatf(
           "change errors %0d, expected %0d", gate_status.config_change_error, expected_errors));
    end
    m_pend = 2;
    $display("  change requested at %0d, change time %0d, published after %0d cycles", request_at,
             m_change, waited);
  endtask

  task automatic commit_model();
    m_valid[0] = 1'b1;
    m_base[0]  = m_base[1];
    m_cycle[0] = m_cycle[1];
    m_ext[0]   = m_ext[1];
    m_len[0]   = m_len[1];
    m_eff[0]   = m_eff[1];
    for (int c = 0; c < Classes; c++) begin
      m_longest[0][c]  = m_longest[1][c];
      m_released[0][c] = m_released[1][c];
    end
    m_hold_free[0] = m_hold_free[1];
    for (int i = 0; i < m_eff[1]; i++) begin
      m_start[0][i] = m_start[1][i];
      m_end[0][i]   = m_end[1][i];
      m_gates[0][i] = m_gates[1][i];
      m_hold[0][i]  = m_hold[1][i];
      for (int c = 0; c < Classes; c++) m_close[0][i][c] = m_close[1][i][c];
    end
    m_pend = 0;
  endtask

  // Waits for the swap and the copy-back, then checks the lock and both banks.
  task automatic wait_change_done(input int readback);
    int waited;
    longint unsigned swap_cycle;
    longint unsigned first_new;
    bit timed;
    waited = 0;
    while (!gate_status.list_locked) begin
      @(negedge clk);
      if (++waited > 2_000_000) begin
        fail("swap never began");
        $fatal(1);
      end
    end
    if (waited > 0 && now_instant() > m_change) fail("swap began after the change time");
    swap_cycle = cycle;
    // The release cycle is checked when the first cycle of the new list is seen here
    timed = now_instant() < m_change;
    first_new = 0;
    waited = 0;
    while (!list_change_done) begin
      @(posedge clk);
      #1;
      if (first_new == 0 && now_instant() >= m_change) first_new = cycle;
      if (++waited > 2_000_000) begin
        fail("copy-back never finished");
        $fatal(1);
      end
    end
    copy_cycles = longint'(cycle - swap_cycle);
    release_seen = cycle;
    if (timed && cycle != first_new + 4 * m_len[1] + ReleaseSlack) begin
      fail($sformatf("lock released in cycle %0d, expected %0d", cycle,
                     first_new + 4 * m_len[1] + ReleaseSlack));
    end
    @(negedge clk);
    check_after_change(readback);
  endtask

  // Checks the unlocked state, the operational values and both banks.
  task automatic check_after_change(input int readback);
    if (gate_status.list_locked || gate_status.config_pending)
      fail("still locked after the change");
    commit_model();
    if (gate_status.oper_list_len != ListLenWidth'(m_len[0])) fail("OPER_LIST_LEN wrong");
    if (longint'(gate_status.oper_cycle_time) != m_cycle[0]) fail("OPER_CYCLE_TIME wrong");
    for (int k = 0; k < readback; k++) begin
      int i;
      i = (readback >= m_len[0]) ? k : (k * 37) % m_len[0];
      if (i >= m_len[0]) break;
      expect_access(1'b0, 1'b1, i, 1'b0, 0, 1'b0, {22'd0, adm_op[i], adm_gates[i]}, "oper ctrl");
      expect_access(1'b0, 1'b1, i, 1'b1, 0, 1'b0, 32'(adm_interval[i]), "oper interval");
      expect_access(1'b0, 1'b0, i, 1'b0, 0, 1'b0, {22'd0, adm_op[i], adm_gates[i]}, "admin ctrl");
      expect_access(1'b0, 1'b0, i, 1'b1, 0, 1'b0, 32'(adm_interval[i]), "admin interval");
    end
  endtask

  // Waits for the end of the copy-back of a pending change, checks the state after it and lets the
  // new list run. With new_from given, the release cycle is checked against the first cycle whose
  // instant is at or after it.
  task automatic finish_change(input string what, input int readback, input longint signed run,
                               input longint signed new_from = -1);
    longint unsigned first_new;
    int waited;
    first_new = 0;
    waited = 0;
    while (!list_change_done) begin
      @(negedge clk);
      if (new_from >= 0 && first_new == 0 && now_instant() >= new_from) first_new = cycle;
      if (++waited > 200_000) begin
        fail($sformatf("%s: the copy-back never finished", what));
        $fatal(1);
      end
    end
    if (new_from >= 0 && cycle != first_new + 4 * m_len[1] + ReleaseSlack) begin
      fail($sformatf("%s: lock released in cycle %0d, expected %0d", what, cycle,
                     first_new + 4 * m_len[1] + ReleaseSlack));
    end
    @(negedge clk);
    check_after_change(readback);
    run_ns(run);
    loose_until = 0;
  endtask

  task automatic run_ns(input longint signed ns);
    longint signed stop_at;
    stop_at = now_instant() + ns;
    while (now_instant() < stop_at) @(negedge clk);
  endtask

  task automatic jump(input longint signed ns);
    @(negedge clk);
    pending_jump = ns;
    @(negedge clk);
    loose_until = now_instant() + 40 + 1024 + 400 + (ns < 0 ? 0 : ns);
  endtask

  task automatic set_entry(input int i, input logic [7:0] gates, input logic [1:0] op,
                           input longint signed interval);
    adm_gates[i] = gates;
    adm_op[i] = op;
    adm_interval[i] = interval;
  endtask

  task automatic test_single_entry();
    $display("test: list of one entry");
    for (int c = 0; c < Classes; c++) begin
      class_cfg_t cfg;
      cfg = class_cfg[c];
      cfg.mode = (c == 0) ? ModeStrict : (c == 1) ? ModeCbs : (c == 2) ? ModeCqf : ModeGated;
      class_cfg[c] = cfg;
    end
    gate_cfg.admin_gate_states = 8'hC3;
    @(negedge clk);
    gate_cfg.gate_enabled = 1'b1;
    m_initial = 8'hC3;
    m_valid[0] = 1'b0;
    m_pend = 0;
    check_gates = 1'b1;
    repeat (50) @(negedge clk);
    set_entry(0, 8'h0F, 2'd1, 1000);
    write_list(1);
    set_admin(1, 5000, 0, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(1);
    run_ns(20_000);
  endtask

  task automatic test_multi_entry();
    $display("test: four entries with hold and release");
    set_entry(0, 8'h81, 2'd1, 2000);
    set_entry(1, 8'h7E, 2'd0, 3000);
    set_entry(2, 8'hFF, 2'd2, 500);
    set_entry(3, 8'h00, 2'd0, 4500);
    write_list(4);
    set_admin(4, 10_000, 0, now_instant() + 40_003);
    request_change(1'b0);
    run_ns(10_000);
    wait_change_done(4);
    run_ns(35_000);
  endtask

  task automatic test_base_in_past();
    $display("test: base time 100 cycles in the past, with an extension");
    set_entry(0, 8'hF0, 2'd0, 4000);
    set_entry(1, 8'h0F, 2'd1, 3000);
    set_entry(2, 8'hAA, 2'd2, 3000);
    write_list(3);
    set_admin(3, 10_000, 3_000, now_instant() - 1_000_000 - 123);
    request_change(1'b1);
    wait_change_done(3);
    run_ns(30_000);
  endtask

  task automatic test_change_in_extension();
    longint signed start;
    $display("test: change inside the cycle-time extension");
    // a cycle start of the running list comfortably after the compile
    start = m_base[0] +
        (floor_div(now_instant() + 60_000 - m_base[0], m_cycle[0]) + 1) * m_cycle[0];
    set_entry(0, 8'h3C, 2'd0, 2500);
    set_entry(1, 8'hC3, 2'd0, 2500);
    write_list(2);
    set_admin(2, 5_000, 0, start + 10_000 + 1_500);
    request_change(1'b0);
    wait_change_done(2);
    run_ns(20_000);
  endtask

  // The earliest change time is the end of the compile and change time calculation plus 18,592 ns.
  // A base time well before it moves by whole cycles, one well after it is kept.
  task automatic test_compile_boundary();
    longint signed base;
    $display("test: base time just inside and outside the compile time");
    for (int i = 0; i < 16; i++) begin
      set_entry(i, 8'(i * 17), 2'd0, 600);
    end
    write_list(16);
    base = now_instant() + 17_000;
    set_admin(16, 10_000, 0, base);
    request_change(1'b0);
    if (m_change == base) fail("base time inside the compile time was not moved");
    wait_change_done(16);
    run_ns(5_000);
    base = now_instant() + 23_000;
    set_admin(16, 10_000, 0, base);
    request_change(1'b0);
    if (m_change != base) fail("base time outside the compile time was moved");
    wait_change_done(16);
    run_ns(5_000);
  endtask

  task automatic test_steps_running();
    $display("test: time steps while a list runs");
    jump(-1000);
    run_ns(5_000);
    jump(5_000);
    run_ns(5_000);
    jump(-7_777);
    run_ns(20_000);
    loose_until = 0;
  endtask

  // TIME ADJUSTMENTS
  // Changes of 209,460 and 209,971 units are advances, one unit further out they are adjustments,
  // within a second and across a second boundary. With no list installed the gates stay static,
  // so only step_o is judged.
  localparam int AdjustCases = 8;

  function automatic longint signed adjust_change(int i);
    case (i)
      0: return 209_971;
      1: return 209_972;
      2: return 209_460;
      3: return 209_459;
      4: return 0;
      5: return 734_003;
      6: return 209_716;
      default: return 209_715;
    endcase
  endfunction

  task automatic test_adjustments();
    longint unsigned boundary;
    $display("test: time adjustments below the step threshold");
    gate_cfg.admin_gate_states = 8'h3C;
    @(negedge clk);
    gate_cfg.gate_enabled = 1'b1;
    repeat (40) @(negedge clk);
    for (int i = 0; i < AdjustCases; i++) begin
      pending_change = adjust_change(i);
      repeat (30) @(negedge clk);
    end

    // SECOND BOUNDARY
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      now_ns = next_second(now_ns) - 40;
      boundary = next_second(now_ns);
      while (now_ns < boundary - 3) @(posedge clk);
      pending_change = adjust_change(i);
      repeat (30) @(negedge clk);
      if (now_ns < boundary) fail("adjustment case did not cross the second boundary");
    end

    gate_cfg.gate_enabled = 1'b0;
    repeat (40) @(negedge clk);
  endtask

  // The gates follow an adjustment without a resync, so no sample is loose here.
  task automatic test_adjustments_running();
    longint unsigned adjusts_before;
    $display("test: time adjustments while a list runs");
    for (int i = 0; i < AdjustCases; i++) begin
      adjusts_before = adjusts_seen;
      pending_change = adjust_change(i);
      run_ns(1_000);
      if ((adjusts_seen != adjusts_before) != (i == 1 || i == 3 || i == 4 || i == 5)) begin
        fail($sformatf("change of %0d units classed wrongly", adjust_change(i)));
      end
    end
  endtask

  // All 65,536 values of ptp_frac_i, each judged on the fraction of its gated open classes
  task automatic test_fraction_sweep();
    int unsigned values[4] = '{6554, 19661, 39322, 52429};
    $display("test: fraction of the instant for every ptp_frac_i");
    if (short_run) begin
      foreach (values[i]) begin
        @(posedge clk);
        now_frac = (values[i] + 65_536 - 13_107) % 65_536;
        sweep = 1'b1;
        repeat (40) @(negedge clk);
        sweep = 1'b0;
      end
      return;
    end
    sweep = 1'b1;
    repeat (65_536 + 40) @(negedge clk);
    sweep = 1'b0;
  endtask

  task automatic test_cut_entry(input longint signed cut_ns);
    $display("test: last entry cut to %0d ns", cut_ns);
    for (int i = 0; i < 4; i++) begin
      set_entry(i, 8'(8'h11 << i) | 8'h80, 2'(i % 3), 1000);
    end
    write_list(4);
    set_admin(4, 3000 + cut_ns, 0, now_instant() + 45_000);
    request_change(1'b0);
    wait_change_done(4);
    run_ns(30_000);
  endtask

  task automatic test_long_entries();
    $display("test: entries of 100 us to 1 ms");
    set_entry(0, 8'hF0, 2'd1, 100_000);
    set_entry(1, 8'h0F, 2'd2, 1_000_000);
    set_entry(2, 8'hFF, 2'd0, 250_000);
    write_list(3);
    set_admin(3, 1_350_000, 0, now_instant() + 50_000);
    request_change(1'b0);
    wait_change_done(3);
    run_ns(1_500_000);
  endtask

  // Each step lands well inside an entry, so the gates open again one cycle after the resync and
  // the time left right after it shows whether the entry end was placed from the right position.
  task automatic test_steps_long_entries();
    $display("test: time steps into the middle of long entries");
    set_entry(0, 8'hF0, 2'd1, 20_000);
    set_entry(1, 8'h0F, 2'd2, 20_000);
    set_entry(2, 8'h3C, 2'd0, 20_000);
    write_list(3);
    set_admin(3, 60_000, 0, now_instant() + 50_000);
    request_change(1'b0);
    wait_change_done(3);
    run_ns(5_000);
    jump(3_000);
    run_ns(10_000);
    jump(-20_000);
    run_ns(10_000);
    jump(150_000);
    run_ns(10_000);
    jump(-2_500);
    run_ns(10_000);
    loose_until = 0;
  endtask

  // STEPS BEFORE A SECONDS ROLLOVER
  // Each step lands 1 to 60 cycles before a second boundary, so that the seconds roll over while
  // the time base multiplies or just after it. The time is set at a rising edge, a settling time
  // of whole 16 ns groups before the step, so that the step is exactly the jump given. A change
  // pending past every time reached here must not swap.
  localparam int unsigned SettleGroups = 100;  // 5 cycles and 16 ns each
  localparam int unsigned AfterStepCycles = 600;
  localparam longint signed LooseNs = 90 + 1500;  // first instant after the step, then 1.5 us
  localparam int unsigned RolloverKinds = 5;

  longint unsigned rollover_cases = 0;

  function automatic longint signed rollover_jump(int kind);
    case (kind)
      0: return -64'sd1_000_000_000;
      1: return -64'sd250_000_000;
      2: return 64'sd2_000_000_000;
      3: return 64'sd2_750_000_000;
      default: return 64'sd1_000_000_000;
    endcase
  endfunction

  task automatic step_before_rollover(input longint signed jump_ns, input int unsigned lead,
                                      input longint unsigned boundary);
    longint signed target;
    target = longint'(boundary) - (longint'(lead + 1) * 16 + 4) / 5;
    @(posedge clk);
    now_ns = longint'(target - jump_ns - 16 * SettleGroups);
    loose_until = longint'(now_ns) + LooseNs;
    repeat (5 * SettleGroups) @(posedge clk);
    if (longint'(now_ns) != target - jump_ns) fail("time before the step not as set");
    now_ns = longint'(target);
    loose_until = target + LooseNs;
    rollover_cases++;
    repeat (AfterStepCycles) @(posedge clk);
  endtask

  task automatic test_steps_before_rollover();
    longint unsigned boundary;
    longint unsigned invalid_before;
    int unsigned leads[4] = '{1, 48, 49, 60};
    $display("test: time steps 1 to 60 cycles before a seconds rollover");
    boundary = next_second(now_ns) + 64'd3_000_000_000;
    set_entry(0, 8'hC3, 2'd0, 7000);
    set_entry(1, 8'h3C, 2'd0, 5000);
    write_list(2);
    set_admin(2, 12_000, 0, longint'(boundary) + 1_500_000_000);
    request_change(1'b0);
    invalid_before = invalid_checks;
    for (int kind = 0; kind < RolloverKinds; kind++) begin
      if (short_run) begin
        foreach (leads[i]) step_before_rollover(rollover_jump(kind), leads[i], boundary);
      end else begin
        for (int lead = 1; lead <= 60; lead++) begin
          step_before_rollover(rollover_jump(kind), lead, boundary);
        end
      end
    end
    if (!gate_status.config_pending || gate_status.list_locked) fail("change no longer pending");
    // Every case changes the seconds by other than +1 on the step, on the settling or on both
    if (invalid_checks - invalid_before < longint'(rollover_cases) * (MultiplyCycles + 1)) begin
      fail($sformatf("only %0d samples without a valid time", invalid_checks - invalid_before));
    end

    // The pending change then swaps on time
    @(posedge clk);
    now_ns = longint'(m_change) - 40_000;
    loose_until = longint'(now_ns) + LooseNs;
    wait_change_done(2);
    run_ns(20_000);
    loose_until = 0;
  endtask

  // A compile that ends while the time base multiplies after a step waits for a valid time
  // before it takes the earliest change time, or the change time follows a partial product.
  task automatic test_change_during_multiply();
    longint signed base;
    $display("test: change time taken after the seconds multiply of a step");
    set_entry(0, 8'h3C, 2'd0, 2000);
    set_entry(1, 8'hC3, 2'd0, 3000);
    write_list(2);

    // The base time lies 5 us after the stepped time, so only a valid time moves it on
    base = now_instant() + 64'sd2_000_012_345 + 5_000;
    jump(64'sd2_000_012_345);
    repeat (2) @(negedge clk);
    set_admin(2, 5_000, 0, base);
    request_change(1'b0);
    if (m_change < now_instant() + 16_544) begin
      fail($sformatf("change time %0d inside the frame margin after the step", m_change));
    end
    wait_change_done(2);
    run_ns(20_000);
    loose_until = 0;
  endtask

  task automatic test_full_list();
    longint signed total;
    longint unsigned first_new;
    bit error;
    logic [31:0] rdata;
    $display("test: list of 1024 entries, writes during the copy-back");
    total = 0;
    for (int i = 0; i < Entries; i++) begin
      set_entry(i, 8'($urandom), 2'($urandom % 3), 32 + $urandom % 60);
      total = total + adm_interval[i];
    end
    write_list(Entries);
    set_admin(Entries, total - 10, 0, now_instant() + 300_000);
    request_change(1'b0);
    while (!gate_status.list_locked) @(negedge clk);
    if (now_instant() > m_change) fail("swap began after the change time");
    while (now_instant() < m_change) @(negedge clk);
    first_new = cycle;
    repeat (100) @(negedge clk);
    list_access(1'b1, 1'b0, 5, 1'b1, 32'd100, error, rdata);
    if (!error) fail("admin write during the copy-back accepted");
    @(negedge clk);
    config_change = 1'b1;
    @(negedge clk);
    config_change = 1'b0;
    wait_change_done(40);
    if (release_seen != first_new + 4 * Entries + ReleaseSlack) begin
      fail($sformatf("lock of the full list released in cycle %0d, expected %0d", release_seen,
                     first_new + 4 * Entries + ReleaseSlack));
    end
    repeat (20) @(negedge clk);
    if (gate_status.config_pending) fail("CONFIG_CHANGE during the copy-back was taken");
    $display("  compile and publish %0d cycles, swap to copy-back end %0d cycles", compile_cycles,
             copy_cycles);
    run_ns(2 * total + 1000);
  endtask

  task automatic test_cancel_and_replace();
    longint signed base;
    $display("test: cancel by an admin write, replace by a new request");
    set_entry(0, 8'h55, 2'd0, 600);
    set_entry(1, 8'hAA, 2'd0, 400);
    write_list(2);
    base = now_instant() + 200_000;
    set_admin(2, 1000, 0, base);
    request_change(1'b0);
    run_ns(2_000);
    // cancel
    m_pend = 3;
    write_entry(1, 8'hAB, 2'd0, 400);
    set_entry(1, 8'hAB, 2'd0, 400);
    repeat (50) @(negedge clk);
    if (gate_status.config_pending) fail("admin write did not cancel the pending change");
    m_pend = 0;
    run_ns(3_000);
    // request and replace while pending
    set_admin(2, 1000, 0, base + 7);
    request_change(1'b0);
    run_ns(2_000);
    m_pend = 3;
    set_admin(2, 1000, 0, base + 1);
    request_change(1'b0);
    wait_change_done(2);
    run_ns(10_000);
  endtask

  // LOCK RELEASE
  // The lock clears, and the completion pulse comes, in cycle S + 4 x L + 64, where S is the first
  // cycle whose gate outputs describe an instant at or after the change time.
  task automatic window_write_in(input longint unsigned at, input int unsigned index,
                                 input logic [31:0] interval, output bit error);
    while (cycle < at) @(negedge clk);
    if (cycle != at) fail("window write cycle missed");
    list_req.valid = 1'b1;
    list_req.write = 1'b1;
    list_req.oper  = 1'b0;
    list_req.index = ListIndexWidth'(index);
    list_req.word  = 1'b1;
    list_req.wdata = interval;
    do begin
      @(posedge clk);
      #1;
    end while (!list_rsp.done);
    error = list_rsp.error;
    @(negedge clk);
    list_req = '0;
  endtask

  task automatic change_with_release(input int len, input bit write_at_release,
                                     input longint signed cycle_ns = 1000,
                                     input longint signed base = 0);
    longint unsigned swap_seen;
    longint unsigned release_at;
    bit error;
    set_admin(len, cycle_ns, 0, base != 0 ? base : now_instant() + 40_000);
    request_change(1'b0);
    while (now_instant() < m_change) @(negedge clk);
    swap_seen = cycle;
    release_at = swap_seen + 4 * len + ReleaseSlack;
    while (cycle < release_at - 1) begin
      @(negedge clk);
      if (list_change_done || !gate_status.list_locked) begin
        fail($sformatf("lock released in cycle %0d, before %0d", cycle, release_at));
        break;
      end
    end
    if (write_at_release) begin
      window_write_in(release_at, 3, 32'd200, error);
      if (error) fail("admin write in the release cycle refused");
      adm_interval[3] = 200;
      if (!list_change_done && cycle == release_at) fail("no completion pulse in the release cycle");
    end else begin
      config_change = 1'b1;
      window_write_in(release_at - 1, 3, 32'd300, error);
      config_change = 1'b0;
      if (!error) fail("admin write in the cycle before the release accepted");
    end
    while (cycle <= release_at) @(negedge clk);
    check_after_change(len);
    repeat (20) @(negedge clk);
    if (gate_status.config_pending) fail("CONFIG_CHANGE in the cycle before the release was taken");
    run_ns(3_000);
  endtask

  task automatic test_release_cycle();
    $display("test: lock release cycle, entry 0 of the shortest interval");
    set_entry(0, 8'h81, 2'd0, MinIntervalNs);
    set_entry(1, 8'h42, 2'd0, 300);
    set_entry(2, 8'h24, 2'd1, 300);
    set_entry(3, 8'h18, 2'd2, 368);
    write_list(4);
    change_with_release(4, 1'b0);
    set_entry(0, 8'h18, 2'd2, MinIntervalNs);
    set_entry(3, 8'h81, 2'd0, 200);
    write_list(4);
    change_with_release(4, 1'b1);
  endtask

  // SHORT LIST AFTER A FULL ONE
  // The first four entries of a running 1,024-entry list become a list of their own, with the
  // change inside a cycle of the long list. The lock release counts the four entries only.
  task automatic test_short_after_full();
    localparam longint signed CycleNs = 200_000;
    $display("test: four entries after a list of 1024, lock release cycle");
    for (int i = 0; i < Entries; i++) begin
      set_entry(i, (i % 2 == 0) ? 8'hFF : 8'h5A, 2'd0, (i == 0) ? 32 : (i == 3) ? 200 : 150 + i % 5);
    end
    for (int round = 0; round < 2; round++) begin
      write_list(Entries);
      set_admin(Entries, CycleNs, 0, now_instant() + 300_000);
      request_change(1'b0);
      wait_change_done(8);

      // the same list again from one of its own cycle starts
      set_admin(Entries, CycleNs, 0, m_change + CycleNs);
      request_change(1'b0);
      wait_change_done(8);
      change_with_release(4, round == 1, CycleNs);
    end
  endtask

  // CHANGE TIME OFF THE CLOCK GRID
  // Five cycles advance exactly 16 ns, so a change time 2 ns past an instant whose fraction is
  // 0.4 ns lies 1.6 ns after one sample instant and 1.6 ns before the next, at any multiple of
  // 16 ns later.
  function automatic longint signed off_grid_time(input longint signed ahead);
    return now_instant() + 2 + ahead / 16 * 16;
  endfunction

  task automatic wait_fraction_tenths(input int unsigned tenths);
    do @(negedge clk); while (tenths_of(cycle, GateLatency) != tenths);
  endtask

  task automatic test_release_off_grid();
    $display("test: lock release after a change time half a clock period off the grid");
    set_entry(0, 8'h81, 2'd0, MinIntervalNs);
    set_entry(1, 8'h42, 2'd0, 300);
    set_entry(2, 8'h24, 2'd1, 300);
    set_entry(3, 8'h18, 2'd2, 200);
    write_list(4);
    for (int round = 0; round < 2; round++) begin
      wait_fraction_tenths(4);
      change_with_release(4, round == 1, 1000, off_grid_time(40_000));
    end
  endtask

  // The four entries after two changes to the full list, as in test_short_after_full
  task automatic test_short_after_full_off_grid();
    localparam longint signed CycleNs = 200_000;
    $display("test: four entries after a list of 1024, change time off the clock grid");
    for (int i = 0; i < Entries; i++) begin
      set_entry(i, (i % 2 == 0) ? 8'hFF : 8'h5A, 2'd0, (i == 0) ? 32 : (i == 3) ? 200 : 150 + i % 5);
    end
    write_list(Entries);
    set_admin(Entries, CycleNs, 0, now_instant() + 300_000);
    request_change(1'b0);
    wait_change_done(8);
    set_admin(Entries, CycleNs, 0, m_change + CycleNs);
    request_change(1'b0);
    wait_change_done(8);
    for (int round = 0; round < 2; round++) begin
      wait_fraction_tenths(4);
      change_with_release(4, round == 1, CycleNs, off_grid_time(110_000));
    end
  endtask

  // SAME-VALUE ADMIN WRITE
  task automatic admin_strobe(input bit cancels);
    @(negedge clk);
    gate_cfg.admin_write = 1'b1;
    if (cancels) cancel_cycle = cycle;
    @(negedge clk);
    gate_cfg.admin_write = 1'b0;
  endtask

  task automatic test_same_value_cancel();
    $display("test: rewriting an admin register with its value cancels the change");
    set_entry(0, 8'h33, 2'd0, 500);
    set_entry(1, 8'hCC, 2'd0, 500);
    write_list(2);
    set_admin(2, 1000, 0, now_instant() + 100_000);
    request_change(1'b0);
    run_ns(1_000);
    admin_strobe(1'b1);
    repeat (20) @(negedge clk);
    if (gate_status.config_pending) fail("same-value admin write did not cancel the change");
    run_ns(2_000);
  endtask

  // CHANGES AND CANCELS NEAR A BOUNDARY
  // For truncation the running list has a 25 us cycle (entries of 19, 4 and 2 us) and a 3 us
  // extension. A change 18 us into a cycle cuts it inside entry 0, far enough ahead for a cancel
  // just before that cycle starts, and a change 19 us in cuts it at the end of entry 0. For
  // extension the list has a 20 us cycle (9, 8 and 3 us) and a 30 us extension, and a change 18 us
  // into a cycle extends the cycle before it. Classes 4 and 5 are open from entry 1 to the end of
  // that cycle, so a cancel is refused from the start of entry 1, 11 us before its nominal end.
  // With last_only set, entry 1 opens classes 4 and 5 and entry 2 opens classes 0, 1, 6 and 7, so
  // no gate is open across the start of entry 2 and the lock waits for that last entry. Entry 0
  // reopens classes 0 and 1 for 9 us and keeps 6 and 7 closed.
  task automatic install_boundary_list(input bit extension, input bit last_only = 1'b0);
    set_entry(0, 8'h0F, 2'd0, extension ? 9000 : 19_000);
    set_entry(1, last_only ? 8'h30 : 8'hF0, 2'd0, extension ? 8000 : 4000);
    set_entry(2, last_only ? 8'hC3 : 8'h3C, 2'd0, extension ? 3000 : 2000);
    write_list(3);
    set_admin(3, extension ? 20_000 : 25_000, extension ? 30_000 : 3_000, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(3);
    run_ns(6_000);
  endtask

  function automatic longint signed boundary_after(longint signed lead);
    return m_base[0] + (floor_div(now_instant() + lead - m_base[0], m_cycle[0]) + 1) * m_cycle[0];
  endfunction

  // Change to a list of two entries of 700 and 900 ns, with its base time at target
  task automatic change_to_short_list(input logic [7:0] first_gates, input logic [7:0] second_gates,
                                      input longint signed target);
    set_entry(0, first_gates, 2'd0, 700);
    set_entry(1, second_gates, 2'd0, 900);
    write_list(2);
    set_admin(2, 1600, 0, target);
    request_change(1'b0);
    if (m_change != target) fail("change time not the base time");
  endtask

  // A cancel_ns of 0 lets the change land. The cancel is written when the executor's instant is
  // cancel_ns before the boundary.
  task automatic change_near_boundary(input bit extension, input longint signed offset,
                                      input longint signed cancel_ns);
    longint signed boundary;
    longint signed target;
    bit refused;
    boundary = boundary_after(30_000);
    target = boundary + offset;
    refused = extension && cancel_ns != 0 && cancel_ns < 11_000;
    $display("  change %0d ns after the boundary at %0d, cancel %0d ns before", offset, boundary,
             cancel_ns);
    change_to_short_list(8'h55, 8'hAA, target);
    if (cancel_ns != 0) begin
      // The executor sees the cancel five cycles after the instant of the outputs.
      while (now_instant() + 16 + cancel_ns < boundary) @(negedge clk);
      admin_strobe(!refused);
      repeat (20) @(negedge clk);
      if (refused && !gate_status.list_locked) fail("extended cycle not locked");
      if (!refused && gate_status.config_pending) fail("cancel before the boundary not taken");
      if (!refused) begin
        run_ns(4_000);
        return;
      end
    end
    wait_change_done(2);
    run_ns(4_000);
    install_boundary_list(extension);
  endtask

  task automatic test_boundary_changes();
    $display("test: changes that extend and truncate a cycle, cancels 1 to 8 cycles before");
    install_boundary_list(1'b0);
    change_near_boundary(1'b0, 19_000, 0);
    change_near_boundary(1'b0, 18_000, 0);
    for (int k = 1; k <= 8; k++) begin
      if (!short_run || k == 1 || k == 8) change_near_boundary(1'b0, 18_000, k * 32 / 10);
    end
    install_boundary_list(1'b1);
    change_near_boundary(1'b1, 18_000, 0);
    change_near_boundary(1'b1, 18_000, 12_000);
    change_near_boundary(1'b1, 18_000, 10_000);
    for (int k = 1; k <= 8; k++) begin
      if (!short_run || k == 1 || k == 8) change_near_boundary(1'b1, 18_000, k * 32 / 10);
    end
  endtask

  // CLOSE AT THE END OF AN EXTENDED CYCLE
  // The running list has a 40 us cycle (10, 20, 5 and 5 us) and a 10 us extension, and the change
  // falls 3,295 ns after a cycle end. Class 4 is open in entries 1 to 3, class 0 in entries 2 and
  // 3, class 3 in entries 2, 3 and 0, and their gates stay open until the change. Class 2 closes at
  // the end of entry 2 and classes 1 and 7 at the end of entry 0. Entry 1 starts 33,295 ns before
  // the change, so a cancel in entry 0 is taken and one in entry 1 is refused only because class 4
  // then counts on the extension. A cancel_ns of 0 lets the change land, after a time step of
  // step_ns in entry 1 if that is not 0.
  task automatic install_extended_list();
    set_entry(0, 8'h8A, 2'd0, 10_000);
    set_entry(1, 8'h14, 2'd0, 20_000);
    set_entry(2, 8'h1D, 2'd0, 5_000);
    set_entry(3, 8'h3B, 2'd0, 5_000);
    write_list(4);
    set_admin(4, 40_000, 10_000, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(4);
    run_ns(6_000);
  endtask

  task automatic extended_close_change(input longint signed cancel_ns,
                                      input longint signed step_ns = 0);
    longint signed boundary;
    longint signed target;
    bit refused;
    boundary = boundary_after(50_000);
    target = boundary + 3_295;
    refused = cancel_ns != 0 && cancel_ns < 30_000;
    $display("  change %0d ns after the cycle end at %0d, cancel %0d ns before", target - boundary,
             boundary, cancel_ns);
    change_to_short_list(8'h55, 8'hAA, target);
    if (cancel_ns != 0) begin
      while (now_instant() + 16 + cancel_ns < boundary) @(negedge clk);
      admin_strobe(!refused);
      repeat (20) @(negedge clk);
      if (refused && !gate_status.list_locked) fail("cancel in entry 1 taken");
      if (!refused && gate_status.config_pending) fail("cancel in entry 0 refused");
    end
    if (step_ns != 0) begin
      while (now_instant() + 15_000 < boundary) @(negedge clk);
      jump(step_ns);
    end
    if (cancel_ns == 0 || refused) wait_change_done(2);
    run_ns(target - now_instant() + 4_000);
    loose_until = 0;
  endtask

  task automatic test_extended_close();
    $display("test: gates open to the end of a cycle that the change extends");
    install_extended_list();
    extended_close_change(35_000);
    extended_close_change(0);
    install_extended_list();
    extended_close_change(25_000);
    install_extended_list();
    extended_close_change(0, 2_000);
  endtask

  // STEP WHILE A CUT IS NEAR
  // The running list has a 20 us cycle (F0 then 0F, 10 us each) and the change cuts it 15 us in.
  // Gated classes 2 and 3 are open in entry 1 past the change, and class 2 stays open for the
  // 700 ns of the new entry 0, so a time left that ignores the change is 4,300 ns too long for
  // class 2 and 5,000 ns for class 3. Both steps land in entry 1, 4 us before the change, after the
  // lock has set.
  task automatic install_cut_list();
    set_entry(0, 8'hF0, 2'd0, 10_000);
    set_entry(1, 8'h0F, 2'd0, 10_000);
    write_list(2);
    set_admin(2, 20_000, 0, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(2);
    run_ns(6_000);
  endtask

  task automatic step_near_cut(input longint signed from_ns, input longint signed step_ns);
    longint signed boundary;
    longint signed target;
    boundary = boundary_after(30_000);
    target = boundary + 15_000;
    $display("  change %0d ns into the cycle at %0d, step of %0d ns %0d ns before it",
             target - boundary, boundary, step_ns, from_ns);
    change_to_short_list(8'h05, 8'hFA, target);
    while (now_instant() + from_ns < target) @(negedge clk);
    if (!gate_status.list_locked) fail("change not locked before the step");
    jump(step_ns);
    wait_change_done(2);
    run_ns(target - now_instant() + 4_000);
    loose_until = 0;
  endtask

  task automatic test_step_near_cut();
    $display("test: time steps while a change that cuts the cycle is near");
    install_cut_list();
    step_near_cut(6_000, 2_000);
    install_cut_list();
    step_near_cut(1_000, -3_000);
  endtask

  // CANCEL AROUND A SHORT FIRST ENTRY
  // The running list opens with a 62 ns entry, so the next entry is fetched within a few cycles of
  // the boundary and entry 0 ends about 19 cycles after it. The pending list would cut the cycle
  // 17,008 ns into entry 1, and the cancel reaches the executor from 8 cycles before the boundary
  // to 24 cycles after it, past the prefetch and the end of entry 0.
  task automatic install_short_entry_list();
    set_entry(0, 8'hFF, 2'd0, 62);
    set_entry(1, 8'hFB, 2'd0, 20_000 - 62);
    write_list(2);
    set_admin(2, 20_000, 0, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(2);
    run_ns(6_000);
  endtask

  task automatic cancel_near_short_entry(input int cancel_cycles);
    longint signed boundary;
    longint signed target;
    longint signed cancel_ns;
    boundary = boundary_after(30_000);
    target = boundary + 17_008;
    cancel_ns = longint'(cancel_cycles) * 32 / 10;
    $display("  change %0d ns after the boundary at %0d, cancel %0d cycles before", target - boundary,
             boundary, cancel_cycles);
    set_entry(0, 8'hFB, 2'd0, 20_000);
    write_list(1);
    set_admin(1, 20_000, 0, target);
    request_change(1'b0);
    if (m_change != target) fail("change time not the base time");
    while (now_instant() + 16 + cancel_ns < boundary) @(negedge clk);
    admin_strobe(1'b1);
    repeat (20) @(negedge clk);
    if (gate_status.config_pending) fail("cancel near a short first entry not taken");
    run_ns(target - now_instant() + 4_000);
  endtask

  task automatic test_cancel_short_entry();
    $display("test: cancels from 8 cycles before to 24 cycles after the start of a cut cycle");
    install_short_entry_list();
    for (int k = 8; k >= -24; k--) begin
      if (!short_run || k == 3 || k == -8) cancel_near_short_entry(k);
    end
  endtask

  // STROBES AROUND THE START OF THE SWAP
  // The list locks two cycles after the executor instant first reaches the lock point (16,800 ns
  // before the change time), or three cycles after it reaches the first entry with a gate open to
  // the end of a cycle that the change extends (entry 1 of the boundary list). Without such a gate
  // it locks two cycles after the instant reaches the last entry (entry 2). A
  // register strobe in the last unlocked cycle W must cancel or replace the change, and one in W + 1
  // must leave it alone. The lock point is watched 8 cycles ahead, from inputs already driven.
  task automatic wait_lock_edge(input longint signed lock_point, output longint unsigned last_unlocked);
    while (longint'(instant_of(cycle + 8, TimeLatency)) < lock_point) @(negedge clk);
    last_unlocked = cycle + 9;
  endtask

  task automatic strobe_at_lock_edge(input bit extension, input bit request, input int offset,
                                    input bit last_only = 1'b0);
    longint signed boundary;
    longint signed target;
    longint signed lock_point;
    longint unsigned last_unlocked;
    longint unsigned strobe_cycle;
    bit locked;
    boundary = boundary_after(30_000);
    target = boundary + (extension ? 18_000 : 17_008);
    lock_point = !extension ? target - 16_800 : last_only ? boundary - 3_000 : boundary - 11_000;
    $display("  %s in cycle W %0d, change %0d ns after the boundary at %0d",
             request ? "CONFIG_CHANGE" : "admin write", offset, target - boundary, boundary);
    change_to_short_list(8'h55, 8'hAA, target);
    wait_lock_edge(lock_point, last_unlocked);

    // An entry with a gate open to the nominal end is found by the first time-left stage
    if (extension && !last_only) last_unlocked++;
    strobe_cycle = longint'(last_unlocked) + longint'(offset);

    // A CONFIG_CHANGE that is taken replaces the change with one 8,000 ns later. The model keeps
    // the old change until the replacement reaches the outputs, like a cancel.
    if (request && offset <= 0) begin
      set_admin(2, 1600, 0, target + 8000);
      while (cycle < strobe_cycle) @(negedge clk);
      if (gate_status.list_locked) fail($sformatf("LIST_LOCKED 1 in cycle W %0d", offset));
      config_change = 1'b1;
      cancel_cycle = cycle;
      @(negedge clk);
      config_change = 1'b0;
      repeat (CancelLatency + 1) @(negedge clk);
      compile_slot(1, target + 8000, 1600, 0, 2);
      m_pend = 1;
      while (longint'(gate_status.config_change_time) == last_change_time
             || !gate_status.config_pending) begin
        @(negedge clk);
        if (gate_status.list_locked) begin
          fail("CONFIG_CHANGE in the last unlocked cycle did not replace the change");
          break;
        end
      end
      m_change = longint'(gate_status.config_change_time);
      m_pend = 3;
      repeat (30) @(negedge clk);
      m_pend = 2;
      last_change_time = m_change;
      if (m_change != target + 8000) fail("replacement change time not its base time");
      wait_change_done(2);
    end else begin
      while (cycle < strobe_cycle) @(negedge clk);
      if (gate_status.list_locked !== (offset > 0)) begin
        fail($sformatf("LIST_LOCKED %0b in cycle W %0d", gate_status.list_locked, offset));
      end
      locked = gate_status.list_locked;
      if (request) config_change = 1'b1;
      else gate_cfg.admin_write = 1'b1;
      if (!locked) cancel_cycle = cycle;
      @(negedge clk);
      config_change = 1'b0;
      gate_cfg.admin_write = 1'b0;
      repeat (20) @(negedge clk);
      if (!locked && (gate_status.config_pending || gate_status.list_locked)) begin
        fail("admin write in the last unlocked cycle did not cancel the change");
      end
      if (locked) wait_change_done(2);
    end
    run_ns(4_000);
    install_boundary_list(extension, last_only);
  endtask

  task automatic test_lock_edge_strobes(input bit extension, input bit last_only = 1'b0);
    $display("test: register strobes from W - 2 to W + 1 in a cycle the change %s%s",
             extension ? "extends" : "cuts", last_only ? ", locked at its last entry" : "");
    install_boundary_list(extension, last_only);
    for (int offset = -2; offset <= 1; offset++) begin
      if (!short_run || offset >= 0) strobe_at_lock_edge(extension, 1'b0, offset, last_only);
    end
    strobe_at_lock_edge(extension, 1'b1, 0, last_only);
    strobe_at_lock_edge(extension, 1'b1, 1, last_only);
  endtask

  // CHANGE ARMED AT THE NOMINAL END OF THE CYCLE IT EXTENDS
  // The running list is the boundary list with only its last entry open to the nominal end (20 us
  // cycle of 9, 8 and 3 us, 30 us extension), and the change time lies 21 us past the nominal end
  // E. Classes 6 and 7 are open in the last entry only, and classes 0 and 1 in the last entry and
  // entry 0. The request is placed so that the executor arms the change lead cycles before the
  // first cycle whose executor instant reaches E. The latency from the request to the arming is
  // taken from a change 300 us ahead that is requested in the cycle before and cancelled.
  longint unsigned request_seen = 0;
  longint unsigned arm_seen = 0;
  longint signed   end_watch = 0;
  longint unsigned end_seen = 0;

  always @(posedge clk) begin
    if (config_change) begin
      request_seen = cycle;
      arm_seen = 0;
    end
    if (u_dut.u_executor.armed_q && arm_seen == 0 && request_seen != 0) arm_seen = cycle;
    if (end_watch != 0 && end_seen == 0 && longint'(instant_of(cycle, TimeLatency)) >= end_watch)
      end_seen = cycle;
  end

  // Classes 0 and 1 stay open across the nominal end whatever the change does. They are not gated
  // at the outputs in this case, so the executor's own state is checked over the 2 us after it.
  localparam int unsigned ExecOutputLatency = 3;  // executor instant to its gate outputs
  longint signed   across_watch = 0;
  longint unsigned across_checks = 0;

  always @(posedge clk) begin
    longint signed t;
    if (across_watch != 0) begin
      t = longint'(instant_of(cycle, TimeLatency + ExecOutputLatency));
      if (t >= across_watch && t < across_watch + 2_000) begin
        for (int c = 0; c < 2; c++) begin
          if (!u_dut.u_executor.open_o[c] || u_dut.u_executor.time_left_o[c] == 0) begin
            fail($sformatf("class %0d at instant %0d past the nominal end: open %0b, time left %0d",
                           c, t, u_dut.u_executor.open_o[c], u_dut.u_executor.time_left_o[c]));
          end
        end
        across_checks++;
      end
    end
  end

  // First cycle whose executor instant is at or past t, from the regular advance of the inputs
  function automatic longint unsigned exec_cycle_at(longint signed t);
    longint unsigned ns;
    int unsigned frac;
    int unsigned ph;
    longint unsigned ahead;
    ns = now_ns;
    frac = now_frac;
    ph = phase;
    ahead = 0;
    while (longint'(ns + (longint'(frac) * 1000 + LeadMilliUnits) / (FracPerNs * 1000)) < t) begin
      frac = frac + ((ph == 4) ? 13108 : 13107);
      ph = (ph + 1) % 5;
      ns = ns + 3 + (frac >> 16);
      frac = frac & 16'hFFFF;
      ahead++;
    end
    return cycle + ahead + TimeLatency;
  endfunction

  task automatic arm_near_end(input int lead);
    longint signed boundary;
    longint signed target;
    longint unsigned latency;
    longint unsigned end_cycle;
    boundary = boundary_after(50_000);
    target = boundary + 21_000;

    // Latency of the arming, measured in the last entry of the cycle before
    while (now_instant() + 21_500 < boundary) @(negedge clk);
    change_to_short_list(8'h55, 8'hAA, boundary + 300_000);
    latency = arm_seen - request_seen;
    admin_strobe(1'b1);
    repeat (20) @(negedge clk);
    if (gate_status.config_pending || arm_seen == 0) fail("latency change not armed or not cancelled");

    // The request, so that the arming falls lead cycles before E
    set_admin(2, 1600, 0, target);
    @(negedge clk);
    #1;
    end_cycle = exec_cycle_at(boundary);
    while (cycle + 1 + latency + longint'(lead) < end_cycle) begin
      @(negedge clk);
      #1;
    end
    end_watch = boundary;
    end_seen = 0;
    across_watch = boundary;
    across_checks = 0;
    request_change(1'b0);
    if (m_change != target) fail("change time not the base time");
    while (end_seen == 0) @(negedge clk);
    end_watch = 0;
    $display("  armed %0d cycles before the cycle of the nominal end at %0d, change at %0d",
             longint'(end_seen) - longint'(arm_seen), boundary, target);
    if (longint'(end_seen) - longint'(arm_seen) != lead) begin
      fail($sformatf("change armed %0d cycles before the nominal end, planned %0d",
                     longint'(end_seen) - longint'(arm_seen), lead));
    end
    wait_change_done(2);
    across_watch = 0;
    if (across_checks < 500) begin
      fail($sformatf("only %0d instants checked past the nominal end", across_checks));
    end
    run_ns(4_000);
    install_boundary_list(1'b1, 1'b1);
  endtask

  task automatic test_arm_near_end();
    $display("test: change armed 3 to -1 cycles before the nominal end of the cycle it extends");
    install_boundary_list(1'b1, 1'b1);
    for (int lead = 3; lead >= -1; lead--) arm_near_end(lead);
  endtask

  // SECOND READING CASES
  // A change requested 2 us before a boundary of a 10 us list with a past base time lands on the
  // first boundary that leaves a frame of the largest size room to finish.
  task automatic test_change_after_long_frame();
    longint signed base;
    $display("test: change requested just after a long frame could have started");
    set_entry(0, 8'h0E, 2'd0, 2500);
    set_entry(1, 8'hF1, 2'd0, 2500);
    set_entry(2, 8'h0F, 2'd0, 2500);
    set_entry(3, 8'hF0, 2'd0, 2500);
    write_list(4);
    base = now_instant() + 2_000 - 10_000 * 50;
    set_admin(4, 10_000, 0, base);
    request_change(1'b1);
    if (m_change < now_instant() + 16_544 - 30 * 4) fail("change time inside the frame margin");
    wait_change_done(4);
    run_ns(12_000);
  endtask

  // The hold of entry 0 must not outlive its list, and a step onto a plain entry after a hold
  // entry must find the hold in force.
  task automatic test_hold_across_change_and_step();
    longint signed start;
    $display("test: hold across a list change and a time step");
    set_entry(0, 8'hFF, 2'd1, 4000);
    set_entry(1, 8'h0F, 2'd0, 4000);
    set_entry(2, 8'hF0, 2'd2, 4000);
    set_entry(3, 8'h3C, 2'd0, 4000);
    write_list(4);
    set_admin(4, 16_000, 0, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(4);
    run_ns(20_000);
    jump(3_000);
    run_ns(10_000);
    loose_until = 0;
    start = boundary_after(30_000);
    set_entry(0, 8'h55, 2'd0, 3000);
    set_entry(1, 8'hAA, 2'd0, 5000);
    write_list(2);
    set_admin(2, 8000, 0, start + 1_000);
    request_change(1'b0);
    wait_change_done(2);
    run_ns(20_000);
  endtask

  // A change set a day ahead by a time step can be replaced before its swap.
  task automatic test_replace_after_step_back();
    $display("test: pending change a day away after a step back, replaced");
    set_entry(0, 8'h96, 2'd0, 3000);
    set_entry(1, 8'h69, 2'd0, 3000);
    write_list(2);
    set_admin(2, 6000, 0, now_instant() + 1_000_000_000);
    request_change(1'b0);
    m_pend = 3;
    jump(-64'sd86_400_000_000_000);
    repeat (20) @(negedge clk);
    loose_until = now_instant() + 1_500;
    run_ns(5_000);
    loose_until = 0;
    if (!gate_status.config_pending || gate_status.list_locked) fail("change not pending and open");
    set_admin(2, 6000, 0, now_instant() + 30_000);
    request_change(1'b0);
    wait_change_done(2);
    run_ns(15_000);
  endtask

  // STEPS ACROSS A PENDING CHANGE
  // A step that lands less than 1,024 ns before the change time or past it swaps at once, and the
  // release cycle counts from the first sample after the step. Steps before the swap has begun and
  // after it, and steps within the swap or back out of it, which leave the swap at the change time.
  task automatic step_across_change(input bit in_swap, input longint signed land_ns);
    set_entry(0, 8'h5A, 2'd0, 2000);
    set_entry(1, 8'hA5, 2'd1, 3000);
    set_entry(2, 8'h0F, 2'd2, 1500);
    write_list(3);
    set_admin(3, 6500, 0, now_instant() + 60_000);
    request_change(1'b0);
    if (in_swap) begin
      while (!gate_status.list_locked) @(negedge clk);
      run_ns(2_000);
    end
    jump(m_change + land_ns - now_instant());
    finish_change($sformatf("step to %0d ns from the change", land_ns), 3, 10_000,
                  m_change - (land_ns >= -1024 ? 1024 : 0));
  endtask

  task automatic test_steps_across_change();
    $display("test: time steps across a pending change");
    step_across_change(1'b0, 2_000);
    step_across_change(1'b0, 0);
    step_across_change(1'b0, -700);
    step_across_change(1'b1, 5_000);
    step_across_change(1'b1, -900);
    step_across_change(1'b1, -12_000);
    step_across_change(1'b1, -30_000);
  endtask

  // STEP INTO AN EXTENSION
  // The long list has a 20 us cycle (8, 7 and 5 us) and a 10 us extension, and a change 6 us after
  // a cycle end extends the cycle before it. The short list has a 4 us cycle (1.5, 1.5 and 1 us)
  // with the same extension, and a change 1 us after a cycle end extends the cycle that starts
  // 12 us before it, so the extension holds two whole cycles and a half. Classes 4 and 5 are open
  // only in the last entry. land_ns is the landing point of the step from the change.
  task automatic install_extension_list(input bit short_cycle);
    set_entry(0, 8'h0F, 2'd0, short_cycle ? 1500 : 8000);
    set_entry(1, 8'hC3, 2'd0, short_cycle ? 1500 : 7000);
    set_entry(2, 8'h30, 2'd0, short_cycle ? 1000 : 5000);
    write_list(3);
    set_admin(3, short_cycle ? 4000 : 20_000, 10_000, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(3);
    run_ns(6_000);
  endtask

  task automatic step_into_extension(input bit short_cycle, input longint signed after_end,
                                     input longint signed land_ns, input bit cancel = 1'b0);
    longint signed boundary;
    install_extension_list(short_cycle);
    boundary = boundary_after(30_000);
    $display("  change %0d ns after the cycle end at %0d, step to %0d ns from it%s", after_end,
             boundary, land_ns, cancel ? ", then a cancel" : "");
    change_to_short_list(8'h55, 8'hAA, boundary + after_end);
    if (land_ns >= -1024) leap_from = m_change + land_ns - 200;
    jump(m_change + land_ns - now_instant());
    if (cancel) begin
      // The cancel meets the resync, which then places the old list again.
      admin_strobe(1'b1);
      loose_until = loose_until + 1_000;
      repeat (20) @(negedge clk);
      if (gate_status.config_pending) fail("cancel after the step not taken");
      run_ns(m_change - now_instant() + 20_000);
      loose_until = 0;
      return;
    end
    finish_change($sformatf("step to %0d ns from the change", land_ns), 3, 10_000,
                  m_change - (land_ns >= -1024 ? 1024 : 0));
    leap_from = 64'sh7FFF_FFFF_FFFF_FFFF;
  endtask

  task automatic test_step_into_extension();
    $display("test: time steps into the extension of the last cycle before a change");
    step_into_extension(1'b0, 6_000, -5_000);
    if (!short_run) step_into_extension(1'b0, 6_000, -1_500);
    step_into_extension(1'b0, 6_000, -1_200);
    step_into_extension(1'b0, 6_000, -800);
    if (!short_run) step_into_extension(1'b0, 6_000, -600);
    step_into_extension(1'b0, 6_000, -3_000, 1'b1);
    if (!short_run) step_into_extension(1'b0, 12_000, -3_000);
    if (!short_run) step_into_extension(1'b1, 1_000, -6_000);
    step_into_extension(1'b1, 1_000, -3_500);
    if (!short_run) step_into_extension(1'b1, 1_000, -1_500);
    if (!short_run) step_into_extension(1'b1, 1_000, -9_500, 1'b1);
  endtask

  task automatic test_reset_mid_schedule();
    $display("test: reset in the middle of a schedule");
    check_gates = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    gate_cfg.gate_enabled = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    m_valid[0] = 1'b0;
    m_pend = 0;
    last_change_time = 0;
    expected_errors = 0;
    repeat (30) @(negedge clk);
    expect_static(8'hFF, "after reset");
    if (gate_status.list_locked || gate_status.config_pending
        || gate_status.config_change_error != 0) begin
      fail("status not cleared by reset");
    end
    check_gates = 1'b1;
    gate_cfg.admin_gate_states = 8'h96;
    @(negedge clk);
    gate_cfg.gate_enabled = 1'b1;
    m_initial = 8'h96;
    run_ns(5_000);
  endtask

  // GATED CLASSES FOR THE CASES BELOW
  // The modes are changed with gating disabled, because the model reads them at once. An installed
  // list is placed again on the enable, so its gates may read closed for 1.5 us.
  task automatic set_gated(input logic [7:0] gated);
    gate_cfg.gate_enabled = 1'b0;
    repeat (40) @(negedge clk);
    for (int c = 0; c < Classes; c++) begin
      class_cfg_t cfg;
      cfg = class_cfg[c];
      cfg.mode = mode_of(gated[c] ? 3 : 0);
      class_cfg[c] = cfg;
    end
    @(negedge clk);
    gate_cfg.gate_enabled = 1'b1;
    m_initial = gate_cfg.admin_gate_states;
    loose_until = now_instant() + 1_600;
    check_gates = 1'b1;
  endtask

  // ENABLE WHILE THE FIRST CHANGE IS LOCKED
  // With no list installed, a gated class that reads open after the enable must count on the
  // locked change. EnableOutputCycles is the delay from the enable to the first output that
  // shows it.
  localparam int unsigned EnableOutputCycles = 4;

  task automatic enable_while_locked(input int unsigned after_lock, input int unsigned off_cycles);
    longint unsigned enabled_at;
    longint unsigned open_checks;
    gate_cfg.gate_enabled = 1'b0;
    reset_lists();
    gate_cfg.admin_gate_states = 8'hFF;
    set_gated(8'h1A);
    repeat (50) @(negedge clk);
    set_entry(0, 8'hFF, 2'd0, 2170);
    set_entry(1, 8'h3D, 2'd0, 1881);
    set_entry(2, 8'hFF, 2'd0, 15_207);
    write_list(3);
    set_admin(3, 19_258, 0, now_instant() + 100_000);
    request_change(1'b0);
    while (!gate_status.list_locked) @(negedge clk);
    repeat (after_lock) @(negedge clk);
    if (now_instant() >= m_change) fail("enable case: the change time passed before the disable");
    gate_cfg.gate_enabled = 1'b0;
    repeat (off_cycles) @(negedge clk);
    gate_cfg.gate_enabled = 1'b1;
    enabled_at = cycle;
    open_checks = 0;
    repeat (200) begin
      @(posedge clk);
      if (cycle >= enabled_at + EnableOutputCycles) begin
        logic [7:0] open;
        bit hold_exp;
        model_at(longint'(instant_of(cycle, GateLatency)), open, hold_exp);
        for (int c = 0; c < Classes; c++) begin
          gate_info_t info;
          info = gate_info[c];
          if (class_gated(c) && info.open) begin
            open_checks++;
            if (longint'(info.time_left) != left[c]) begin
              fail($sformatf("%0d cycles after the enable: class %0d time left %0d, expected %0d",
                             cycle - enabled_at, c, info.time_left, left[c]));
            end
          end
        end
      end
    end
    if (open_checks == 0) fail("enable case: no gated class read open after the enable");
    finish_change("enable case", 3, 10_000);
  endtask

  task automatic reset_lists();
    check_gates = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    m_valid[0] = 1'b0;
    m_pend = 0;
    last_change_time = 0;
    expected_errors = 0;
    repeat (30) @(negedge clk);
    check_gates = 1'b1;
  endtask

  task automatic test_enable_while_locked();
    int unsigned after_lock[3] = '{900, 2200, 3500};
    int unsigned off_cycles[3] = '{10, 97, 300};
    $display("test: gating enabled again while the first change is locked");
    foreach (after_lock[i]) begin
      if (!short_run || i == 0) enable_while_locked(after_lock[i], off_cycles[i]);
    end
  endtask

  // STEPS DURING A RESYNC
  // A list of 23 us in which classes 2 and 5 close for the last 3 us, and class 7 never closes.
  // Each case runs a whole list cycle after its steps, so a wrong placement reaches the checks.
  task automatic install_step_list();
    set_gated(8'hA4);
    repeat (50) @(negedge clk);
    set_entry(0, 8'hFF, 2'd0, 20_000);
    set_entry(1, 8'hDB, 2'd0, 3_000);
    write_list(2);
    set_admin(2, 23_000, 0, now_instant() + 60_000);
    request_change(1'b0);
    wait_change_done(2);
    run_ns(5_000);
  endtask

  // The second step takes the time below a whole second, so the time is invalid while the seconds
  // are multiplied and the resync of the first step would end on samples without a valid time.
  task automatic steps_across_second(input int unsigned gap);
    longint unsigned boundary;
    @(posedge clk);
    boundary = next_second(now_ns) + 64'd1_000_000_000;
    now_ns = boundary + 20_000;
    loose_until = longint'(now_ns) + LooseNs;
    repeat (5 * SettleGroups) @(posedge clk);
    now_ns = now_ns - 4_666;
    loose_until = longint'(now_ns) + LooseNs;
    repeat (gap) @(posedge clk);

    // The samples of the first step still reach the outputs for GateLatency cycles, and they lie
    // above the instants of the second step, so its loose bound is set once they have passed.
    now_ns = now_ns - 42_952;
    if (now_ns >= boundary) fail("second step did not cross the second boundary");
    repeat (GateLatency + 2) @(posedge clk);
    loose_until = longint'(now_ns) - 16 * (GateLatency + 2) / 5 + LooseNs;
    repeat (100) @(posedge clk);
    run_ns(30_000);
  endtask

  task automatic test_steps_across_second();
    int unsigned gaps[2] = '{32, 45};
    $display("test: second step during a resync, across a second boundary");
    install_step_list();
    if (short_run) begin
      foreach (gaps[i]) steps_across_second(gaps[i]);
    end else begin
      for (int gap = 30; gap <= 60; gap++) steps_across_second(gap);
    end
    loose_until = 0;
  endtask

  // Two forward steps, the second landing near the end of the resync of the first
  task automatic forward_steps(input int unsigned gap);
    jump(3_212);
    repeat (gap - 1) @(negedge clk);
    jump(12_539);
    run_ns(25_000);
  endtask

  task automatic test_forward_steps_in_resync();
    int unsigned gaps[4] = '{79, 80, 81, 82};
    $display("test: two forward steps 60 to 95 cycles apart");
    install_step_list();
    for (int pending = 0; pending < 2; pending++) begin
      if (pending == 1) begin
        set_admin(2, 23_000, 0, now_instant() + 64'sd2_000_000_000);
        request_change(1'b0);
      end
      if (short_run) begin
        foreach (gaps[i]) forward_steps(gaps[i]);
      end else begin
        for (int gap = 60; gap <= 95; gap++) forward_steps(gap);
      end
    end
    @(posedge clk);
    now_ns = longint'(m_change) - 40_000;
    loose_until = longint'(now_ns) + LooseNs;
    wait_change_done(2);
    run_ns(10_000);
    loose_until = 0;
  endtask

  // HOLD ACROSS A STEP
  // The hold is set from 2,000 to 9,000 ns of a 12 us cycle by two Set-And-Hold-MAC entries and
  // carried by a third. While the gated classes are held closed after a step, hold_o must keep
  // the value of the last sample before the step, and from the first sample in which class 7
  // reads open it must follow the list.
  localparam longint signed HoldStartNs = 2_000;
  localparam longint signed HoldEndNs = 9_000;
  localparam longint signed StepLatencyNs = 51;  // now_instant() to the sample that steps

  function automatic longint signed cycle_pos();
    longint signed offset;
    offset = now_instant() - m_base[0];
    return offset - floor_div(offset, m_cycle[0]) * m_cycle[0];
  endfunction

  task automatic step_near_hold(input bit at_start, input bit backward, input longint signed lead);
    longint signed from_lo;
    longint signed land;
    longint signed pos;
    longint signed prev_t;
    bit stepped;
    bit reopened;
    bit hold_before;
    int unsigned kept;
    from_lo = at_start ? 10_000 : 4_000;
    while (!(cycle_pos() >= from_lo && cycle_pos() < from_lo + 500)) @(negedge clk);
    pos  = cycle_pos();
    land = (at_start ? HoldStartNs + m_cycle[0] : HoldEndNs) - lead - (backward ? m_cycle[0] : 0);
    jump(land - pos - StepLatencyNs);
    prev_t = 0;
    stepped = 1'b0;
    reopened = 1'b0;
    kept = 0;
    hold_before = 1'b0;
    repeat (800) begin
      longint signed t;
      @(posedge clk);
      t = longint'(instant_of(cycle, GateLatency));
      if (!stepped && prev_t != 0 && (t < prev_t || t > prev_t + 100)) begin
        logic [7:0] open;
        stepped = 1'b1;
        model_at(prev_t, open, hold_before);
      end
      if (stepped) begin
        logic [7:0] open;
        bit hold_exp;
        gate_info_t info;
        info = gate_info[7];
        model_at(t, open, hold_exp);
        if (!info.open) begin
          if (reopened) fail("class 7 closed again after the step");
          kept++;
          if (hold !== hold_before) begin
            fail($sformatf("step to %0d ns before the hold %0s: hold_o %0b while held closed, expected %0b",
                           lead, at_start ? "start" : "end", hold, hold_before));
          end
        end else begin
          reopened = 1'b1;
          if (hold !== hold_exp) begin
            fail($sformatf("step to %0d ns before the hold %0s: hold_o %0b at instant %0d, expected %0b",
                           lead, at_start ? "start" : "end", hold, t, hold_exp));
          end
        end
      end
      prev_t = t;
    end
    if (!stepped || !reopened || kept == 0) begin
      fail($sformatf("step to %0d ns before the hold %0s: step %0b, reopened %0b, %0d closed samples",
                     lead, at_start ? "start" : "end", stepped, reopened, kept));
    end
    run_ns(3_000);
  endtask

  task automatic test_hold_across_step();
    longint signed leads[5] = '{100, 449, 747, 1_000, 1_100};
    $display("test: hold kept while the gates are held closed after a step");
    set_gated(8'hA4);
    repeat (50) @(negedge clk);
    set_entry(0, 8'h81, 2'd2, 2_000);
    set_entry(1, 8'hFF, 2'd1, 3_000);
    set_entry(2, 8'h8F, 2'd1, 2_000);
    set_entry(3, 8'h8C, 2'd0, 2_000);
    set_entry(4, 8'hF0, 2'd2, 3_000);
    write_list(5);
    set_admin(5, 12_000, 0, now_instant() + 60_000);
    request_change(1'b0);
    wait_change_done(5);
    run_ns(5_000);
    for (int kind = 0; kind < 4; kind++) begin
      foreach (leads[i]) begin
        if (!short_run || i == 0 || i == 2) step_near_hold(kind[1], kind[0], leads[i]);
      end
    end
    loose_until = 0;
  endtask

  // STEPS DURING THE CHANGE TIME CALCULATION
  // A one-entry list of 3,472 ns with its base time 10 to 60 cycles in the past, and a step of
  // 38,414 ns forward or back driven `offset` cycles after CONFIG_CHANGE. A step that arrives two
  // or more cycles before CHANGE_TIME first reads the new value must leave a change time on the
  // time after it, and a later one leaves the change time of the time before it.
  localparam longint signed CalcCycleNs = 3472;
  localparam longint signed CalcStepNs = 38_414;
  localparam longint signed ChangeMarginNs = 18_592;
  localparam int unsigned PublishLead = 2;  // last arrival cycle before publication that counts
  int honoured_offset = -1;  // offset of the last step that moved the change time
  bit boundary_seen;  // a step one cycle before publication, one offset after a step that moved it

  function automatic bit published();
    return longint'(gate_status.config_change_time) != last_change_time
        && gate_status.config_pending;
  endfunction

  // The model learns the change time in the cycle it is published, and takes either time left
  // for the 30 cycles after it.
  task automatic learn_published(output longint unsigned published_at,
                                 output longint signed published_instant);
    published_at = cycle;
    published_instant = now_instant();
    m_change = longint'(gate_status.config_change_time);
    m_pend = 3;
    last_change_time = m_change;
  endtask

  task automatic step_in_calculation(input int unsigned offset, input longint signed jump_ns,
                                     input int unsigned cycles_past);
    longint signed base;
    longint signed request_at;
    longint signed after_step;
    longint unsigned jumped_at;
    longint unsigned published_at;
    longint signed published_instant;
    int waited;

    published_at = 0;
    set_entry(0, 8'h0F, 2'd0, CalcCycleNs);
    write_list(1);
    base = now_instant() - longint'(cycles_past) * CalcCycleNs - 123;
    set_admin(1, CalcCycleNs, 0, base);
    compile_slot(1, base, CalcCycleNs, 0, 1);

    // request, then the step
    @(negedge clk);
    config_change = 1'b1;
    request_at = now_instant();
    m_pend = 1;
    @(negedge clk);
    config_change = 1'b0;
    repeat (offset) begin
      @(negedge clk);
      if (published_at == 0 && published()) learn_published(published_at, published_instant);
      if (published_at != 0 && cycle >= published_at + 30) m_pend = 2;
    end
    @(posedge clk);
    #1;
    pending_jump = jump_ns;
    @(negedge clk);
    #1;
    jumped_at = cycle;
    after_step = longint'(instant_of(jumped_at + GateLatency, GateLatency));
    loose_until = after_step + 40 + 1024 + 400;

    // publication
    waited = 0;
    while (published_at == 0 && !published()) begin
      @(negedge clk);
      if (++waited > 40000) begin
        fail("step in the calculation: change time never published");
        $fatal(1);
      end
    end
    if (published_at == 0) learn_published(published_at, published_instant);
    if (m_change < base || (m_change - base) % CalcCycleNs != 0) begin
      fail($sformatf("change time %0d not base %0d plus whole cycles", m_change, base));
    end
    if (published_at + 1 == jumped_at + PublishLead && honoured_offset + 1 == int'(offset)) begin
      boundary_seen = 1'b1;
    end
    if (published_at >= jumped_at + PublishLead) begin
      honoured_offset = int'(offset);
      if (m_change < after_step + ChangeMarginNs) begin
        fail($sformatf("step of %0d ns at offset %0d: change time %0d less than the margin after %0d",
                       jump_ns, offset, m_change, after_step));
      end
    end else if (m_change < request_at + ChangeMarginNs) begin
      fail($sformatf("change time %0d earlier than the margin after the request at %0d", m_change,
                     request_at));
    end
    if (m_change - CalcCycleNs >= published_instant + ChangeMarginNs + 1000) begin
      fail($sformatf("step of %0d ns at offset %0d: change time %0d moved further than needed",
                     jump_ns, offset, m_change));
    end
    expected_errors++;
    if (int'(gate_status.config_change_error) != expected_errors) begin
      fail($sformatf("change errors %0d, expected %0d", gate_status.config_change_error,
                     expected_errors));
    end
    $display("  step of %0d ns %0d cycles after the request, published %0d cycles after it, %0d ns ahead",
             jump_ns, offset, longint'(published_at) - longint'(jumped_at),
             m_change - published_instant);
    while (cycle < published_at + 30) @(negedge clk);
    m_pend = 2;
    finish_change("step in the calculation", 1, 5_000);
  endtask

  // Steps up to 72 cycles after the request arrive before the change time is published. A case of
  // its own sweeps the offsets around the publication one cycle at a time, so that it sees the last
  // step that moves the change time and the first that leaves it, and then steps while the published
  // change is pending.
  task automatic test_steps_in_calculation(input int unsigned first, input int unsigned last,
                                           input int unsigned stride = 8);
    $display("test: time steps %0d to %0d cycles after a change request", first, last);
    set_entry(0, 8'hF0, 2'd0, 2500);
    set_entry(1, 8'h0F, 2'd0, 2500);
    write_list(2);
    set_admin(2, 5000, 0, now_instant() + 40_000);
    request_change(1'b0);
    wait_change_done(2);
    for (int unsigned offset = first; offset <= last; offset += short_run ? 30 : stride) begin
      step_in_calculation(offset, CalcStepNs, 10 + offset % 51);
      step_in_calculation(offset, -CalcStepNs, 60 - offset % 51);
    end
  endtask

  task automatic test_steps_after_publish();
    boundary_seen = 1'b0;
    test_steps_in_calculation(72, 88, 1);
    test_steps_in_calculation(96, 120);
    if (!boundary_seen) fail("no step one cycle before the publication next to one that moved it");
  endtask

  // Icarus runs these cases as a test of their own, so that neither run nears the time limit
  task automatic test_steps_and_enable();
    test_enable_while_locked();
    test_steps_across_second();
    test_forward_steps_in_resync();
    test_hold_across_step();
    test_steps_in_calculation(0, 72);
  endtask

  initial begin
    gate_cfg = '0;
    gate_cfg.admin_gate_states = 8'hFF;
    gate_cfg.admin_list_len = 1;
    gate_cfg.admin_cycle_time = 1_000_000;
    config_change = 1'b0;
    for (int c = 0; c < Classes; c++) begin
      class_cfg_t cfg;
      cfg = '0;
      cfg.mode = ModeGated;
      cfg.cells_max = 512;
      class_cfg[c] = cfg;
    end
    list_req = '0;
    drive_time();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Icarus runs about 1,500 cycles a second, so its short run leaves out the long entries, the
    // list of 1,024 entries, the compile boundary, two of the three cut entries, the cancel and
    // replace sequence, six of the eight cancel distances, 31 of the cancels around entry 0, two of
    // the admin strobes around the lock, the change off the grid after the list of 1,024 and seven
    // of the eleven steps into an extension.
    short_run = $test$plusargs("short");

    // The lock-edge strobes of an extended cycle and the late arming run alone
    if ($test$plusargs("test=lock_edge_extension") || $test$plusargs("test=lock_edge_last_entry")
        || $test$plusargs("test=arm_near_end") || $test$plusargs("test=step_after_publish")
        || $test$plusargs("test=steps_and_enable") || $test$plusargs("test=step_into_extension"))
    begin
      test_reset_state();
      test_single_entry();
      if ($test$plusargs("test=arm_near_end")) test_arm_near_end();
      else if ($test$plusargs("test=step_after_publish")) test_steps_after_publish();
      else if ($test$plusargs("test=steps_and_enable")) test_steps_and_enable();
      else if ($test$plusargs("test=step_into_extension")) test_step_into_extension();
      else test_lock_edge_strobes(1'b1, $test$plusargs("test=lock_edge_last_entry"));
      if (errors == 0) $display("TEST PASSED");
      else $display("ERROR %0d checks failed", errors);
      $finish;
    end

    test_reset_state();
    test_steps();
    test_list_window();
    test_modes();
    test_adjustments();
    test_single_entry();
    test_multi_entry();
    test_base_in_past();
    test_change_in_extension();
    if (!short_run) test_compile_boundary();
    test_steps_running();
    test_adjustments_running();
    test_fraction_sweep();
    for (int cut = 4; cut <= 10; cut += 3) begin
      if (!short_run || cut == 4) test_cut_entry(cut);
    end
    if (!short_run) test_cancel_and_replace();
    test_same_value_cancel();
    test_release_cycle();
    test_release_off_grid();
    test_boundary_changes();
    test_extended_close();
    test_step_near_cut();
    test_cancel_short_entry();
    test_lock_edge_strobes(1'b0);
    test_change_after_long_frame();
    test_hold_across_change_and_step();
    test_replace_after_step_back();
    test_steps_across_change();
    test_step_into_extension();
    if (!short_run) test_long_entries();
    test_steps_long_entries();
    test_steps_before_rollover();
    test_change_during_multiply();
    if (!short_run) test_full_list();
    if (!short_run) test_short_after_full();
    if (!short_run) test_short_after_full_off_grid();
    test_reset_mid_schedule();
    if (!short_run) test_steps_and_enable();

    if (time_checks < 400) fail("time base checked too few times");
    if (steps_seen < 9) fail($sformatf("only %0d steps seen", steps_seen));
    if (adjusts_seen < 11) fail($sformatf("only %0d adjustments seen", adjusts_seen));
    if (gate_checks < (short_run ? 200_000 : 500_000)) begin
      fail($sformatf("only %0d gate checks", gate_checks));
    end
    if (disabled_checks < 100) begin
      fail($sformatf("only %0d checks with gating disabled", disabled_checks));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d checks failed", errors);
    end
    $finish;
  end

endmodule
