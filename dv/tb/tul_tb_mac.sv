`timescale 1ps / 1ps

module tul_tb_mac
  import tul_tb_pkg::*;
  import tul_tb_model_pkg::*;
  import tul_tb_scoreboard_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        tx_valid_i,
  output logic        tx_ready_o,
  input  logic [31:0] tx_data_i,
  input  logic [3:0]  tx_keep_i,
  input  logic        tx_last_i,
  input  logic        tx_express_i,
  input  logic        tx_start_i,
  input  logic [1:0]  tx_frame_cnt_i,
  input  logic [1:0]  tx_frag_cnt_i,
  input  logic        tx_final_i,
  output logic [1:0]  link_rate_o,
  output logic        verified_o
);

  // SETTINGS
  logic [1:0] rate_setting = 2'd3;
  bit         verified_setting = 1'b0;
  int         ready_mode = ReadyAlways;
  int         ready_percent = 0;
  int         drop_start_countdown = 0;
  int         refused_count = 0;
  int         fragment_count = 0;
  int         refuse_after_cut = 0;     // start attempts to refuse right after a cut
  int         refuse_continuation = 0;  // continuation first words to refuse
  bit         refuse_armed = 1'b0;

  // FRAGMENT IN PROGRESS
  bit              in_fragment = 1'b0;
  longint          fragment_start;
  int              fragment_period;
  logic [1:0]      fragment_rate;
  int              fragment_words;
  int              fragment_bytes;
  logic [6:0]      fragment_sideband;  // {express, start, frame count, fragment count, final}
  logic [31:0]     fragment_first_data;
  bit              expect_valid_low = 1'b0;
  bit              refused_since_start = 1'b0;
  bit              fragment_after_refusal;
  bit              wire_used = 1'b0;

  // EXPRESS FRAME
  logic [63:0]     express_hash;

  // PREEMPTABLE FRAME
  bit              preempted_open = 1'b0;
  logic [63:0]     preempt_hash;
  int              preempt_len;
  logic [31:0]     preempt_tag;
  longint          preempt_port_time;
  bit              preempt_after_refusal;
  int              preempt_fragments;
  logic [1:0]      preempt_frame_cnt;
  logic [1:0]      preempt_next_frag;
  bit              preempt_seen = 1'b0;
  logic [1:0]      preempt_last_frame_cnt;
  logic [1:0]      preempt_rate;
  int              preempt_class;

  // PREEMPTION ACTIVITY
  // A start may follow its selection sample by the lead, so activity is judged over that window.
  localparam longint ActiveSlackCycles = TxLeadCycles + 2;
  bit              active_now = 1'b0;
  longint          active_last = -1000;  // last cycle preemption was active

  // FRAGMENT LOG
  localparam int   LogDepth = 8192;
  int              log_count = 0;
  longint          log_port [LogDepth];
  int              log_bytes [LogDepth];
  logic [6:0]      log_sideband [LogDepth];
  logic [31:0]     log_tag [LogDepth];
  int              cut_count = 0;
  int              abandoned_count = 0;

  initial begin
    tx_ready_o  = 1'b1;
    link_rate_o = 2'd3;
    verified_o  = 1'b0;
  end

  // READY DRIVE
  // tx_valid_o of the next cycle is visible here, so a planned start can be refused.
  always @(negedge clk_i) begin
    longint upcoming;
    bit     slot;
    bit     ready;
    upcoming = longint'(tb_now()) + 1;
    slot     = in_fragment &&
               upcoming == fragment_start + longint'(fragment_words * fragment_period);
    ready    = 1'b1;
    if (!slot) begin
      if (ready_mode == ReadyRandom && int'($urandom % 100) < ready_percent) ready = 1'b0;
      if (!in_fragment && tx_valid_i && drop_start_countdown > 0) begin
        drop_start_countdown--;
        if (drop_start_countdown == 0) ready = 1'b0;
      end
      if (!in_fragment && tx_valid_i && refuse_armed) begin
        ready        = 1'b0;
        refuse_armed = 1'b0;
      end else if (!in_fragment && tx_valid_i && refuse_continuation > 0 && !tx_express_i &&
                   !tx_start_i) begin
        ready = 1'b0;
        refuse_continuation--;
      end
    end
    tx_ready_o  = ready;
    if (link_rate_o != rate_setting) mac_last_rate_change = upcoming;
    link_rate_o = rate_setting;
    verified_o  = verified_setting;
    mac_rate_now     = rate_setting;
    mac_verified_now = verified_setting;
  end

  function automatic logic [6:0] sideband();
    return {tx_express_i, tx_start_i, tx_frame_cnt_i, tx_frag_cnt_i, tx_final_i};
  endfunction

  // FRAGMENT END
  function automatic void deliver(input logic [63:0] hash, input int len, input logic [31:0] tag,
                                  input longint port_time, input int fragments,
                                  input bit after_refusal, input bit express);
    ev_tx_done       = 1'b1;
    ev_tx_express    = express;
    ev_tx_hash       = hash;
    ev_tx_len        = len;
    ev_tx_tag        = tag;
    ev_tx_port_time  = longint'(port_time);
    ev_tx_fragments  = fragments;
    ev_tx_after_refusal = after_refusal;
    ev_tx_wire       = wire_cycles(len, fragment_rate);
  endfunction

  // Class of a stored frame by its tag, -1 when the model does not know it
  function automatic int class_of_tag(input logic [31:0] tag);
    int frame;
    if (tag == 0 || tag_frame[tag % MaxFrames] == 0) return -1;
    frame = tag_frame[tag % MaxFrames] - 1;
    if (fr_tag[frame] != tag) return -1;
    return fr_class[frame];
  endfunction

  // The encoder drops an incomplete preemptable frame when the next start fragment arrives. The
  // block discards such a remainder and returns its cells, so the model does the same.
  function automatic void abandon_frame(input logic [31:0] tag);
    int frame;
    int cls;
    int position;
    frame = -1;
    if (tag != 0 && tag_frame[tag % MaxFrames] != 0) frame = tag_frame[tag % MaxFrames] - 1;
    if (frame < 0 || fr_tag[frame] != tag || fr_fate[frame] != FateQueued) begin
      tb_error($sformatf("abandoned frame 0x%08h is not a queued frame", tag));
      return;
    end
    cls      = fr_class[frame];
    position = -1;
    for (int k = queue_count[cls] - 1; k >= 0; k--) if (queue_at(cls, k) == frame) position = k;
    if (position != 0) begin
      tb_error($sformatf("abandoned frame 0x%08h was not at the head of class %0d", tag, cls));
      if (position < 0) return;
    end
    queue_remove(cls, position);
    fr_fate[frame] = FateDiscarded;
    return_cells(frame);
    last_activity = tb_now();
    abandoned_count++;
    tb_info($sformatf("preempted frame 0x%08h of class %0d abandoned", tag, cls));
  endfunction

  function automatic void log_fragment(input logic [31:0] tag);
    log_port[log_count % LogDepth]     = fragment_start;
    log_bytes[log_count % LogDepth]    = fragment_bytes;
    log_sideband[log_count % LogDepth] = fragment_sideband;
    log_tag[log_count % LogDepth]      = tag;
    log_count++;
  endfunction

  function automatic void end_fragment(input longint cycle);
    bit         express;
    bit         start;
    logic [1:0] frame_cnt;
    logic [1:0] frag_cnt;
    bit         final_fragment;
    int         min_bytes;
    int         cls;

    {express, start, frame_cnt, frag_cnt, final_fragment} = fragment_sideband;
    in_fragment   = 1'b0;
    mac_wire_free = fragment_start + wire_cycles(fragment_bytes, fragment_rate);
    tb_note($sformatf("fragment %0d..%0d tag 0x%08h %0d bytes, sideband %b, wire free at %0d",
                      fragment_start, cycle, fragment_sideband[5] ? fragment_first_data : preempt_tag,
                      fragment_bytes, fragment_sideband, mac_wire_free));
    wire_used     = 1'b1;
    fragment_count++;

    // Express frames
    if (express) begin
      log_fragment(fragment_first_data);
      if (!start || !final_fragment || frame_cnt != 0 || frag_cnt != 0) begin
        tb_error($sformatf("express fragment at %0d: start %0d final %0d counts %0d %0d",
                           fragment_start, start, final_fragment, frame_cnt, frag_cnt));
      end
      cls = class_of_tag(fragment_first_data);
      if (preempted_open && cls >= 0 && cls == preempt_class) begin
        tb_error($sformatf("express frame of class %0d at %0d overtook its own preempted frame",
                           cls, fragment_start));
      end
      deliver(express_hash, fragment_bytes, fragment_first_data, fragment_start, 1,
              fragment_after_refusal, 1'b1);
      return;
    end

    // Start of a preemptable frame
    if (start) begin
      if (active_last < fragment_start - ActiveSlackCycles) begin
        tb_error($sformatf("preemptable frame at %0d while preemption is not active",
                           fragment_start));
      end
      // A remainder left without a usable window may be discarded, which takes the gate list
      // or a rate change.
      if (preempted_open) begin
        if (!gate_enabled && preempt_rate == fragment_rate) begin
          tb_error($sformatf("new preemptable frame at %0d before the preempted one finished",
                             fragment_start));
        end
        abandon_frame(preempt_tag);
        preempted_open = 1'b0;
        mac_open_class = -1;
      end
      preempt_rate           = fragment_rate;
      if (!preempt_seen && frame_cnt != 2'd0) begin
        tb_error($sformatf("first preemptable frame after reset at %0d has frame count %0d",
                           fragment_start, frame_cnt));
      end
      if (preempt_seen && frame_cnt != preempt_last_frame_cnt + 2'd1) begin
        tb_error($sformatf("frame count %0d at %0d, previous preemptable frame had %0d", frame_cnt,
                           fragment_start, preempt_last_frame_cnt));
      end
      if (frag_cnt != 2'd0) begin
        tb_error($sformatf("start fragment at %0d has fragment count %0d", fragment_start,
                           frag_cnt));
      end
      preempt_seen           = 1'b1;
      preempt_last_frame_cnt = frame_cnt;
      preempt_frame_cnt      = frame_cnt;
      preempt_next_frag      = 2'd0;
      preempt_fragments      = 0;
      preempt_tag            = fragment_first_data;
      preempt_class          = class_of_tag(fragment_first_data);
      preempt_port_time      = fragment_start;
      preempt_after_refusal  = fragment_after_refusal;

    // Continuation
    end else begin
      if (!preempted_open) tb_error($sformatf("continuation at %0d without a preempted frame",
                                               fragment_start));
      if (frame_cnt != preempt_frame_cnt || frag_cnt != preempt_next_frag) begin
        tb_error($sformatf("continuation at %0d has counts %0d %0d, expected %0d %0d",
                           fragment_start, frame_cnt, frag_cnt, preempt_frame_cnt,
                           preempt_next_frag));
      end
      preempt_next_frag = preempt_next_frag + 2'd1;
    end
    preempt_fragments++;
    log_fragment(preempt_tag);

    // Fragment sizes
    min_bytes = final_fragment ? MinFabricBytes : MinFabricBytes + 64 * int'(add_frag_size);
    if (fragment_bytes < min_bytes && !(start && final_fragment)) begin
      tb_error($sformatf("fragment at %0d carries %0d bytes, minimum %0d", fragment_start,
                         fragment_bytes, min_bytes));
    end
    if (!final_fragment && fragment_bytes % 4 != 0) begin
      tb_error($sformatf("non-final fragment at %0d ends off a word boundary", fragment_start));
    end

    // A cut needs active preemption, and a remainder that starts after preemption ended goes
    // out whole.
    if (!final_fragment) begin
      cut_count++;
      if (active_last < cycle - ActiveSlackCycles) begin
        tb_error($sformatf("fragment at %0d was cut while preemption is not active",
                           fragment_start));
      end
      if (refuse_after_cut > 0) begin
        refuse_armed = 1'b1;
        refuse_after_cut--;
      end
    end

    if (final_fragment) begin
      if (preempt_fragments > 1 && preempt_len < 2 * MinFabricBytes + 64 * int'(add_frag_size)) begin
        tb_error($sformatf("frame of %0d bytes was cut", preempt_len));
      end
      if (preempt_fragments > 1) mac_remainder_end = cycle;
      preempted_open = 1'b0;
      mac_open_class = -1;
      deliver(preempt_hash, preempt_len, preempt_tag, preempt_port_time, preempt_fragments,
              preempt_after_refusal, 1'b0);
    end else begin
      preempted_open = 1'b1;
      mac_open_class = preempt_class;
    end
  endfunction

  // WORD
  function automatic void take_word(input longint cycle);
    int bytes;
    // The final flag is read with the last word, because a fragment may be cut after it started
    if (sideband() >> 1 != fragment_sideband >> 1) begin
      tb_error($sformatf("sideband changed within the fragment started at %0d", fragment_start));
    end
    if (tx_express_i && !tx_final_i) begin
      tb_error($sformatf("express word at %0d without tx_final_o", cycle));
    end else if (!tx_express_i && !tx_last_i && tx_final_i) begin
      tb_error($sformatf("preemptable word at %0d has tx_final_o before the last word", cycle));
    end
    if (tx_last_i) fragment_sideband[0] = tx_final_i;
    if (!tx_ready_o) tb_error("testbench dropped tx_ready_i in a slot after the first word");
    if (tx_last_i) begin
      if (!keep_is_final(tx_keep_i)) tb_error($sformatf("last word tx_keep_o %b", tx_keep_i));
      bytes = keep_ones(tx_keep_i);
    end else begin
      if (tx_keep_i != 4'b1111) tb_error($sformatf("tx_keep_o %b on a word before the last",
                                                   tx_keep_i));
      bytes = 4;
    end
    if (fragment_words == 0) fragment_first_data = tx_data_i;
    if (fragment_sideband[6]) begin
      express_hash = hash_word(express_hash, tx_data_i, bytes);
    end else begin
      if (tx_start_i && fragment_words == 0) begin
        preempt_hash = HashInit;
        preempt_len  = 0;
      end
      preempt_hash = hash_word(preempt_hash, tx_data_i, bytes);
      preempt_len += bytes;
    end
    fragment_bytes += bytes;
    fragment_words++;
    if (tx_last_i) end_fragment(cycle);
  endfunction

  // SAMPLE
  always @(posedge clk_i) begin
    longint cycle;
    longint slot;
    cycle = longint'(tb_now());

    active_now = preempt_en && verified_setting && rst_ni;
    if (active_now) active_last = cycle;

    if (!rst_ni) begin
      in_fragment      = 1'b0;
      mac_open_class   = -1;
      refuse_armed     = 1'b0;
      preempted_open   = 1'b0;
      preempt_seen     = 1'b0;
      expect_valid_low = 1'b0;
      wire_used        = 1'b0;
      mac_wire_free    = 0;
      mac_in_fragment  = 1'b0;
    end else begin
      if (expect_valid_low && tx_valid_i) begin
        tb_error("tx_valid_o stayed high after a refused first word");
      end
      expect_valid_low = 1'b0;

      if (in_fragment) begin
        slot = fragment_start + longint'(fragment_words * fragment_period);
        if (cycle == slot) begin
          if (tx_valid_i) begin
            take_word(cycle);
          end else begin
            tb_error($sformatf("word %0d of the fragment started at %0d missing in its slot",
                               fragment_words, fragment_start));
            in_fragment = 1'b0;
          end
        end else if (tx_valid_i) begin
          tb_error($sformatf("tx_valid_o high outside a slot of the fragment started at %0d",
                             fragment_start));
        end
      end else if (tx_valid_i) begin
        if (!tx_ready_o) begin
          refused_count++;
          tb_note("first word refused");
          ev_tx_refused       = 1'b1;
          mac_last_refusal    = cycle;
          refused_since_start = 1'b1;
          expect_valid_low    = 1'b1;
        end else begin
          if (wire_used && cycle < mac_wire_free) begin
            tb_error($sformatf("fragment starts at %0d, the wire is busy until %0d",
                               cycle, mac_wire_free));
          end
          if (wire_used) sb_gap(cycle - mac_wire_free);
          in_fragment            = 1'b1;
          fragment_start         = cycle;
          fragment_rate          = link_rate_o;
          fragment_period        = slot_period(link_rate_o);
          fragment_words         = 0;
          fragment_bytes         = 0;
          fragment_sideband      = sideband();
          fragment_after_refusal = refused_since_start;
          refused_since_start    = 1'b0;
          express_hash           = HashInit;
          ev_tx_start            = 1'b1;
          mac_last_start         = cycle;
          take_word(cycle);
        end
      end
      mac_in_fragment = in_fragment;
    end
  end

endmodule
