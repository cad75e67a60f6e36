`timescale 1ns / 1ps

module tb;
  import tul_pkg::*;

  localparam int Classes = NumClasses;
  localparam int Lead = 12;  // sample to first word
  localparam int CandDelay = 2;  // sample to candidate
  localparam int MaxCycles = 400000;
  localparam int QueueDepth = 64;
  localparam int MaxFrames = 4096;
  localparam int DrainCycles = 60000;
  localparam int SettleCycles = 4;
  localparam int ErrorLimit = 50;
  localparam logic [TimeLeftWidth-1:0] TimeLeftFull = '1;

`include "tx_rules.svh"

  // RULES FROM THE SPECIFICATION
  // Hold advance in ns: the largest frame that cannot be cut, 119 + 64 x addFragSize bytes plus
  // 24 bytes of overhead, in whole cycles, less the cycle by which it can lead the hold
  function automatic int hold_advance_of(int rate, int add_frag_size);
    int cycles;
    cycles = wire_cycles(119 + 64 * add_frag_size, rate) - 1;
    return (cycles * 32 + 9) / 10;
  endfunction

  // STIMULUS SIGNALS
  logic                              gate_open       [Classes];
  logic          [TimeLeftWidth-1:0] time_left       [Classes];
  logic                              preemptable     [Classes];
  logic          [      Classes-1:0] shaper_eligible;
  logic          [      Classes-1:0] force_busy;
  logic          [              1:0] rate;
  logic                              hold;
  logic                              step;
  logic                              tx_ready;

  logic          [TimeLeftWidth-1:0] longest         [Classes];
  logic          [TimeLeftWidth-1:0] released        [Classes];
  logic                              verified;
  logic                              preempt_en;
  logic          [              1:0] add_frag_size;
  logic          [    DataWidth-1:0] word_data;
  logic          [    KeepWidth-1:0] word_keep;
  logic                              word_last;
  logic                              word_valid;

  // Express transmission only, with every window as long as the time left can count
  assign verified = 1'b0;
  assign preempt_en = 1'b0;
  assign add_frag_size = '0;
  for (genvar c = 0; c < Classes; c++) begin : g_longest
    assign longest[c]  = TimeLeftMax;
    assign released[c] = TimeLeftMax;
  end

