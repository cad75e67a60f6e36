`timescale 1ns / 1ps

module tb;
  import tul_pkg::*;

  localparam int Classes = NumClasses;
  localparam int Lead = 12;
  localparam int MaxCycles = 1000000;
  localparam int QueueDepth = 16;
  localparam int MaxFrames = 8192;
  localparam int MaxFrags = 16384;
  localparam int DrainCycles = 100000;
  localparam int SettleCycles = 80;
  localparam int ErrorLimit = 40;
  localparam logic [TimeLeftWidth-1:0] TimeLeftFull = '1;

`include "tx_rules.svh"

  // RULES FROM THE SPECIFICATION
  function automatic int min_fragment(int add_frag_size);
    return 60 + 64 * add_frag_size;
  endfunction

  // Express blocking bound in cycles: the largest frame that cannot be cut, started one cycle
  // before the express frame's release instant
  function automatic int blocking_bound(int rate, int add_frag_size);
    return wire_cycles(119 + 64 * add_frag_size, rate) - 1;
  endfunction

  // Words of the fragment after a yield first requested in cycle request, or 0 for no cut. The
  // fragment starts in cycle start and was planned to carry planned of the rest bytes left in its
  // frame. The decision falls in the first cycle after the start at or after the request, and
  // the last word is the first legal one presented two cycles after the decision or later.
  function automatic int expect_cut(int start, int rate, int request, int planned, int rest,
                                    int add_frag_size);
    int decision;
    decision = (request > start + 1) ? request : start + 1;
    for (int j = 0; 4 * (j + 1) < planned; j++) begin
      if (start + j * slot_of(rate) >= decision + 2 && 4 * (j + 1) >= min_fragment(add_frag_size))
        begin
        if (rest - 4 * (j + 1) >= 60) return j + 1;
        return 0;
      end
    end
    return 0;
  endfunction

  // STIMULUS SIGNALS
  logic                     gate_open      [Classes];
  logic [TimeLeftWidth-1:0] time_left      [Classes];
  logic [TimeLeftWidth-1:0] longest        [Classes];
  logic [TimeLeftWidth-1:0] released       [Classes];
  logic                     preemptable    [Classes];
  logic [             1:0] rate;
  logic                     hold;
  logic                     step;
  logic                     tx_ready;
  logic                     verified;
  logic                     preempt_en;
  logic [             1:0] add_frag_size;

  logic          [   Classes-1:0] shaper_eligible;
  logic          [   Classes-1:0] force_busy;
  logic          [ DataWidth-1:0] word_data        [2];
  logic          [ KeepWidth-1:0] word_keep        [2];
  logic                           word_last        [2];
  logic                           word_valid       [2];

  assign shaper_eligible = '1;
  assign force_busy = '0;

