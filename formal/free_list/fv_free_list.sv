// Formal harness: the return queue and the spare stack of the free cell pool never overflow.
module fv_free_list
  import tul_pkg::*;
  import tul_buf_pkg::*;
#(
    parameter  int unsigned DropReturnMax = 9,  // cycles from a drop pulse to its chain return
    localparam int unsigned Returns       = 4,
    localparam int unsigned Readers       = 2,
    localparam int unsigned OpenMax       = 2
) (
    input logic clk_i,

    // FREE LIST PORTS
    input logic      take_i,
    input logic      chain_wr_i,
    input cell_t     chain_from_i,
    input cell_t     chain_to_i,
    input chain_t    abort_i,
    input chain_t    return_i     [Returns],
    input link_req_t link_req_i   [Readers],

    // ARRIVAL MODEL
    input logic drop_pulse_i,  // a head-drop pulse of any class

    // OPEN FRAMES
    input logic [OpenMax-1:0] close_i,  // frames closed before this cycle's take
    input logic               take_frame_i,
    input logic               abort_frame_i
);

  `include "tul_assert.svh"

  localparam int unsigned ReturnDepth = 9;
  localparam int unsigned ReturnCountWidth = 4;
  localparam int unsigned SpareDepth = 2;

  localparam int unsigned DropPort = 2;  // ports 2 and 3, after the two channels

  // Spaced arrivals, in cycles from one to the next
  localparam int unsigned AbortGap = 33;  // multi-cell aborts
  localparam int unsigned ChannelGap = 15;  // returns of one channel
  localparam int unsigned ChainWriteGap = 29;
  localparam int unsigned Streams = 4;
  localparam int unsigned SinceWidth = 6;

  typedef enum int unsigned {
    StreamAbort    = 0,
    StreamChannel0 = 1,
    StreamChannel1 = 2,
    StreamChain    = 3
  } stream_e;

  typedef logic [SinceWidth-1:0] since_t;
  typedef logic [1:0] frame_cells_seen_t;  // 0, 1 or more cells taken

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // DUT
  logic  cell_valid;
  cell_t free_cell;
  logic  link_gnt   [Readers];
  cell_t link_rdata;

  tul_buf_free_list #(
      .Returns(Returns),
      .Readers(Readers)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .take_i      (take_i),
      .cell_valid_o(cell_valid),
      .cell_o      (free_cell),
      .chain_wr_i  (chain_wr_i),
      .chain_from_i(chain_from_i),
      .chain_to_i  (chain_to_i),
      .abort_i     (abort_i),
      .return_i    (return_i),
      .link_req_i  (link_req_i),
      .link_gnt_o  (link_gnt),
      .link_rdata_o(link_rdata)
  );

  // SPACED ARRIVALS
  // Each stream counts the cycles since its last event, saturated at its gap.
  logic   [Streams-1:0] event_now;
  logic   [Streams-1:0] spaced;
  since_t               since_q  [Streams];
  since_t               gap      [Streams];

  assign gap[StreamAbort]    = since_t'(AbortGap);
  assign gap[StreamChannel0] = since_t'(ChannelGap);
  assign gap[StreamChannel1] = since_t'(ChannelGap);
  assign gap[StreamChain]    = since_t'(ChainWriteGap);

  assign event_now[StreamAbort]    = abort_i.valid && abort_i.count != FrameCellsWidth'(1);
  assign event_now[StreamChannel0] = return_i[0].valid;
  assign event_now[StreamChannel1] = return_i[1].valid;
  assign event_now[StreamChain]    = chain_wr_i;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Streams; s++) begin
      if (!rst_n || event_now[s]) begin
        since_q[s] <= rst_n ? since_t'(1) : gap[s];
      end else if (since_q[s] < gap[s]) begin
        since_q[s] <= since_q[s] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_spaced
    assign spaced[s] = !event_now[s] || since_q[s] >= gap[s];
  end

  always_comb begin
    if (rst_n) begin
      AbortSpacing: assume (spaced[StreamAbort]);
      ChannelSpacing: assume (spaced[StreamChannel0] && spaced[StreamChannel1]);
      ChainWriteSpacing: assume (spaced[StreamChain]);
    end
  end

  // HEAD DROPS
  // Bit i of drop_open_q is a pulse i + 1 cycles ago whose chain is not back yet, so bit 0 is
  // the pulse of the last cycle. Drop returns are matched to the oldest open pulses, which loses
  // nothing because the free list cannot tell the chains of two drops apart and the oldest pulse
  // has the earliest deadline.
  logic [DropReturnMax-1:0] drop_open_q;
  logic [DropReturnMax-1:0] drop_left;
  logic [              1:0] drop_returns;
  logic [              1:0] drop_unmatched;

  assign drop_returns = 2'(return_i[DropPort].valid) + 2'(return_i[DropPort+1].valid);

  always_comb begin
    drop_left = drop_open_q;
    drop_unmatched = drop_returns;
    for (int i = DropReturnMax - 1; i >= 0; i--) begin
      if (drop_left[i] && drop_unmatched != '0) begin
        drop_left[i] = 1'b0;
        drop_unmatched = drop_unmatched - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      drop_open_q <= '0;
    end else begin
      drop_open_q <= {drop_left[DropReturnMax-2:0], drop_pulse_i};
    end
  end

  always_comb begin
    if (rst_n) begin
      DropSpacing: assume (!(drop_pulse_i && drop_open_q[0]));
      DropReturnMatched: assume (drop_unmatched == '0);
      DropReturnDeadline: assume (!drop_left[DropReturnMax-1]);
    end else begin
      DropInReset: assume (!drop_pulse_i);
    end
  end

  // OPEN FRAMES
  // At most two frames are open in reception. A frame closed by a commit or by an abort of more
  // than one cell is left to the free close inputs. The take and a one-cell abort of a cycle can
  // belong to the same frame, and the abort counts that take.
  frame_cells_seen_t frame_q   [OpenMax];
  frame_cells_seen_t frame_now [OpenMax];
  logic              abort_fits;
  logic              spare_push;

  assign spare_push = abort_i.valid && abort_i.count == FrameCellsWidth'(1);

  always_comb begin
    for (int f = 0; f < OpenMax; f++) begin
      frame_now[f] = close_i[f] ? '0 : frame_q[f];
      if (take_i && take_frame_i == 1'(f) && frame_now[f] != 2'd2) begin
        frame_now[f] = frame_now[f] + 1'b1;
      end
    end
    abort_fits = frame_now[abort_frame_i] == 2'd1;
  end

  always_ff @(posedge clk_i) begin
    for (int f = 0; f < OpenMax; f++) begin
      if (!rst_n || (spare_push && abort_frame_i == 1'(f))) begin
        frame_q[f] <= '0;
      end else begin
        frame_q[f] <= frame_now[f];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      OneCellAbort: assume (!spare_push || abort_fits);
    end
  end

  // SLOWEST SERVICE
  // A queue that loses a chain only when it is not empty and no chain write is offered. The
  // free list loses one at least then (ReturnService) and can also recycle or adopt beside a
  // chain write, so its own queue never holds more.
  logic [ReturnCountWidth-1:0] slow_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      slow_count_q <= '0;
    end else begin
      slow_count_q <= slow_count_q + u_dut.return_pushes -
          ReturnCountWidth'(slow_count_q != '0 && !chain_wr_i);
    end
  end

  // QUEUE AND SPARE CHECKS
  logic [2:0] frames_one_cell;
  logic       slow_fits;

  assign frames_one_cell = 3'(frame_q[0] == 2'd1) + 3'(frame_q[1] == 2'd1);
  assign slow_fits = int'(slow_count_q) + int'(u_dut.return_pushes) <= ReturnDepth;

  always_comb begin
    if (rst_n) begin
`ifdef CHECK_ARRIVALS
      SlowNoOverflow: assert (slow_fits);

      // Reachable arrival state
      SlowBound: assert (slow_count_q <= ReturnCountWidth'(ReturnDepth));
      DropsApart: assert ((drop_open_q & (drop_open_q >> 1)) == '0);
      SinceRange: assert (since_q[StreamAbort] != '0 && since_q[StreamAbort] <= gap[StreamAbort] &&
                          since_q[StreamChannel0] != '0 &&
                          since_q[StreamChannel0] <= gap[StreamChannel0] &&
                          since_q[StreamChannel1] != '0 &&
                          since_q[StreamChannel1] <= gap[StreamChannel1] &&
                          since_q[StreamChain] != '0 && since_q[StreamChain] <= gap[StreamChain]);
`endif
`ifdef CHECK_QUEUE
      // Proved by the arrivals task
      SlowNoOverflowProved: assume (slow_fits);
      SlowerService: assert (u_dut.return_count_q <= slow_count_q);
      ReturnNoOverflow: assert (int'(u_dut.return_count_q) + int'(u_dut.return_pushes) <= ReturnDepth);
`endif
`ifdef CHECK_SPARE
      SpareOverflow: assert (!(u_dut.spare_push && !u_dut.spare_take &&
                               u_dut.spare_count_q == 2'(SpareDepth)));
      SpareFrames: assert (3'(u_dut.spare_count_q) + frames_one_cell <= 3'(SpareDepth));
`endif
    end
  end

  // REACH
  always_comb begin
    if (rst_n) begin
      QueueSeven: cover (u_dut.return_count_q >= 4'd7);
      QueueFull: cover (int'(u_dut.return_count_q) + int'(u_dut.return_pushes) == ReturnDepth);
      SpareFull: cover (u_dut.spare_count_q == 2'(SpareDepth));
    end
  end

endmodule
