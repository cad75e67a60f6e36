// Per-class frame and drop counters and the orphan word counter.
module tul_regfile_counters
  import tul_pkg::*;
#(
    parameter int unsigned Classes = NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    // EVENTS
    input class_event_t               tx_frame_i,
    input drop_event_t                drop_event_i,
    input drop_event_t                head_drop_i,
    input drop_event_t                tx_discard_i,
    input logic         [Classes-1:0] cqf_overrun_i,
    input logic                       orphan_word_i,

    // READ PORT
    input  logic [ClassWidth-1:0] read_class_i,
    input  logic [           3:0] read_index_i,   // class register word less TX_FRAMES
    output logic [          31:0] read_data_o,
    output logic [          31:0] orphan_words_o
);

  `include "tul_assert.svh"

  localparam int unsigned NumCounters = 4 + NumFabricDropReasons;
  localparam int unsigned TxFrameIndex = 0;
  localparam int unsigned DropFirstIndex = 1;
  localparam int unsigned OverrunIndex = DropFirstIndex + NumFabricDropReasons;
  localparam int unsigned NoWindowIndex = OverrunIndex + 1;
  localparam int unsigned RemainderIndex = OverrunIndex + 2;

  logic [31:0] count_q  [Classes][NumCounters];
  logic [31:0] orphan_q;

  // CLASS COUNTERS
  for (genvar c = 0; c < Classes; c++) begin : gen_class
    logic [NumCounters-1:0] bump;

    always_comb begin
      bump = '0;
      bump[TxFrameIndex] = tx_frame_i.valid && (tx_frame_i.tclass == class_t'(c));
      for (int r = 0; r < NumFabricDropReasons; r++) begin
        bump[DropFirstIndex+r] = drop_event_i.valid && (drop_event_i.tclass == class_t'(c))
            && (drop_event_i.reason == drop_reason_e'(r));
      end
      bump[OverrunIndex]   = cqf_overrun_i[c];
      bump[NoWindowIndex]  = head_drop_i.valid && (head_drop_i.tclass == class_t'(c));
      bump[RemainderIndex] = tx_discard_i.valid && (tx_discard_i.tclass == class_t'(c));
    end

    for (genvar k = 0; k < NumCounters; k++) begin : gen_counter
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[c][k] <= '0;
        end else if (bump[k]) begin
          count_q[c][k] <= count_q[c][k] + 32'd1;
        end
      end
    end
  end

  // ORPHAN WORDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= '0;
    end else if (orphan_word_i) begin
      orphan_q <= orphan_q + 32'd1;
    end
  end

  // READ
  always_comb begin
    read_data_o = '0;
    for (int c = 0; c < Classes; c++) begin
      for (int k = 0; k < NumCounters; k++) begin
        if (read_class_i == class_t'(c) && read_index_i == 4'(k)) begin
          read_data_o = count_q[c][k];
        end
      end
    end
  end

  assign orphan_words_o = orphan_q;

  // ASSERTIONS
  `TUL_ASSERT(DropReasonKnown,
              drop_event_i.valid |-> (32'(drop_event_i.reason) < NumFabricDropReasons), clk_i,
              rst_ni)
  `TUL_ASSERT(DropClassKnown, drop_event_i.valid |-> (32'(drop_event_i.tclass) < Classes), clk_i,
              rst_ni)
  `TUL_ASSERT(HeadDropReason, head_drop_i.valid |-> head_drop_i.reason == DropNoWindow, clk_i,
              rst_ni)
  `TUL_ASSERT(TxDiscardReason, tx_discard_i.valid |-> tx_discard_i.reason == DropRemainder, clk_i,
              rst_ni)
  `TUL_ASSERT(TxFrameClassKnown, tx_frame_i.valid |-> (32'(tx_frame_i.tclass) < Classes), clk_i,
              rst_ni)

endmodule