`include "tx_core.svh"

  assign chan_word[ChanExpress] = {word_data, word_keep, word_last};
  assign chan_word[ChanPreemptable] = '0;
  assign chan_word_valid = {1'b0, word_valid};

  // FRAME TABLE AND CLASS QUEUES (BUFFER MANAGER STAND-IN)
  int frame_start      [MaxFrames];  // port time of the first word, -1 until sent
  int frame_rate       [MaxFrames];
  int frame_done       [MaxFrames];
  int frame_cancels    [MaxFrames];
  int frames_pushed;
  int frames_done;
  int frames_cancelled;

  function automatic int push(input int tclass, input int length);
    int id;
    id = frames_pushed;
    frames_pushed++;
    frame_len[id] = length;
    frame_class[id] = tclass;
    frame_start[id] = -1;
    frame_done[id] = 0;
    frame_cancels[id] = 0;
    queue_push(tclass, id);
    return id;
  endfunction

  // Express channel: a started frame still being popped and at most one reserved frame
  int chan_count;
  int chan_id        [2];
  int chan_word_index[2];
  int chan_avail     [2];
  int chan_started   [2];
  int reserved_id;

  task automatic chan_remove_front();
    chan_id[0] = chan_id[1];
    chan_word_index[0] = chan_word_index[1];
    chan_avail[0] = chan_avail[1];
    chan_started[0] = chan_started[1];
    chan_count--;
  endtask

  // Inputs of cycle cyc are driven shortly after the falling edge
  always @(negedge clk) begin
    #2;
    drive_heads();
    word_valid = 1'b0;
    word_data  = '0;
    word_keep  = '0;
    word_last  = 1'b0;
    if (chan_count > 0 && chan_avail[0] <= cyc) begin
      int id;
      int index;
      id = chan_id[0];
      index = chan_word_index[0];
      word_valid = 1'b1;
      word_data = {id[15:0], index[15:0]};
      word_last = (index == words_of(frame_len[id]) - 1);
      word_keep = word_last ? last_keep(frame_len[id]) : 4'b1111;
    end
  end

  // REFERENCE MODEL OF THE CONTRACT
  // Selection pipeline
  logic pick1_valid, pick2_valid;
  int pick1_class, pick2_class, pick1_len, pick2_len;
  int pick1_rate, pick2_rate;
  int prev_rate;

  // Reservation in flight
  logic res_active;
  int res_class, res_cycle, res_start, res_rate, res_id;
  logic res_step;

  // Fragment on the wire
  logic cur_active;
  int cur_id, cur_start, cur_slot, cur_words, cur_class;
  int wire_free;
  int busy_until[Classes];

  // Pulses expected in the next cycle
  logic exp_reserve;
  int exp_reserve_class;
  logic exp_start, exp_cancel, exp_done, exp_frag;
  int exp_class, exp_wire_bytes, exp_rate;

  int fragment_words_left;

  task automatic model_reset();
    pick1_valid = 0;
    pick2_valid = 0;
    res_active = 0;
    cur_active = 0;
    wire_free = 0;
    exp_reserve = 0;
    exp_start = 0;
    exp_cancel = 0;
    exp_done = 0;
    exp_frag = 0;
    for (int c = 0; c < Classes; c++) busy_until[c] = -1;
  endtask

  function automatic logic model_busy(input int tclass, input int t);
    if (res_active && res_class == tclass && t > res_cycle) return 1'b1;
    return t <= busy_until[tclass];
  endfunction

  // Port word checks
  task automatic check_word(input int id, input int index);
    int n;
    logic [DataWidth-1:0] data;
    n = words_of(frame_len[id]);
    data = {id[15:0], index[15:0]};
    if (tx_data !== data)
      fail($sformatf("tx_data %h, expected frame %0d word %0d", tx_data, id, index));
    if (tx_last !== (index == n - 1))
      fail($sformatf("tx_last wrong on frame %0d word %0d", id, index));
    if (tx_keep !== ((index == n - 1) ? last_keep(frame_len[id]) : 4'b1111))
      fail($sformatf("tx_keep %b on frame %0d word %0d", tx_keep, id, index));
    if (tx_express !== 1'b1 || tx_start !== 1'b1 || tx_final !== 1'b1 ||
        tx_frame_cnt !== 2'd0 || tx_frag_cnt !== 2'd0)
      fail($sformatf(
           "sideband wrong on frame %0d: %b%b%b %0d %0d",
           id,
           tx_express,
           tx_start,
           tx_final,
           tx_frame_cnt,
           tx_frag_cnt
           ));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      chan_count  = 0;
      reserved_id = -1;
    end else begin
      int   t;
      logic was_reserved;
      logic pick_valid;
      int pick_class, pick_len;
      logic cand_valid;
      int cand_class, cand_len, cand_rate;
      logic nx_reserve, nx_start, nx_cancel, nx_done, nx_frag;
      logic slot_expected;
      int   slot_index;

      t = cyc;
      nx_reserve = 0;
      nx_start = 0;
      nx_cancel = 0;
      nx_done = 0;
      nx_frag = 0;

      // Class busy
      for (int c = 0; c < Classes; c++) begin
        if (class_busy[c] !== model_busy(c, t))
          fail($sformatf("class_busy[%0d] = %b, expected %b", c, class_busy[c], model_busy(c, t)));
      end

      // Candidate from the sample two cycles back
      cand_valid = pick2_valid;
      cand_rate  = pick2_rate;
      cand_class = pick2_class;
      cand_len   = pick2_len;
      if (express_cand.valid !== cand_valid ||
          (cand_valid && (express_cand.tclass != cand_class || express_cand.length != cand_len)))
        fail($sformatf(
             "express candidate %b/%0d/%0d, expected %b/%0d/%0d",
             express_cand.valid,
             express_cand.tclass,
             express_cand.length,
             cand_valid,
             cand_class,
             cand_len
             ));
      if (preempt_cand.valid !== 1'b0) fail("preemptable candidate while preemption is off");
      if (preempt_active !== 1'b0 || remainder_valid !== 1'b0) fail("preemption outputs active");

      // Selection sample of this cycle
      pick_valid = 0;
      pick_class = 0;
      pick_len   = 0;
      for (int c = 0; c < Classes; c++) begin
        int   id;
        logic fits;
        id = head_id(c);
        if (id >= 0) begin
          fits = 10 * longint'(time_left[c]) >= longint'(frame_len[id] + 12) * deci_of(rate);
          if (gate_open[c] && shaper_eligible[c] && fits && !model_busy(
                  c, t
              ) && !force_busy[c]) begin
            pick_valid = 1;
            pick_class = c;
            pick_len   = frame_len[id];
          end
        end
      end
      pick2_valid = pick1_valid;
      pick2_class = pick1_class;
      pick2_len   = pick1_len;
      pick2_rate  = pick1_rate;
      pick1_valid = pick_valid;
      pick1_class = pick_class;
      pick1_len   = pick_len;
      pick1_rate  = rate;

      // Pulses due this cycle
      if (reserve_express.valid !== exp_reserve ||
          (exp_reserve && reserve_express.tclass != exp_reserve_class))
        fail($sformatf(
             "chan_reserve %b/%0d, expected %b/%0d",
             reserve_express.valid,
             reserve_express.tclass,
             exp_reserve,
             exp_reserve_class
             ));
      if (reserve_preempt.valid !== 1'b0) fail("preemptable channel reserved");
      if (chan_start !== {1'b0, exp_start})
        fail($sformatf("chan_start %b, expected %b", chan_start, exp_start));
      if (chan_cancel !== {1'b0, exp_cancel})
        fail($sformatf("chan_cancel %b, expected %b", chan_cancel, exp_cancel));
      if (chan_done !== {1'b0, exp_done})
        fail($sformatf("chan_done %b, expected %b", chan_done, exp_done));
      if (tx_frame.valid !== exp_done || (exp_done && tx_frame.tclass != exp_class))
        fail(
            $sformatf(
            "tx_frame %b/%0d, expected %b/%0d", tx_frame.valid, tx_frame.tclass, exp_done, exp_class
            ));
      if (frag_start.valid !== exp_frag ||
          (exp_frag && (frag_start.tclass != exp_class || frag_start.wire_bytes != exp_wire_bytes ||
                        frag_start.rate != exp_rate)))
        fail($sformatf(
             "frag_start %b/%0d/%0d/%0d, expected %b/%0d/%0d/%0d",
             frag_start.valid,
             frag_start.tclass,
             frag_start.wire_bytes,
             frag_start.rate,
             exp_frag,
             exp_class,
             exp_wire_bytes,
             exp_rate
             ));
      // The advance registers take the rate one cycle late
      if (cyc > 12 && hold_advance !== 16'(hold_advance_of(prev_rate, 0)))
        fail($sformatf("hold_advance %0d, expected %0d", hold_advance, hold_advance_of(prev_rate, 0)));
      if (release_advance !== '0) fail("release_advance not zero");
      prev_rate = rate;
      if (chan_discard !== '0 || tx_discard.valid !== 1'b0) fail("remainder discarded");
      if (frag_cut.valid !== 1'b0) fail("fragment cut while preemption is off");

      // Planned start
      was_reserved  = res_active;
      slot_expected = 0;
      if (res_active && t == res_start) begin
        logic clean;
        clean = (rate == res_rate) && !res_step && !step;
        slot_expected = clean;
        if (clean && tx_ready) begin
          if (tx_valid !== 1'b1)
            fail($sformatf("frame %0d not presented at its planned start", res_id));
          else check_word(res_id, 0);
          frame_start[res_id] = t;
          frame_rate[res_id] = rate;
          cur_active = (words_of(frame_len[res_id]) > 1);
          cur_id = res_id;
          cur_start = t;
          cur_slot = slot_of(rate);
          cur_words = words_of(frame_len[res_id]);
          cur_class = res_class;
          wire_free = t + wire_cycles(frame_len[res_id], rate);
          nx_start = 1;
          nx_frag = 1;
          nx_done = !cur_active;
          exp_wire_bytes = frame_len[res_id] + 24;
          exp_rate = rate;
        end else begin
          if (tx_valid && tx_ready) fail($sformatf("cancelled frame %0d transferred", res_id));
          frame_cancels[res_id]++;
          frames_cancelled++;
          nx_cancel = 1;
        end
        exp_class = res_class;
        busy_until[res_class] = t + 3;
        res_active = 0;
      end else if (res_active && step) begin
        res_step = 1;
      end

      // Later words of the fragment on the wire
      if (cur_active && t > cur_start && (t - cur_start) % cur_slot == 0) begin
        slot_index = (t - cur_start) / cur_slot;
        slot_expected = 1;
        if (tx_valid !== 1'b1)
          fail($sformatf("no word in slot %0d of frame %0d", slot_index, cur_id));
        else check_word(cur_id, slot_index);
        if (!tx_ready) fail("testbench dropped tx_ready inside a fragment");
        if (slot_index == cur_words - 1) begin
          cur_active = 0;
          nx_done = 1;
          exp_class = cur_class;
        end
      end
      if (tx_valid && !slot_expected && !(was_reserved && t == res_start))
        fail("tx_valid outside a slot cycle");

      // Reservation
      if (cand_valid && !was_reserved && t + (Lead - CandDelay) >= wire_free) begin
        res_active = 1;
        res_class = cand_class;
        res_cycle = t;
        res_start = t + Lead - CandDelay;
        // The start is planned at the rate of the selection sample
        res_rate = cand_rate;
        res_step = step;
        res_id = head_id(cand_class);
        nx_reserve = 1;
        exp_reserve_class = cand_class;
      end

      exp_reserve = nx_reserve;
      exp_start = nx_start;
      exp_cancel = nx_cancel;
      exp_done = nx_done;
      exp_frag = nx_frag;

      if (nx_done) begin
        frames_done++;
        frame_done[cur_id] = 1;
      end

      channel_step();
    end
  end

  // BUFFER MANAGER CHANNEL STAND-IN

  task automatic channel_step();
    // pops
    if (chan_word_ready[ChanPreemptable]) fail("preemptable channel popped");
    if (chan_word_ready[ChanExpress]) begin
      if (!word_valid) begin
        fail("express channel popped while empty");
      end else begin
        chan_word_index[0]++;
        if (chan_word_index[0] == words_of(frame_len[chan_id[0]])) chan_remove_front();
      end
    end

    // start and cancel of the reserved frame, then a new reservation
    if (chan_start[ChanExpress]) begin
      if (reserved_id < 0) begin
        fail("start without a reservation");
      end else begin
        int c;
        c = frame_class[reserved_id];
        if (head_id(c) != reserved_id) fail("started frame is not the head of its class");
        queue_head[c] = (queue_head[c] + 1) % QueueDepth;
        queue_count[c]--;
        if (chan_count > 0 && chan_id[chan_count-1] == reserved_id) chan_started[chan_count-1] = 1;
      end
      reserved_id = -1;
    end
    if (chan_cancel[ChanExpress]) begin
      if (reserved_id < 0) fail("cancel without a reservation");
      else if (chan_count > 0 && chan_id[chan_count - 1] == reserved_id &&
               !chan_started[chan_count - 1])
        chan_count--;
      else fail("cancelled frame missing from the channel");
      reserved_id = -1;
    end
    if (reserve_express.valid) begin
      int id;
      id = head_id(reserve_express.tclass);
      if (id < 0) fail("reservation of an empty class");
      if (reserved_id >= 0) fail("second reservation on the channel");
      if (chan_count == 2) begin
        fail("channel overflow");
      end else begin
        chan_id[chan_count] = id;
        chan_word_index[chan_count] = 0;
        chan_avail[chan_count] = cyc + $urandom_range(1, ChanLatencyMax);
        chan_started[chan_count] = 0;
        chan_count++;
      end
      reserved_id = id;
    end
  endtask

  // SCENARIO HELPERS
  task automatic defaults();
    for (int c = 0; c < Classes; c++) begin
      gate_open[c]   = 1'b1;
      time_left[c]   = TimeLeftFull;
      preemptable[c] = 1'b0;
    end
    shaper_eligible = '1;
    force_busy = '0;
    hold = 1'b0;
    step = 1'b0;
    tx_ready = 1'b1;
  endtask

  function automatic logic quiet();
    return !res_active && !cur_active && cyc >= wire_free && queues_empty();
  endfunction

  task automatic expect_start(input int id, input int expected, input string what);
    if (frame_start[id] != expected)
      fail($sformatf(
           "%s: frame %0d started in cycle %0d, expected %0d", what, id, frame_start[id], expected
           ));
  endtask

  // SCENARIOS
  task automatic release_and_gap(input int r, input int length);
    int ids[4];
    int sample;
    rate = r[1:0];
    idle(3);
    sample = cyc;
    for (int i = 0; i < 4; i++) ids[i] = push(5, length);
    drain();
    expect_start(ids[0], sample + Lead, $sformatf("release at rate %0d", r));
    for (int i = 1; i < 4; i++)
      expect_start(ids[i], frame_start[ids[i-1]] + wire_cycles(length, r), $sformatf(
                   "gap at rate %0d length %0d", r, length));
  endtask

  task automatic line_rate();
    int ids[10];
    int starts[10];
    rate = 2'd3;
    idle(3);
    for (int i = 0; i < 10; i++) ids[i] = push(i % 2 == 0 ? 6 : 3, 60);
    drain();
    for (int i = 0; i < 10; i++) starts[i] = frame_start[ids[i]];
    for (int i = 0; i < 10; i++)
      for (int j = 0; j < 9 - i; j++)
        if (starts[j] > starts[j+1]) begin
          int swap;
          swap = starts[j];
          starts[j] = starts[j+1];
          starts[j+1] = swap;
        end
    for (int i = 1; i < 10; i++)
      if (starts[i] - starts[i-1] != 21)
        fail($sformatf("60-byte frames %0d cycles apart, expected 21", starts[i] - starts[i-1]));
  endtask

  // kind 0: tx_ready low at the planned start, 1: rate change in the lead, 2: step in the lead,
  // 3: rate change in the planned start cycle, 4: step in the planned start cycle
  task automatic cancel_case(input int r, input int kind, input int offset);
    int id;
    int sample;
    int planned;
    rate = r[1:0];
    idle(3);
    sample = cyc;
    id = push(4, 80);
    planned = sample + Lead;
    if (kind == 0 || kind == 3 || kind == 4) idle(Lead);
    else idle(CandDelay + offset);
    case (kind)
      0: tx_ready = 1'b0;
      1, 3: rate = (r == 3) ? 2'd0 : 2'(r + 1);
      default: step = 1'b1;
    endcase
    @(negedge clk);
    tx_ready = 1'b1;
    step = 1'b0;
    drain();
    if (frame_cancels[id] != 1)
      fail($sformatf("cancel kind %0d: frame cancelled %0d times", kind, frame_cancels[id]));
    // Busy holds the class through the second cycle after the cancel pulse
    expect_start(id, planned + 4 + Lead, $sformatf("reselection after cancel kind %0d", kind));
    if (frame_rate[id] != rate) fail("frame not sent at the new rate");
  endtask

  task automatic priority_case();
    int ids  [4];
    int order[4];
    rate = 2'd3;
    idle(3);
    ids[0] = push(1, 64);
    ids[1] = push(4, 64);
    ids[2] = push(6, 64);
    ids[3] = push(2, 64);
    drain();
    order = '{ids[2], ids[1], ids[3], ids[0]};
    for (int i = 1; i < 4; i++)
      if (frame_start[order[i]] <= frame_start[order[i-1]]) fail("strict priority order broken");
  endtask

  // Frames of length exactly fitting the time left are taken, one byte longer are not
  task automatic fit_case(input int r);
    int fit_len;
    int id_fit;
    int id_long;
    int sample;
    logic [TimeLeftWidth-1:0] exact;
    rate = r[1:0];
    fit_len = 63;
    exact = TimeLeftWidth'((fit_len + 12) * deci_of(r) / 10);
    time_left[2] = exact;
    idle(3);
    sample = cyc;
    id_fit = push(2, fit_len);
    drain();
    expect_start(id_fit, sample + Lead, $sformatf("exact fit at rate %0d", r));
    id_long = push(2, fit_len + 1);
    idle(200);
    if (frame_start[id_long] != -1 || res_active)
      fail($sformatf("frame one byte too long taken at rate %0d", r));
    sample = cyc;
    time_left[2] = exact + TimeLeftWidth'((deci_of(r) + 9) / 10);
    drain();
    expect_start(id_long, sample + Lead, $sformatf("fit after time_left raised at rate %0d", r));
    time_left[2] = TimeLeftFull;
  endtask

  task automatic busy_case();
    int id_high;
    int id_low;
    int released;
    rate = 2'd3;
    force_busy[7] = 1'b1;
    idle(3);
    id_high = push(7, 100);
    id_low  = push(3, 100);
    idle(300);
    if (frame_start[id_low] == -1) fail("class 3 not sent while class 7 was busy");
    if (frame_start[id_high] != -1) fail("busy class 7 was sent");
    released = cyc;
    force_busy[7] = 1'b0;
    drain();
    expect_start(id_high, released + Lead, "class 7 after busy released");
  endtask

  task automatic random_traffic(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      step = 1'b0;
      if ($urandom_range(0, 5) == 0) begin
        int c;
        c = $urandom_range(0, Classes - 1);
        if (queue_count[c] < 6)
          void'(push(
              c, $urandom_range(0, 7) == 0 ? $urandom_range(60, 1518) : $urandom_range(60, 200)
          ));
      end
      if ($urandom_range(0, 1500) == 0) rate = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 400) == 0) step = 1'b1;
      if ($urandom_range(0, 60) == 0) begin
        int c;
        c = $urandom_range(0, Classes - 1);
        gate_open[c] = $urandom_range(0, 3) != 0;
        time_left[c] = $urandom_range(0, 1) ? TimeLeftFull :
            TimeLeftWidth'($urandom_range(0, 20000));
      end
      if ($urandom_range(0, 60) == 0) shaper_eligible[$urandom_range(0, Classes-1)] ^= 1'b1;
      if ($urandom_range(0, 80) == 0) force_busy = Classes'($urandom) & Classes'($urandom);
      if ($urandom_range(0, 50) == 0) hold = ~hold;
      if ($urandom_range(0, 50) == 0) preemptable[$urandom_range(0, Classes-1)] ^= 1'b1;
      tx_ready = (cur_active && cyc > cur_start) ? 1'b1 : ($urandom_range(0, 4) != 0);
    end
    defaults();
    drain();
  endtask

  // MAIN
  initial begin
    errors = 0;
    cyc = 0;
    frames_pushed = 0;
    frames_done = 0;
    frames_cancelled = 0;
    start_up();

    for (int r = 3; r >= 0; r--) begin
      release_and_gap(r, 60);
      release_and_gap(r, 61);
      release_and_gap(r, 301);
    end
    line_rate();
    for (int r = 3; r >= 0; r -= 3) begin
      for (int kind = 0; kind < 5; kind++) cancel_case(r, kind, 4);
    end
    cancel_case(3, 2, 0);
    cancel_case(3, 1, 9);
    priority_case();
    for (int r = 3; r >= 0; r--) fit_case(r);
    busy_case();
    random_traffic(60000);

    if (frames_done != frames_pushed)
      fail($sformatf("%0d frames pushed, %0d sent", frames_pushed, frames_done));
    for (int id = 0; id < frames_pushed; id++)
    if (!frame_done[id]) fail($sformatf("frame %0d never sent", id));
    $display("%0d frames sent, %0d cancellations, %0d cycles", frames_done, frames_cancelled, cyc);
    finish_test();
  end

endmodule