`include "tx_core.svh"

  assign chan_word[ChanExpress] = {word_data[0], word_keep[0], word_last[0]};
  assign chan_word[ChanPreemptable] = {word_data[1], word_keep[1], word_last[1]};
  assign chan_word_valid = {word_valid[1], word_valid[0]};

  // FRAMES AND CLASS QUEUES
  int frame_sent     [MaxFrames];  // bytes transferred so far
  int frame_done     [MaxFrames];
  int frame_discarded[MaxFrames];
  int frames_pushed;

  function automatic int push(input int tclass, input int length);
    int id;
    id = frames_pushed;
    frames_pushed++;
    frame_len[id] = length;
    frame_class[id] = tclass;
    frame_sent[id] = 0;
    frame_done[id] = 0;
    frame_discarded[id] = 0;
    queue_push(tclass, id);
    return id;
  endfunction

  // READ CHANNEL STAND-INS
  // Each channel holds a started frame and at most one reserved frame behind it.
  int ent_count      [2];
  int ent_id         [2]         [2];
  int ent_index      [2]         [2];
  int ent_avail      [2]         [2];
  int reserved_id    [2];

  task automatic chan_remove_front(input int ch);
    ent_id[ch][0] = ent_id[ch][1];
    ent_index[ch][0] = ent_index[ch][1];
    ent_avail[ch][0] = ent_avail[ch][1];
    ent_count[ch]--;
  endtask

  always @(negedge clk) begin
    #2;
    drive_heads();
    for (int ch = 0; ch < 2; ch++) begin
      word_valid[ch] = 1'b0;
      word_data[ch]  = '0;
      word_keep[ch]  = '0;
      word_last[ch]  = 1'b0;
      if (ent_count[ch] > 0 && ent_avail[ch][0] <= cyc) begin
        int id;
        int index;
        id = ent_id[ch][0];
        index = ent_index[ch][0];
        word_valid[ch] = 1'b1;
        word_data[ch] = {id[15:0], index[15:0]};
        word_last[ch] = (index == words_of(frame_len[id]) - 1);
        word_keep[ch] = word_last[ch] ? last_keep(frame_len[id]) : 4'b1111;
      end
    end
  end

  task automatic channel_step();
    for (int ch = 0; ch < 2; ch++) begin
      if (chan_word_ready[ch]) begin
        if (!word_valid[ch]) begin
          fail($sformatf("channel %0d popped while empty", ch));
        end else begin
          ent_index[ch][0]++;
          if (ent_index[ch][0] == words_of(frame_len[ent_id[ch][0]])) chan_remove_front(ch);
        end
      end
      if (chan_start[ch]) begin
        if (reserved_id[ch] < 0) begin
          fail($sformatf("start without a reservation on channel %0d", ch));
        end else begin
          int c;
          c = frame_class[reserved_id[ch]];
          if (head_id(c) != reserved_id[ch]) fail("started frame is not the head of its class");
          queue_head[c] = (queue_head[c] + 1) % QueueDepth;
          queue_count[c]--;
        end
        reserved_id[ch] = -1;
      end
      if (chan_cancel[ch]) begin
        if (reserved_id[ch] < 0) fail($sformatf("cancel without a reservation on channel %0d", ch));
        else if (ent_count[ch] > 0 && ent_id[ch][ent_count[ch]-1] == reserved_id[ch])
          ent_count[ch]--;
        else fail("cancelled frame missing from its channel");
        reserved_id[ch] = -1;
      end
      if (chan_discard[ch]) begin
        if (ch != ChanPreemptable || ent_count[ch] == 0) begin
          fail($sformatf("discard on channel %0d without a started frame", ch));
        end else begin
          frame_discarded[ent_id[ch][0]] = 1;
          chan_remove_front(ch);
        end
      end
      if (reserve_valid[ch]) begin
        int id;
        id = head_id(reserve_class[ch]);
        if (id < 0) fail("reservation of an empty class");
        if (reserved_id[ch] >= 0) fail($sformatf("second reservation on channel %0d", ch));
        if (ent_count[ch] == 2) begin
          fail($sformatf("channel %0d overflow", ch));
        end else begin
          ent_id[ch][ent_count[ch]] = id;
          ent_index[ch][ent_count[ch]] = 0;
          ent_avail[ch][ent_count[ch]] = cyc + $urandom_range(1, ChanLatencyMax);
          ent_count[ch]++;
        end
        reserved_id[ch] = id;
      end
    end
  endtask

  // PORT MONITOR AND FRAGMENT LOG
  int frag_count;
  int frag_first     [MaxFrags];  // cycle of the first word
  int frag_last_cyc  [MaxFrags];
  int frag_id        [MaxFrags];
  int frag_bytes     [MaxFrags];
  int frag_express   [MaxFrags];
  int frag_startbit  [MaxFrags];
  int frag_final     [MaxFrags];
  int frag_frame_cnt [MaxFrags];
  int frag_frag_cnt  [MaxFrags];
  int frag_min       [MaxFrags];  // minimum non-final fragment when it started

  logic in_frag;
  int   cur_id;
  int   cur_index;
  logic [6:0] cur_sideband;

  // Preemptable stream state for the sideband rules
  logic pre_open;
  int   pre_id;
  int   pre_frame_cnt;
  int   pre_next_frag;
  logic pre_seen;
  int   pre_last_cnt;

  // Shaper charge per class: the start event's bytes, replaced by a cut event
  int charge_bytes[Classes];

  int cuts;
  int afs_prev;  // ADD_FRAG_SIZE in the cycle before, which a fragment starting now takes

  // Frame started last in each class, for the order check
  int last_started[Classes];

  task automatic monitor_reset();
    in_frag = 0;
    pre_open = 0;
    pre_seen = 0;
    for (int c = 0; c < Classes; c++) begin
      charge_bytes[c] = -1;
      last_started[c] = -1;
    end
  endtask

  task automatic end_fragment(input int n);
    int id;
    int bytes;
    id = frag_id[n];
    bytes = frag_bytes[n];
    if (frag_final[n] != (frame_sent[id] == frame_len[id]))
      fail($sformatf("fragment %0d of frame %0d: final %0d with %0d of %0d bytes sent", n, id,
                     frag_final[n], frame_sent[id], frame_len[id]));
    if (frag_express[n]) begin
      if (!frag_startbit[n] || !frag_final[n] || frag_frame_cnt[n] != 0 || frag_frag_cnt[n] != 0)
        fail($sformatf("express fragment %0d has sideband %0d%0d %0d %0d", n, frag_startbit[n],
                       frag_final[n], frag_frame_cnt[n], frag_frag_cnt[n]));
      if (bytes != frame_len[id]) fail($sformatf("express frame %0d was cut", id));
    end else begin
      if (!preempt_en) begin
        if (frag_startbit[n]) fail($sformatf("preemptable start fragment %0d while disabled", n));
      end
      if (frag_startbit[n]) begin
        if (pre_open) fail($sformatf("frame %0d started before frame %0d finished", id, pre_id));
        if (pre_seen && frag_frame_cnt[n] != (pre_last_cnt + 1) % 4)
          fail($sformatf("frame count %0d after %0d", frag_frame_cnt[n], pre_last_cnt));
        pre_seen = 1;
        pre_last_cnt = frag_frame_cnt[n];
        pre_id = id;
        pre_frame_cnt = frag_frame_cnt[n];
        pre_next_frag = 0;
      end else begin
        if (!pre_open || pre_id != id)
          fail($sformatf("continuation %0d of frame %0d without its frame open", n, id));
        if (frag_frame_cnt[n] != pre_frame_cnt || frag_frag_cnt[n] != pre_next_frag)
          fail($sformatf("continuation %0d counts %0d %0d, expected %0d %0d", n,
                         frag_frame_cnt[n], frag_frag_cnt[n], pre_frame_cnt, pre_next_frag));
        pre_next_frag = (pre_next_frag + 1) % 4;
      end
      if (!frag_final[n]) begin
        if (bytes % 4 != 0) fail($sformatf("fragment %0d ends off a word boundary", n));
        if (bytes < frag_min[n])
          fail($sformatf("fragment %0d carries %0d bytes", n, bytes));
        if (frame_len[id] - frame_sent[id] < 60)
          fail($sformatf("fragment %0d leaves %0d bytes", n, frame_len[id] - frame_sent[id]));
      end
      pre_open = !frag_final[n];
      if (!frag_final[n]) cuts++;
    end
    if (charge_bytes[frame_class[id]] != bytes + 24)
      fail($sformatf("fragment %0d of %0d bytes charged %0d wire bytes", n, bytes,
                     charge_bytes[frame_class[id]]));
    charge_bytes[frame_class[id]] = -1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_reset();
      for (int ch = 0; ch < 2; ch++) begin
        ent_count[ch]   = 0;
        reserved_id[ch] = -1;
      end
      for (int c = 0; c < Classes; c++) queue_count[c] = 0;
      if (cyc > 0 && tx_valid !== 1'b0) fail("tx_valid_o high in reset");
    end else begin
      // Charge events
      if (frag_start.valid) begin
        if (charge_bytes[frag_start.tclass] != -1) fail("fragment start while one is charged");
        charge_bytes[frag_start.tclass] = int'(frag_start.wire_bytes);
      end
      if (frag_cut.valid) charge_bytes[frag_cut.tclass] = int'(frag_cut.wire_bytes);

      // Port words
      if (tx_valid && tx_ready) begin
        int id;
        int index;
        id = int'(tx_data[31:16]);
        index = int'(tx_data[15:0]);
        if (!in_frag) begin
          in_frag = 1;
          cur_id = id;
          cur_index = index;
          cur_sideband = {tx_express, tx_start, tx_frame_cnt, tx_frag_cnt, 1'b0};
          frag_first[frag_count] = cyc;
          frag_id[frag_count] = id;
          frag_bytes[frag_count] = 0;
          frag_express[frag_count] = tx_express;
          frag_startbit[frag_count] = tx_start;
          frag_frame_cnt[frag_count] = tx_frame_cnt;
          frag_frag_cnt[frag_count] = tx_frag_cnt;
          frag_min[frag_count] = min_fragment(afs_prev);
          if (id >= frames_pushed) fail($sformatf("unknown frame %0d", id));
          else if (index == 0 && id <= last_started[frame_class[id]])
            fail($sformatf("frame %0d of class %0d started after frame %0d", id, frame_class[id],
                           last_started[frame_class[id]]));
          if (id < frames_pushed && index == 0) last_started[frame_class[id]] = id;
          if (id < frames_pushed && index * 4 != frame_sent[id])
            fail($sformatf("frame %0d resumed at word %0d after %0d bytes", id, index,
                           frame_sent[id]));
        end else begin
          if (id != cur_id || index != cur_index + 1)
            fail($sformatf("word %0d of frame %0d follows word %0d of frame %0d", index, id,
                           cur_index, cur_id));
          if ({tx_express, tx_start, tx_frame_cnt, tx_frag_cnt, 1'b0} != cur_sideband)
            fail("sideband changed within a fragment");
          cur_index = index;
        end
        if (id < frames_pushed) begin
          logic frame_last;
          frame_last = (index == words_of(frame_len[id]) - 1);
          if (tx_keep !== (frame_last ? last_keep(frame_len[id]) : 4'b1111))
            fail($sformatf("tx_keep %b on word %0d of frame %0d", tx_keep, index, id));
          frame_sent[id] += frame_last ? (frame_len[id] - 4 * index) : 4;
          frag_bytes[frag_count] += frame_last ? (frame_len[id] - 4 * index) : 4;
          if (!tx_last && (tx_final !== tx_express))
            fail("tx_final_o set before the last word of a preemptable fragment");
          if (frame_last && !tx_last) fail("frame ended without tx_last_o");
        end
        if (tx_last) begin
          in_frag = 0;
          frag_final[frag_count] = tx_final;
          frag_last_cyc[frag_count] = cyc;
          end_fragment(frag_count);
          if (frame_sent[cur_id] == frame_len[cur_id]) frame_done[cur_id] = 1;
          frag_count++;
        end
      end

      // Discard
      if (tx_discard.valid) begin
        if (tx_discard.reason != DropRemainder) fail("discard with a wrong reason");
        if (!pre_open) fail("discard without a preempted frame");
        else if (int'(tx_discard.tclass) != frame_class[pre_id]) fail("discard of a wrong class");
        pre_open = 0;
      end

      // Advance registers
      if (release_advance !== '0) fail("release_advance not zero");
      afs_prev = add_frag_size;

      channel_step();
    end
  end

  // SCENARIO HELPERS
  task automatic defaults();
    for (int c = 0; c < Classes; c++) begin
      gate_open[c]   = 1'b1;
      time_left[c]   = TimeLeftFull;
      longest[c]     = TimeLeftFull;
      released[c]    = TimeLeftFull;
      preemptable[c] = (c < 4);
    end
    hold = 1'b0;
    step = 1'b0;
    tx_ready = 1'b1;
    verified = 1'b1;
    preempt_en = 1'b1;
    add_frag_size = 2'd0;
  endtask

  function automatic logic quiet();
    return !in_frag && ent_count[0] == 0 && ent_count[1] == 0 && !remainder_valid && queues_empty();
  endfunction

  // Index of the n-th fragment of frame id, or -1
  function automatic int find_frag(input int id, input int n);
    int seen;
    seen = 0;
    for (int i = 0; i < frag_count; i++) begin
      if (frag_id[i] == id) begin
        if (seen == n) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int frags_of(input int id);
    int count;
    count = 0;
    for (int i = 0; i < frag_count; i++) if (frag_id[i] == id) count++;
    return count;
  endfunction

  task automatic expect_eq(input int seen, input int expected, input string what);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endtask

  // SCENARIOS
  // A preemptable frame of length bytes starts on an idle wire and an express frame of 60 bytes
  // becomes eligible `delay` cycles after the preemptable frame's sample.
  task automatic cut_case(input int r, input int afs, input int length, input int delay);
    int p;
    int e;
    int sample;
    int start;
    int words;
    int cut_end;
    int express_start;
    int f;
    rate = r[1:0];
    add_frag_size = afs[1:0];
    idle(3);
    sample = cyc;
    p = push(2, length);
    idle(delay);
    e = push(6, 60);
    drain();

    start = sample + Lead;
    f = find_frag(p, 0);
    if (f < 0) begin
      fail($sformatf("frame of %0d bytes never sent", length));
      return;
    end
    expect_eq(frag_first[f], start, $sformatf("start of %0d-byte frame", length));
    words = expect_cut(start, r, sample + delay + 2, length, length, afs);
    if (words == 0) begin
      expect_eq(frags_of(p), 1, $sformatf("fragments of %0d-byte frame", length));
      cut_end = start + wire_cycles(length, r);
    end else begin
      expect_eq(frags_of(p), 2, $sformatf("fragments of %0d-byte frame", length));
      expect_eq(frag_bytes[f], 4 * words, $sformatf("first fragment of %0d-byte frame", length));
      cut_end = start + wire_cycles(4 * words, r);
    end
    express_start = (sample + delay + Lead > cut_end) ? sample + delay + Lead : cut_end;
    if ((sample + delay + 2 < start + 1) && words != 0 && start + 11 > express_start)
      express_start = start + 11;
    expect_eq(frag_first[find_frag(e, 0)], express_start,
              $sformatf("express start behind %0d-byte frame at rate %0d", length, r));
    if (words != 0) begin
      int last_word;
      int resume;
      last_word = start + (words - 1) * slot_of(r);
      resume = express_start + wire_cycles(60, r);
      if (last_word + 14 > resume) resume = last_word + 14;
      f = find_frag(p, 1);
      expect_eq(frag_first[f], resume, $sformatf("resume of %0d-byte frame", length));
      expect_eq(frag_bytes[f], length - 4 * words, "remainder bytes");
    end
  endtask

  // Express blocking: the largest frame that cannot be cut starts one cycle before the express
  // frame's release instant.
  int measured_worst[4][4];

  task automatic blocking_case(input int r, input int afs);
    int p;
    int e;
    int sample;
    int wait_cycles;
    rate = r[1:0];
    add_frag_size = afs[1:0];
    idle(3);
    sample = cyc;
    p = push(1, 119 + 64 * afs);
    idle(1);
    e = push(7, 60);
    drain();
    expect_eq(frags_of(p), 1, "fragments of the largest uncut frame");
    wait_cycles = frag_first[find_frag(e, 0)] - (sample + 1 + Lead);
    measured_worst[r][afs] = wait_cycles;
    expect_eq(wait_cycles, blocking_bound(r, afs), $sformatf(
              "express wait at rate %0d addFragSize %0d", r, afs));
    expect_eq(int'(hold_advance), (blocking_bound(r, afs) * 32 + 9) / 10, $sformatf(
              "hold_advance at rate %0d addFragSize %0d", r, afs));
  endtask

  // Several express frames cut one long frame, so the fragment count wraps.
  task automatic many_cuts_case(input int r);
    int p;
    int e[6];
    rate = r[1:0];
    add_frag_size = 2'd0;
    idle(3);
    p = push(3, 1500);
    idle(Lead + 30 * slot_of(r));
    for (int i = 0; i < 6; i++) begin
      e[i] = push(5, 64);
      idle(50 * slot_of(r));
    end
    drain();
    if (frags_of(p) < 6) fail($sformatf("1500-byte frame cut into only %0d fragments", frags_of(p)));
  endtask

  // Hold ahead of an express window: the hold takes effect the hold advance before the window,
  // a 119-byte preemptable frame starts one cycle before the hold, and a backlogged preemptable
  // class waits. The express frame must start exactly at the window.
  task automatic hold_case(input int r);
    int window;
    int hold_at;
    int sample;
    int e;
    int p;
    int backlog[4];
    rate = r[1:0];
    add_frag_size = 2'd0;
    idle(3);
    gate_open[6] = 1'b0;
    sample = cyc;
    window = sample + 200 + blocking_bound(r, 0);
    hold_at = window - blocking_bound(r, 0);
    e = push(6, 100);
    // The 119-byte frame is sampled at hold_at - 13 and starts at hold_at - 1.
    while (cyc < hold_at - 13) idle(1);
    p = push(2, 119);
    idle(1);
    for (int i = 0; i < 4; i++) backlog[i] = push(1, 300);
    while (cyc < hold_at - Lead) idle(1);
    hold = 1'b1;
    while (cyc < window - Lead) idle(1);
    gate_open[6] = 1'b1;
    idle(400 * slot_of(r));
    // Preemptable fragments never start while the hold is in force at their instant.
    for (int i = 0; i < frag_count; i++) begin
      if (!frag_express[i] && frag_first[i] >= hold_at)
        fail($sformatf("preemptable fragment %0d started at %0d under the hold from %0d", i,
                       frag_first[i], hold_at));
    end
    hold = 1'b0;
    drain();
    expect_eq(frag_first[find_frag(p, 0)], hold_at - 1, "last preemptable start before the hold");
    expect_eq(frag_first[find_frag(e, 0)], window, $sformatf("express window at rate %0d", r));
  endtask

  // A hold seen while a preemptable frame is on the wire: the frame yields at its first legal
  // boundary after the hold is seen, and its remainder resumes exactly one lead after the hold is
  // seen released.
  task automatic hold_yield_case(input int r);
    int p;
    int sample;
    int start;
    int seen;
    int released;
    int words;
    rate = r[1:0];
    add_frag_size = 2'd0;
    idle(3);
    sample = cyc;
    p = push(2, 600);
    start = sample + Lead;
    while (cyc < start + 20 * slot_of(r)) idle(1);
    seen = cyc;
    hold = 1'b1;
    idle(300 * slot_of(r));
    expect_eq(frags_of(p), 1, "fragments sent under the hold");
    released = cyc;
    hold = 1'b0;
    drain();
    words = expect_cut(start, r, seen, 600, 600, 0);
    expect_eq(frag_bytes[find_frag(p, 0)], 4 * words, "fragment cut by the hold");
    expect_eq(frag_first[find_frag(p, 1)], released + Lead, "resume after the hold");
  endtask

  // tx_ready_i low in the planned start cycle of a remainder
  task automatic ready_low_case(input int r);
    int p;
    int e;
    int sample;
    int start;
    int words;
    int resume;
    rate = r[1:0];
    add_frag_size = 2'd0;
    idle(3);
    sample = cyc;
    p = push(2, 400);
    idle(2);
    e = push(6, 60);
    start = sample + Lead;
    words = expect_cut(start, r, sample + 4, 400, 400, 0);
    resume = start + wire_cycles(4 * words, r) + wire_cycles(60, r);
    while (cyc < resume) idle(1);
    tx_ready = 1'b0;
    idle(1);
    tx_ready = 1'b1;
    drain();
    expect_eq(frags_of(p), 2, "fragments after a refused resume");
    expect_eq(frag_first[find_frag(p, 1)], resume + 13, "resume after a refused start");
  endtask

  // mac_verified_i falls while a preemptable frame is on the wire: no cut, and the class's next
  // frame leaves express after it.
  task automatic verified_mid_fragment_case(input int r);
    int p;
    int q;
    int e;
    int sample;
    rate = r[1:0];
    idle(3);
    sample = cyc;
    p = push(2, 600);
    idle(Lead + 5 * slot_of(r));
    verified = 1'b0;
    idle(1);
    e = push(6, 60);
    q = push(2, 80);
    drain();
    expect_eq(frags_of(p), 1, "fragments after verification fell");
    expect_eq(frag_express[find_frag(p, 0)], 0, "sideband of the frame on the wire");
    expect_eq(frag_first[find_frag(e, 0)], sample + Lead + wire_cycles(600, r),
              "express frame behind the uncut frame");
    expect_eq(frag_express[find_frag(q, 0)], 1, "next frame of the class");
    verified = 1'b1;
    idle(4);
  endtask

  // mac_verified_i is low for one cycle while a preemptable frame is on the wire, so the class's
  // next frame is sampled as express. It must not leave before the last fragment of the first.
  task automatic reactivation_case(input int r);
    int p;
    int q;
    int last;
    rate = r[1:0];
    idle(3);
    p = push(2, 600);
    q = push(2, 80);
    idle(Lead + 20 * slot_of(r));
    verified = 1'b0;
    idle(1);
    verified = 1'b1;
    drain();

    last = find_frag(p, frags_of(p) - 1);
    if (last < 0) begin
      fail("frame on the wire never sent");
      return;
    end
    if (frag_first[find_frag(q, 0)] <= frag_last_cyc[last])
      fail($sformatf("class's next frame overtook the frame on the wire at rate %0d", r));
    $display("reactivation at rate %0d: %0d fragments before the next frame", r, frags_of(p));
    idle(4);
  endtask

  // A remainder pending when mac_verified_i falls, or when its class is made express, finishes
  // as one continuation before the class's next frame, although an express frame is eligible.
  task automatic pending_change_case(input int r, input int kind);
    int p;
    int e;
    int e2;
    int q;
    int resume;
    rate = r[1:0];
    idle(3);
    p = push(2, 1000);
    idle(Lead + 20 * slot_of(r));
    e = push(6, 200);
    while (!remainder_valid) idle(1);
    if (kind == 0) verified = 1'b0;
    else preemptable[2] = 1'b0;
    q = push(2, 70);
    while (frags_of(p) < 1) idle(1);
    while (!(in_frag && cur_id == p)) idle(1);
    if (kind == 0) e2 = push(7, 60);
    drain();
    expect_eq(frags_of(p), 2, "fragments of the pending frame");
    resume = find_frag(p, 1);
    expect_eq(frag_express[resume], 0, "remainder sideband");
    if (frag_first[find_frag(q, 0)] < frag_last_cyc[resume])
      fail("the class's next frame overtook its remainder");
    expect_eq(frag_express[find_frag(q, 0)], 1, "class's next frame is express");
    if (kind == 0 && frag_first[find_frag(e2, 0)] < frag_last_cyc[resume])
      fail("express frame cut the remainder while preemption was off");
    verified = 1'b1;
    preemptable[2] = 1'b1;
    idle(4);
  endtask

  // The remainder's gate stays closed and its class's longest window shrinks. A window that just
  // holds a 60-byte fragment with the 3.3 ns margin (61 ns at 10 Gb/s) keeps it, one nanosecond
  // less discards it, and another preemptable
  // class sends afterwards with the next frame count. With held_only the open window stays long and
  // only the released window shrinks, because a remainder starts only where no hold is in force
  // while preemption is active.
  task automatic discard_case(input bit held_only);
    int p;
    int e;
    int other;
    rate = 2'd3;
    idle(3);
    p = push(2, 1000);
    idle(Lead + 20);
    e = push(6, 60);
    while (!remainder_valid) idle(1);
    gate_open[2] = 1'b0;
    if (!held_only) longest[2] = TimeLeftWidth'(61);
    released[2] = TimeLeftWidth'(61);
    idle(300);
    if (!remainder_valid) fail("remainder discarded although a window holds a 60-byte fragment");
    if (!held_only) longest[2] = TimeLeftWidth'(60);
    released[2] = TimeLeftWidth'(60);
    idle(10);
    if (remainder_valid) fail("remainder kept with no usable window");
    if (!frame_discarded[p]) fail("channel not told to discard the remainder");
    if (held_only) begin
      drain();
    end else begin
      other = push(3, 100);
      drain();
      expect_eq(frags_of(other), 1, "frame after the discard");
    end
    gate_open[2] = 1'b1;
    longest[2] = TimeLeftFull;
    released[2] = TimeLeftFull;
  endtask

  // A time change held on step_i for 16 cycles, as the gate engine gives it, cuts the fragment on
  // the wire. The remainder's first planned start, 14 cycles after the last word, falls in the
  // cancelled starts, so the remainder is sampled again the cycle after and leaves 13 cycles later.
  task automatic step_resume_case();
    int p;
    int first;
    int resume;
    rate = 2'd3;
    idle(3);
    p = push(2, 1500);
    while (!in_frag) idle(1);
    idle(100);
    step = 1'b1;
    idle(16);
    step = 1'b0;
    drain();
    expect_eq(frags_of(p), 2, "fragments after a time change");
    first = find_frag(p, 0);
    resume = find_frag(p, 1);
    if (first >= 0 && resume >= 0) begin
      $display("step_resume: last word %0d, remainder %0d", frag_last_cyc[first], frag_first[resume]);
      expect_eq(frag_first[resume], frag_last_cyc[first] + 14 + 13, "remainder after a time change");
    end
  endtask

  // A remainder that cannot finish before its gate closes is cut at the last legal boundary
  // before the close, and the rest waits for more time.
  task automatic close_cut_case();
    int p;
    int e;
    int f;
    rate = 2'd3;
    idle(3);
    p = push(2, 1000);
    idle(Lead + 20);
    e = push(6, 60);
    while (!remainder_valid) idle(1);
    time_left[2] = TimeLeftWidth'(400);
    while (frags_of(p) < 2) idle(1);
    idle(200);
    time_left[2] = TimeLeftFull;
    drain();
    f = find_frag(p, 1);
    // 400 ns hold 500 byte times, less 12 of overhead, on a word boundary
    expect_eq(frag_bytes[f], 488, "fragment cut before the close");
    expect_eq(frags_of(p), 3, "fragments of the frame cut before the close");
  endtask

  // A preemptable frame of a higher class waits behind a remainder and leaves 13 cycles after
  // the remainder's last word, from the first sample in which the remainder's class is unmasked.
  task automatic after_remainder_case(input int r);
    int p;
    int e;
    int q;
    int f;
    int last;
    int free;
    rate = r[1:0];
    idle(3);
    p = push(2, 1000);
    idle(Lead + 20 * slot_of(r));
    e = push(6, 60);
    while (!remainder_valid) idle(1);
    q = push(3, 200);
    drain();
    f = find_frag(p, frags_of(p) - 1);
    last = frag_last_cyc[f];
    free = frag_first[f] + wire_cycles(frag_bytes[f], r);
    expect_eq(frag_first[find_frag(q, 0)], (free > last + 13) ? free : last + 13,
              "preemptable frame after a remainder");
  endtask

  // Reset while a remainder is pending, then a frame sampled in the first cycle after reset.
  int reset_frames;

  task automatic reset_case();
    int p;
    int e;
    int q;
    int sample;
    rate = 2'd3;
    idle(3);
    p = push(2, 1000);
    idle(Lead + 20);
    e = push(6, 300);
    while (!remainder_valid) idle(1);
    idle(5);
    rst_n = 1'b0;
    idle(4);
    if (tx_valid) fail("tx_valid_o high in reset");
    rst_n = 1'b1;
    in_frag = 0;
    reset_frames = frames_pushed;
    sample = cyc;
    q = push(3, 200);
    drain();
    expect_eq(frag_first[find_frag(q, 0)], sample + Lead, "first frame after reset");
    expect_eq(frag_frame_cnt[find_frag(q, 0)], 0, "frame count after reset");
  endtask

  // Mixed express and preemptable traffic with holds, steps, refused starts, rate changes,
  // status changes and verification drops, checked by the monitor alone
  task automatic random_case(input int cycles);
    int cuts_before;
    cuts_before = cuts;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      step = 1'b0;
      // About half the line rate at every rate
      if ($urandom_range(0, 120 * slot_of(rate)) == 0) begin
        int c;
        c = $urandom_range(0, Classes - 1);
        if (queue_count[c] < 6)
          void'(push(
              c, (c < 4 && $urandom_range(0, 1) == 0) ? $urandom_range(120, 1518) :
                 $urandom_range(60, 260)
          ));
      end
      if ($urandom_range(0, 3000) == 0) rate = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 900) == 0) step = 1'b1;
      if ($urandom_range(0, hold ? 150 : 1500) == 0) hold = ~hold;
      if ($urandom_range(0, 4000) == 0) verified = ~verified;
      if ($urandom_range(0, 2500) == 0) preemptable[$urandom_range(0, Classes - 1)] ^= 1'b1;
      if ($urandom_range(0, 3000) == 0) add_frag_size = 2'($urandom_range(0, 3));
      tx_ready = in_frag ? 1'b1 : ($urandom_range(0, 6) != 0);
    end
    defaults();
    drain();
    $display("random traffic: %0d cuts", cuts - cuts_before);
    if (cuts - cuts_before < 50) fail("random traffic made fewer than 50 cuts");
  endtask

  // MAIN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    frames_pushed = 0;
    frag_count = 0;
    cuts = 0;
    for (int ch = 0; ch < 2; ch++) begin
      ent_count[ch]   = 0;
      reserved_id[ch] = -1;
    end
    start_up();

    for (int r = 3; r >= 0; r--) begin
      cut_case(r, 0, 119, 2);
      cut_case(r, 0, 120, 2);
      cut_case(r, 0, 123, 2);
      cut_case(r, 0, 124, 2);
      cut_case(r, 0, 600, Lead + 40 * slot_of(r));
      cut_case(r, 0, 600, Lead + 137 * slot_of(r) + 1);
      // The last legal boundary leaves a remainder of exactly 60 bytes.
      cut_case(r, 0, 600, 133 * slot_of(r) + 9);
    end
    cut_case(3, 1, 183, 2);
    cut_case(3, 1, 184, 2);
    cut_case(3, 2, 600, 2);
    cut_case(0, 3, 700, 2);
    cut_case(3, 3, 700, Lead + 70);
    add_frag_size = 2'd0;

    for (int r = 0; r < 4; r++) for (int afs = 0; afs < 4; afs++) blocking_case(r, afs);
    add_frag_size = 2'd0;
    for (int r = 0; r < 4; r++) begin
      for (int afs = 0; afs < 4; afs++)
        $display("express wait at rate %0d addFragSize %0d: %0d cycles, bound %0d", r, afs,
                 measured_worst[r][afs], blocking_bound(r, afs));
    end

    many_cuts_case(3);
    many_cuts_case(1);
    for (int r = 3; r >= 0; r--) hold_case(r);
    hold_yield_case(3);
    hold_yield_case(0);
    ready_low_case(3);
    ready_low_case(0);
    verified_mid_fragment_case(3);
    reactivation_case(3);
    reactivation_case(1);
    pending_change_case(3, 0);
    pending_change_case(3, 1);
    pending_change_case(2, 0);
    after_remainder_case(3);
    after_remainder_case(0);
    discard_case(1'b0);
    discard_case(1'b1);
    step_resume_case();
    close_cut_case();
    reset_case();
    random_case(400000);

    // Frames queued before the reset in reset_case were flushed by it
    for (int id = reset_frames; id < frames_pushed; id++)
    if (!frame_done[id] && !frame_discarded[id])
      fail($sformatf("frame %0d of %0d bytes: %0d sent", id, frame_len[id], frame_sent[id]));
    $display("%0d frames, %0d fragments, %0d cycles", frames_pushed, frag_count, cyc);
    finish_test();
  end

endmodule
