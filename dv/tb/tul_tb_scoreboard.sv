`timescale 1ps / 1ps

package tul_tb_scoreboard_pkg;
  import tul_tb_pkg::*;
  import tul_tb_model_pkg::*;
  import tul_tb_gate_model_pkg::*;

  localparam int StatDepth = 1 << 14;
  localparam int GapDepth  = 1 << 16;

  // STATISTICS
  int     stat_count [ClassCount];
  longint stat_bytes [ClassCount];
  longint stat_port  [ClassCount][StatDepth];
  longint stat_wire  [ClassCount][StatDepth];
  longint gap_list   [GapDepth];
  int     gap_count;
  longint tag_port   [MaxFrames];
  int     frames_checked;

  function automatic void sb_init();
    for (int c = 0; c < ClassCount; c++) begin
      stat_count[c] = 0;
      stat_bytes[c] = 0;
    end
    for (int f = 0; f < MaxFrames; f++) tag_port[f] = -1;
    gap_count      = 0;
    frames_checked = 0;
  endfunction

  function automatic void sb_gap(input longint gap);
    if (gap_count < GapDepth) gap_list[gap_count] = gap;
    gap_count++;
  endfunction

  function automatic bit frame_matches(input int frame, input logic [63:0] hash, input int len);
    return fr_len[frame] == len && fr_hash[frame] == hash;
  endfunction

  function automatic string frame_name(input int frame);
    return $sformatf("tag 0x%08h class %0d length %0d",
                     fr_tag[frame], fr_class[frame], fr_len[frame]);
  endfunction

  // An express frame may pass a preemptable class, and any class with a preempted frame pending
  function automatic bit express_passes(input int waiting);
    return ev_tx_express && preempt_en && mac_verified_now &&
           (tul_tb_model_pkg::class_mode[waiting][4] || waiting == mac_open_class);
  endfunction

  // A whole frame whose final word was transferred in this cycle
  function automatic void sb_tx_frame(input longint unsigned cycle, input logic [63:0] hash,
                                      input int len, input logic [31:0] tag,
                                      input longint unsigned port_time, input int fragments,
                                      input bit after_refusal, input longint wire_time);
    int cls;
    int position;
    int frame;
    int head;

    frames_checked++;
    cls      = -1;
    position = -1;

    // Head of a class queue, highest class first
    for (int c = ClassCount - 1; c >= 0; c--) begin
      if (cls < 0 && queue_count[c] > 0 && frame_matches(queue_at(c, 0), hash, len)) begin
        cls      = c;
        position = 0;
      end
    end

    // Deeper in a queue: sent out of order
    if (cls < 0) begin
      for (int c = ClassCount - 1; c >= 0; c--) begin
        for (int k = 1; k < queue_count[c]; k++) begin
          if (cls < 0 && frame_matches(queue_at(c, k), hash, len)) begin
            cls      = c;
            position = k;
          end
        end
      end
      if (cls >= 0 && open_ahead(cls, position)) begin
        for (int k = 0; k < position; k++) take_unfit_head(cls);
        position = 0;
      end else if (cls >= 0) begin
        tb_error($sformatf("frame %s left ahead of %s in its class",
                           frame_name(queue_at(cls, position)),
                           frame_name(queue_at(cls, 0))));
      end
    end

    // Not expected at all
    if (cls < 0) begin
      frame = -1;
      if (tag != 0 && tag_frame[tag % MaxFrames] != 0) frame = tag_frame[tag % MaxFrames] - 1;
      if (frame >= 0 && fr_tag[frame] == tag) begin
        case (fr_fate[frame])
          FateLeft:    tb_error($sformatf("frame %s left twice", frame_name(frame)));
          FateFlushed: tb_error($sformatf("frame %s left after a reset flushed it",
                                          frame_name(frame)));
          FatePending: tb_error($sformatf("frame %s left before its tlast was accepted",
                                          frame_name(frame)));
          FateQueued:  tb_error($sformatf("frame %s left with wrong content (length %0d)",
                                          frame_name(frame), len));
          default:     tb_error($sformatf("frame %s left although it was dropped (fate %0d)",
                                          frame_name(frame), fr_fate[frame]));
        endcase
      end else begin
        tb_error($sformatf("unknown frame left: tag 0x%08h length %0d port time %0d",
                           tag, len, port_time));
      end
      return;
    end

    frame = queue_at(cls, position);

    // Store and forward
    if (port_time < fr_tlast_cycle[frame] + TxLeadCycles + 1) begin
      tb_error($sformatf("frame %s started at %0d, earlier than %0d cycles after its tlast (%0d)",
                         frame_name(frame), port_time, TxLeadCycles + 1, fr_tlast_cycle[frame]));
    end

    // Strict priority over frames eligible in the same sample
    if (!after_refusal && fragments == 1) begin
      for (int c = ClassCount - 1; c > cls; c--) begin
        if (head_certainly_eligible(c, longint'(port_time) - TxLeadCycles) &&
            !express_passes(c)) begin
          head = queue_at(c, 0);
          tb_error($sformatf("frame %s sent at %0d ahead of %s, eligible since %0d",
                             frame_name(frame), port_time, frame_name(head),
                             fr_tlast_cycle[head] + StoreLatencyMax));
        end
      end
    end

    // Statistics
    if (stat_count[cls] < StatDepth) begin
      stat_port[cls][stat_count[cls]] = longint'(port_time);
      stat_wire[cls][stat_count[cls]] = wire_time;
    end
    stat_count[cls]++;
    stat_bytes[cls] += longint'(len);
    tag_port[fr_tag[frame] % MaxFrames] = longint'(port_time);

    model_frame_left(cls, position);
  endfunction

  // End of test: every frame predicted to leave has left
  function automatic void sb_final_check();
    int missing;
    missing = 0;
    for (int c = 0; c < ClassCount; c++) begin
      for (int k = 0; k < queue_count[c]; k++) begin
        missing++;
        if (missing <= 20) begin
          tb_error($sformatf("frame %s (tlast %0d) never left", frame_name(queue_at(c, k)),
                             fr_tlast_cycle[queue_at(c, k)]));
        end
      end
    end
    if (missing > 20) tb_error($sformatf("%0d frames never left in total", missing));
    gm_final_check();
  endfunction

endpackage
