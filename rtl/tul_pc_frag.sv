// Preempted frame bookkeeping: remainder, resume candidate, discard and sideband counts.
`include "tul_assert.svh"

module tul_pc_frag
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             active_i,
    input logic       [1:0] add_frag_size_i,
    input gate_info_t       gate_info_i    [Classes],
    input logic             hold_i,
    input link_rate_e       link_rate_i,

    // FRAGMENT EVENTS
    input logic   frame_begin_i,   // first fragment of a preemptable frame started
    input class_t frame_class_i,
    input len_t   frame_length_i,
    input logic   cut_i,
    input len_t   cut_rest_i,
    input logic   resume_book_i,
    input logic   resume_start_i,
    input logic   resume_cancel_i,
    input logic   frag_done_i,     // a preemptable fragment has left
    input logic   frame_end_i,     // with frag_done_i: it was the last of its frame

    // REMAINDER
    output logic   remainder_valid_o,
    output class_t remainder_class_o,
    output len_t   left_bytes_o,       // bytes of the frame still to send
    output logic   resume_valid_o,
    output len_t   resume_bytes_o,
    output logic   resume_final_o,
    output logic   discard_o,
    output logic   held_o,             // a hold blocks preemptable frames at the transmit instant

    // SIDEBAND COUNTS
    output logic [1:0] frame_cnt_o,
    output logic [1:0] frag_cnt_o
);

  localparam int unsigned RoomWidth = TimeLeftWidth + 3;
  typedef logic [RoomWidth-1:0] room_t;

  // Whole bytes of a window, less the 3.3 ns by which the first sample of an opening can follow it
  // (17 units of 0.2 ns, 4 ns at 1 Gb/s, rounded up), so that a remainder that is kept fits at
  // some sample of every opening.
  function automatic room_t window_bytes(time_left_t span, link_rate_e rate);
    room_t five;
    room_t whole;
    five = (room_t'(span) << 2) + room_t'(span);
    five = (five > room_t'(DropMarginFifths)) ? five - room_t'(DropMarginFifths) : '0;
    whole = (room_t'(span) > room_t'(DropMargin1GNs)) ? room_t'(span) - room_t'(DropMargin1GNs) :
        '0;
    case (rate)
      Rate10G: return five >> 2;
      Rate5G:  return five >> 3;
      Rate2G5: return five >> 4;
      default: return whole >> 3;
    endcase
  endfunction

  // Whole bytes of wire time before the close, from the exact time left in tenths of a ns. At
  // 1 Gb/s the whole ns of the exact time left are used, which is time_left - 1 when the instant
  // has a fraction.
  function automatic room_t bytes_left(time_left_t time_left, frac_tenths_t frac_tenths,
                                       tenths_left_t tenths_left, link_rate_e rate);
    room_t whole_ns;
    whole_ns = room_t'(time_left) - room_t'(frac_tenths != '0);
    case (rate)
      Rate10G: return room_t'(tenths_left >> 3);
      Rate5G:  return room_t'(tenths_left >> 4);
      Rate2G5: return room_t'(tenths_left >> 5);
      default: return whole_ns >> 3;
    endcase
  endfunction

  // FRAME STATE
  logic         remainder_q;  // cut at least once and not finished
  logic         waiting_q;  // remainder off the wire and not booked
  class_t       class_q;
  len_t         left_q;
  len_t         left_after_q;  // what this fragment leaves, once it has left
  logic   [1:0] frame_cnt_q;
  logic   [1:0] frag_cnt_q;
  logic         discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q  <= 1'b0;
      waiting_q    <= 1'b0;
      class_q      <= '0;
      left_q       <= '0;
      left_after_q <= '0;
      frame_cnt_q  <= '0;
      frag_cnt_q   <= '0;
    end else begin
      if (frame_begin_i) begin
        class_q      <= frame_class_i;
        left_q       <= frame_length_i;
        left_after_q <= '0;
        frag_cnt_q   <= '0;
      end
      if (cut_i) begin
        remainder_q  <= 1'b1;
        left_after_q <= cut_rest_i;
      end
      if (resume_book_i) begin
        waiting_q    <= 1'b0;
        left_after_q <= resume_final_o ? '0 : left_q - resume_bytes_o;
      end
      if (resume_cancel_i) begin
        waiting_q <= 1'b1;
      end
      if (resume_start_i) begin
        frag_cnt_q <= frag_cnt_q + 2'd1;
      end
      if (frag_done_i) begin
        if (frame_end_i) begin
          remainder_q <= 1'b0;
          frame_cnt_q <= frame_cnt_q + 2'd1;
        end else begin
          waiting_q <= 1'b1;
          left_q    <= left_after_q;
        end
      end
      if (discard_q) begin
        remainder_q <= 1'b0;
        waiting_q   <= 1'b0;
        frame_cnt_q <= frame_cnt_q + 2'd1;
      end
    end
  end

  // RESUME STAGE 1: GATE OF THE REMAINDER'S CLASS
  // The remainder follows the selection pipeline, so its candidate is seen two cycles after the
  // sample and leaves at the same lead. Byte times after the 12 bytes of preamble and FCS are
  // taken here, so that stage 2 holds only compares.
  localparam room_t FrameOverhead = room_t'(PreambleBytes + FcsBytes);

  room_t      minimum;
  gate_info_t gate;
  room_t      room;
  room_t      longest;
  logic       s1_valid_q;
  logic       s1_open_q;
  logic       s1_held_q;
  logic       s1_active_q;
  logic       s1_room_ok_q;  // at least the overhead fits
  room_t      s1_room_q;  // byte times left for data
  logic       s1_longest_ok_q;
  room_t      s1_longest_q;

  assign minimum = room_t'(MinFragDataBytes) + (room_t'(add_frag_size_i) << 6);
  assign gate    = gate_info_i[class_q];
  assign held_o  = active_i & hold_i;
  assign room    = bytes_left(gate.time_left, gate.frac_tenths, gate.tenths_left, link_rate_i);
  assign longest = window_bytes(active_i ? gate.released : gate.longest, link_rate_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      s1_open_q       <= 1'b0;
      s1_held_q       <= 1'b0;
      s1_active_q     <= 1'b0;
      s1_room_ok_q    <= 1'b0;
      s1_room_q       <= '0;
      s1_longest_ok_q <= 1'b0;
      s1_longest_q    <= '0;
    end else begin
      s1_valid_q      <= waiting_q;
      s1_open_q       <= gate.open;
      s1_held_q       <= held_o;
      s1_active_q     <= active_i;
      s1_room_ok_q    <= room >= FrameOverhead;
      s1_room_q       <= room - FrameOverhead;
      s1_longest_ok_q <= longest >= FrameOverhead;
      s1_longest_q    <= longest - FrameOverhead;
    end
  end

  // REMAINDER SIZES
  // Registered from left_q, which is stable for the two cycles before a remainder's first sample.
  room_t left_cut_q;  // largest cut that leaves 60 bytes, on a word boundary
  logic  left_big_q;  // long enough to be cut once more

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_cut_q <= '0;
      left_big_q <= 1'b0;
    end else begin
      left_cut_q <= (room_t'(left_q) - room_t'(MinFragDataBytes)) & ~room_t'(WordBytes - 1);
      left_big_q <= room_t'(left_q) >= minimum + room_t'(MinFragDataBytes);
    end
  end

  // RESUME STAGE 2: FIT, CUT BEFORE THE CLOSE, OR NO WINDOW AT ALL
  // min(room, left_cut) >= minimum is taken as two compares side by side.
  room_t left;
  room_t room_cut;
  len_t  planned;
  logic  whole_fits;
  logic  cut_fits;
  logic  window;

  assign left = room_t'(left_q);
  assign whole_fits = s1_room_ok_q && s1_room_q >= left;
  assign room_cut = s1_room_q & ~room_t'(WordBytes - 1);
  assign planned = len_t'((room_cut < left_cut_q) ? room_cut : left_cut_q);
  assign cut_fits = s1_active_q && s1_room_ok_q && room_cut >= minimum && left_cut_q >= minimum;
  assign window     = s1_longest_ok_q && ((s1_active_q && left_big_q) ? s1_longest_q >= minimum :
                                                                        s1_longest_q >= left);

  logic resume_q;
  logic final_q;
  len_t bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q  <= 1'b0;
      final_q   <= 1'b0;
      bytes_q   <= '0;
      discard_q <= 1'b0;
    end else begin
      resume_q  <= s1_valid_q & waiting_q & s1_open_q & ~s1_held_q & (whole_fits | cut_fits) &
          window & ~resume_book_i;
      final_q <= whole_fits;
      bytes_q <= whole_fits ? left_q : planned;
      discard_q <= s1_valid_q & waiting_q & ~window & ~resume_book_i & ~discard_q;
    end
  end

  // The mask ends in the cycle after the frame's last word, ahead of the registered state.
  assign remainder_valid_o = remainder_q & ~(frag_done_i & frame_end_i);
  assign remainder_class_o = class_q;
  assign left_bytes_o      = left_q;
  assign resume_valid_o    = resume_q & waiting_q;
  assign resume_bytes_o    = bytes_q;
  assign resume_final_o    = final_q;
  assign discard_o         = discard_q;
  assign frame_cnt_o       = frame_cnt_q;
  assign frag_cnt_o        = frag_cnt_q;

  // ASSERTIONS
  `TUL_ASSERT_NEVER(WaitingWithoutRemainder, waiting_q && !remainder_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(BookWithoutWaiting, resume_book_i && !resume_valid_o, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(DiscardWhileBooked, discard_q && !waiting_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(BeginWithRemainder, frame_begin_i && remainder_q, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ShortRemainder, waiting_q && left_q < len_t'(MinFragDataBytes), clk_i, rst_ni)
  `TUL_ASSERT(ResumeBookedOnce, resume_book_i |=> !resume_valid_o, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ShortPlannedCut,
                    resume_book_i && !resume_final_o && room_t'(resume_bytes_o) < minimum && $stable
                    (add_frag_size_i), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(
      PlannedCutLeavesShortRest,
      resume_book_i && !resume_final_o && left_q - resume_bytes_o < len_t'(MinFragDataBytes),
      clk_i, rst_ni)

endmodule
