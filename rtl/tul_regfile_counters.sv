// Frame and drop counters in a RAM, with a small accumulator per counter.
module tul_regfile_counters
  import tul_pkg::*;
  import tul_regfile_pkg::*;
#(
    parameter  int unsigned Classes    = NumClasses,
    localparam int unsigned Entries    = counter_entries(Classes),
    localparam int unsigned EntryWidth = $clog2(Entries)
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
    input  logic                  read_i,        // decode cycle of an APB counter read
    input  logic [EntryWidth-1:0] read_entry_i,
    output logic [          31:0] read_data_o    // valid in the cycle after read_i
);

  `include "tul_assert.svh"

  // SIZES
  // The array is declared 256 deep so that the wrapper places one fakeram7_256x32 rather than
  // 2,336 flops, which it would do for an array of up to 4,096 bits.
  localparam int unsigned RamDepth = 256;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned OrphanEntry = Entries - 1;
  localparam int unsigned SweepGapMax = 4;  // cycles between two sweep writes, at most
  localparam int unsigned AccWidth = $clog2(Entries * SweepGapMax + 2);

  // EVENTS PER ENTRY
  logic [Entries-1:0] bump;

  always_comb begin
    bump = '0;
    for (int c = 0; c < Classes; c++) begin
      bump[KindTxFrames*Classes+c] = tx_frame_i.valid && (tx_frame_i.tclass == class_t'(c));
      for (int r = 0; r < NumFabricDropReasons; r++) begin
        bump[(KindDropFirst+r)*Classes+c] = drop_event_i.valid
            && (drop_event_i.tclass == class_t'(c)) && (drop_event_i.reason == drop_reason_e'(r));
      end
      bump[KindOverrun*Classes+c]   = cqf_overrun_i[c];
      bump[KindNoWindow*Classes+c]  = head_drop_i.valid && (head_drop_i.tclass == class_t'(c));
      bump[KindRemainder*Classes+c] = tx_discard_i.valid && (tx_discard_i.tclass == class_t'(c));
    end
    bump[OrphanEntry] = orphan_word_i;
  end

  // PORT SCHEDULE
  // An APB read takes the port in its decode cycle. Every other cycle belongs to the sweep, which
  // adds one accumulator at a time to its RAM word, in entry order. The first pass after reset
  // writes the accumulators over whatever the RAM holds, which clears it.
  logic init_q;
  logic [EntryWidth-1:0] sweep_entry_q;
  logic sweep_pending_q;  // sweep read issued in the previous cycle
  logic sweep_loaded_q;  // sweep_data_q holds the word of sweep_entry_q
  logic [31:0] sweep_data_q;
  logic sweep_read;
  logic sweep_write;
  logic sweep_last;
  logic [31:0] sweep_base;
  logic [31:0] sweep_wdata;

  logic ram_req;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [31:0] ram_rdata;

  logic [AccWidth-1:0] acc_q[Entries];

  assign sweep_read  = !read_i && !init_q && !sweep_pending_q && !sweep_loaded_q;
  assign sweep_write = !read_i && (init_q || sweep_pending_q || sweep_loaded_q);
  assign sweep_last  = sweep_entry_q == EntryWidth'(Entries - 1);

  always_comb begin
    if (init_q) begin
      sweep_base = '0;
    end else if (sweep_pending_q) begin
      sweep_base = ram_rdata;
    end else begin
      sweep_base = sweep_data_q;
    end
  end

  assign sweep_wdata = sweep_base + 32'(acc_q[sweep_entry_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      sweep_entry_q <= '0;
      sweep_pending_q <= 1'b0;
      sweep_loaded_q <= 1'b0;
    end else begin
      sweep_pending_q <= sweep_read;
      if (sweep_write) begin
        sweep_loaded_q <= 1'b0;
        sweep_entry_q  <= sweep_last ? '0 : sweep_entry_q + 1'b1;
        if (sweep_last) begin
          init_q <= 1'b0;
        end
      end else if (sweep_pending_q) begin
        sweep_loaded_q <= 1'b1;
      end
    end
  end

  // The word is kept when an APB read takes the port in the cycle after the sweep read.
  always_ff @(posedge clk_i) begin
    if (sweep_pending_q && !sweep_write) begin
      sweep_data_q <= ram_rdata;
    end
  end

  assign ram_req  = read_i || sweep_read || sweep_write;
  assign ram_addr = RamAddrWidth'(read_i ? read_entry_i : sweep_entry_q);

  tul_ram_sp #(
      .Depth(RamDepth),
      .Width(32)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (sweep_write),
      .addr_i (ram_addr),
      .wdata_i(sweep_wdata),
      .rdata_o(ram_rdata)
  );

  // ACCUMULATORS
  // An accumulator is emptied by the sweep write of its entry, which moves its whole value into
  // the RAM on the same edge, so RAM word plus accumulator is the count at every edge.
  for (genvar k = 0; k < Entries; k++) begin : gen_acc
    logic flush;

    assign flush = sweep_write && (sweep_entry_q == EntryWidth'(k));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q[k] <= '0;
      end else if (flush || bump[k]) begin
        acc_q[k] <= (flush ? '0 : acc_q[k]) + AccWidth'(bump[k]);
      end
    end

    `TUL_ASSERT(AccumulatorRoom, (bump[k] && !flush) |-> (acc_q[k] != '1), clk_i, rst_ni)
    `TUL_ASSERT(FlushWritesOwnEntry, flush |-> (ram_req && ram_addr == RamAddrWidth'(k)), clk_i,
                rst_ni)
  end

  // READ
  // An entry that the first pass has not written yet reads as its accumulator alone.
  logic [EntryWidth-1:0] read_entry_q;
  logic                  read_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_entry_q   <= '0;
      read_written_q <= 1'b0;
    end else if (read_i) begin
      read_entry_q   <= read_entry_i;
      read_written_q <= !init_q || (read_entry_i < sweep_entry_q);
    end
  end

  assign read_data_o = (read_written_q ? ram_rdata : '0) + 32'(acc_q[read_entry_q]);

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
  `TUL_ASSERT(ReadEntryKnown, read_i |-> (32'(read_entry_i) < Entries), clk_i, rst_ni)

  // The sweep gap, and with it the accumulator width, holds because an APB read needs a setup
  // cycle before its access cycle, so two reads are never decoded in consecutive cycles.
  `TUL_ASSERT(ReadsApart, read_i |=> !read_i, clk_i, rst_ni)
  `TUL_ASSERT(ReadOwnsPort, read_i |-> (ram_req && !sweep_write), clk_i, rst_ni)
  `TUL_ASSERT(ReadDataNotTaken, read_i |=> !sweep_pending_q, clk_i, rst_ni)
  `TUL_ASSERT(SweepWordKept, (sweep_loaded_q && !sweep_write) |=> (sweep_loaded_q && $stable
                             (sweep_entry_q) && $stable(sweep_data_q)), clk_i, rst_ni)
  `TUL_ASSERT(SweepWriteAfterRead,
              (sweep_write && !init_q) |-> (sweep_pending_q || sweep_loaded_q), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(SweepStalls, !sweep_write && $past(!sweep_write) && $past(!sweep_write, 2)
                    && $past(!sweep_write, 3) && $past(rst_ni, 4), clk_i, rst_ni)

endmodule
