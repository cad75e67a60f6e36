// Fabric input of the scheduler, from the frame checks to the row writes.
`include "tul_assert.svh"

module tul_enqueue
  import tul_pkg::*;
  import tul_buf_pkg::frame_cells_t;
#(
    parameter int unsigned Classes = NumClasses
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        s_axis_tvalid_i,
    output logic                        s_axis_tready_o,
    input  logic        [DataWidth-1:0] s_axis_tdata_i,
    input  logic        [KeepWidth-1:0] s_axis_tkeep_i,
    input  logic                        s_axis_tlast_i,
    input  logic        [ ClassWidth:0] s_axis_tuser_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                 global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  class_cfg_t                  class_cfg_i    [Classes],
    input  logic        [  Classes-1:0] gate_now_i,
    input  cell_count_t                 cells_free_i,
    input  cell_count_t                 cells_held_i   [Classes],
    output alloc_req_t                  alloc_req_o,
    input  alloc_rsp_t                  alloc_rsp_i,
    output row_wr_t                     row_wr_o,
    input  logic                        row_wr_ready_i,
    output commit_t                     commit_o,
    output logic                        abort_o,
    output drop_event_t                 drop_event_o,
    output logic                        orphan_word_o
);

  localparam int unsigned WordCountWidth = LenWidth - 1;
  localparam int unsigned WordByteBits = $clog2(WordBytes);
  localparam int unsigned FrameBytesWidth = WordCountWidth + WordByteBits;
  localparam int unsigned CellWordBits = $clog2(CellBytes / WordBytes);
  localparam int unsigned KeepCountWidth = $clog2(KeepWidth + 1);
  localparam int unsigned ShortfallWidth = CellCountWidth + $clog2(Classes);

  typedef logic [WordCountWidth-1:0] word_count_t;
  typedef logic [FrameBytesWidth-1:0] frame_bytes_t;

  typedef struct packed {
    logic                      valid;       // word of a frame
    logic                      orphan;
    logic                      start;
    logic                      last;
    logic                      opens_cell;
    logic [RowInCellWidth-1:0] row;
    logic [WordInRowWidth-1:0] slot;
    logic                      keep_error;
    logic                      too_long;
    logic                      too_short;
    class_t                    tclass;
    logic [Classes-1:0]        class_hot;
    len_t                      length;      // bytes up to and including this word
    logic [DataWidth-1:0]      data;
  } word_t;

  // Classes beyond a reduced Classes parameter fold onto the highest one.
  function automatic class_t class_index(class_t tclass);
    if (int'(tclass) >= Classes) begin
      return class_t'(Classes - 1);
    end
    return tclass;
  endfunction

  function automatic logic [KeepCountWidth-1:0] keep_count(logic [KeepWidth-1:0] keep);
    logic [KeepCountWidth-1:0] count;
    count = '0;
    for (int i = 0; i < KeepWidth; i++) begin
      count += KeepCountWidth'(keep[i]);
    end
    return count;
  endfunction

  function automatic logic gate_open(logic [Classes-1:0] gates, class_t tclass);
    logic open;
    open = 1'b0;
    for (int c = 0; c < Classes; c++) begin
      if (tclass == class_t'(c)) begin
        open = gates[c];
      end
    end
    return open;
  endfunction

  // STAGE 0: FABRIC WORD
  logic        ready_q;
  logic        accept;
  logic        start;
  logic        frame_open_q;
  word_count_t word_count_q;
  len_t        max_frame_q;
  class_t      frame_class_q;
  logic        cqf_assigned_q;
  logic        cqf_odd_q;  // last assignment went to the odd member

  assign accept = s_axis_tvalid_i && ready_q;
  assign start = s_axis_tuser_i[ClassWidth];
  assign s_axis_tready_o = ready_q;

  // CQF queue choice
  class_t fabric_class;
  class_t odd_class;
  class_t even_class;
  class_t queue_class;
  logic   cqf_member;
  logic   odd_closed;
  logic   even_closed;
  logic   cqf_decided;
  logic   to_odd;

  assign fabric_class = class_index(s_axis_tuser_i[ClassWidth-1:0]);
  assign odd_class = class_index(global_cfg_i.cqf_odd);
  assign even_class = class_index(global_cfg_i.cqf_even);
  assign cqf_member = global_cfg_i.cqf_enable &&
      (fabric_class == odd_class || fabric_class == even_class);
  assign odd_closed = !gate_open(gate_now_i, odd_class);
  assign even_closed = !gate_open(gate_now_i, even_class);
  assign cqf_decided = odd_closed != even_closed;
  assign to_odd = cqf_decided ? odd_closed : cqf_odd_q;

  always_comb begin
    queue_class = fabric_class;
    if (cqf_member && (cqf_decided || cqf_assigned_q)) begin
      queue_class = to_odd ? odd_class : even_class;
    end
  end

  // Frame checks
  word_count_t                       word_index;
  len_t                              limit;
  logic         [KeepCountWidth-1:0] word_bytes;
  frame_bytes_t                      frame_bytes;
  logic                              last_keep_legal;
  logic                              keep_error;
  logic                              too_long;
  logic                              too_short;

  assign word_index = start ? '0 : word_count_q;
  assign limit = start ? global_cfg_i.max_frame : max_frame_q;
  assign last_keep_legal = (s_axis_tkeep_i != '0) &&
      ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0);
  assign word_bytes = s_axis_tlast_i ? keep_count(s_axis_tkeep_i) : KeepCountWidth'(WordBytes);
  assign frame_bytes = (frame_bytes_t'(word_index) << WordByteBits) + frame_bytes_t'(word_bytes);
  assign keep_error = s_axis_tlast_i ? !last_keep_legal : (s_axis_tkeep_i != '1);
  assign too_long = {1'b0, frame_bytes} + (FrameBytesWidth + 1)'(FcsBytes) >
      (FrameBytesWidth + 1)'(limit);
  assign too_short = s_axis_tlast_i && (frame_bytes < frame_bytes_t'(MinFabricBytes));

  word_t               word_d;
  word_t               word_q;
  logic  [Classes-1:0] class_hot;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      class_hot[c] = (start ? queue_class : frame_class_q) == class_t'(c);
    end
  end

  always_comb begin
    word_d            = '0;
    word_d.valid      = accept && (start || frame_open_q);
    word_d.orphan     = accept && !start && !frame_open_q;
    word_d.start      = start;
    word_d.last       = s_axis_tlast_i;
    word_d.opens_cell = word_index[CellWordBits-1:0] == '0;
    word_d.row        = word_index[CellWordBits-1-:RowInCellWidth];
    word_d.slot       = word_index[WordInRowWidth-1:0];
    word_d.keep_error = keep_error;
    word_d.too_long   = too_long;
    word_d.too_short  = too_short;
    word_d.tclass     = start ? queue_class : frame_class_q;
    word_d.length     = len_t'(frame_bytes);
    word_d.class_hot  = class_hot;
    word_d.data       = s_axis_tdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= 1'b0;
      frame_open_q   <= 1'b0;
      word_count_q   <= '0;
      max_frame_q    <= '0;
      frame_class_q  <= '0;
      cqf_assigned_q <= 1'b0;
      cqf_odd_q      <= 1'b0;
      word_q         <= '0;
    end else begin
      ready_q <= 1'b1;
      word_q  <= word_d;

      if (accept && start) begin
        frame_open_q  <= !s_axis_tlast_i;
        word_count_q  <= word_count_t'(1);
        max_frame_q   <= global_cfg_i.max_frame;
        frame_class_q <= queue_class;
      end else if (accept && frame_open_q) begin
        frame_open_q <= !s_axis_tlast_i;
        if (word_count_q != '1) begin
          word_count_q <= word_count_q + 1'b1;
        end
      end

      // The phase is tracked in every cycle, so a frame that starts while both gates are open or
      // both closed joins the member chosen at the last decided instant, with or without traffic.
      if (global_cfg_i.cqf_enable && cqf_decided) begin
        cqf_assigned_q <= 1'b1;
        cqf_odd_q      <= odd_closed;
      end
    end
  end

  assign orphan_word_o = word_q.orphan;

  // STAGE 1: ADMISSION
  // The request and the abort reach the buffer manager through a register, so its counts trail
  // by one cycle. The cells of that register are added back here, which keeps every decision on
  // the counts that the buffer manager would have shown had the request gone straight to it.
  logic         [       Classes-1:0] decide_hot;
  logic         [       Classes-1:0] alloc_hot_q;  // class of the request in flight
  logic         [       Classes-1:0] abort_hot_q;  // class of the abort in flight
  frame_cells_t                      abort_cells_q;
  frame_cells_t                      live_cells_q;  // cells requested by the live frame
  cell_count_t                       free_now;
  logic         [       Classes-1:0] below_reserved;
  logic         [       Classes-1:0] below_max;
  cell_count_t                       shortfall                                          [Classes];
  logic         [ShortfallWidth-1:0] other_shortfall;
  logic                              shared_ok;
  logic                              grant;

  assign decide_hot = word_q.class_hot;
  assign free_now = cells_free_i - cell_count_t'(|alloc_hot_q) +
      (|abort_hot_q ? cell_count_t'(abort_cells_q) : '0);

  for (genvar c = 0; c < Classes; c++) begin : g_admit
    /* verilator lint_off UNUSEDSIGNAL */
    class_cfg_t  cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    cell_count_t reserved;
    cell_count_t maximum;
    cell_count_t held_now;
    cell_count_t returned;

    assign cfg = class_cfg_i[c];
    assign reserved = cfg.cells_reserved;
    assign maximum = cfg.cells_max;
    assign returned = abort_hot_q[c] ? cell_count_t'(abort_cells_q) : '0;
    assign held_now = cells_held_i[c] + cell_count_t'(alloc_hot_q[c]) - returned;
    assign below_reserved[c] = held_now < reserved;
    assign below_max[c] = held_now < maximum;
    assign shortfall[c] = below_reserved[c] && !decide_hot[c] ? reserved - held_now : '0;
  end

  // Balanced sum of the shortfalls of the other classes
  localparam int unsigned TreeLevels = $clog2(Classes);
  localparam int unsigned TreeLeaves = 2 ** TreeLevels;

  for (genvar level = 0; level <= TreeLevels; level++) begin : g_tree
    logic [ShortfallWidth-1:0] node[TreeLeaves>>level];

    for (genvar i = 0; i < (TreeLeaves >> level); i++) begin : g_node
      if (level == 0) begin : g_leaf
        assign node[i] = (i < Classes) ? ShortfallWidth'(shortfall[i%Classes]) : '0;
      end else begin : g_sum
        assign node[i] = g_tree[level-1].node[2*i] + g_tree[level-1].node[2*i+1];
      end
    end
  end

  assign other_shortfall = g_tree[TreeLevels].node[0];
  assign shared_ok = ShortfallWidth'(free_now) > other_shortfall;
  assign grant = (free_now != '0) &&
      |(decide_hot & (below_reserved | (below_max & {Classes{shared_ok}})));

  // Frame state
  logic         live_q;  // frame in progress and not dropped
  class_t       live_class_q;
  logic         abort;
  alloc_req_t   alloc_q;
  logic         abort_q;
  logic         frame_start;
  logic         frame_word;
  logic         old_abort;
  logic         cell_word;
  logic         refused;
  logic         alloc;
  logic         drop_now;
  logic         row_done;
  drop_reason_e reason;

  assign frame_start = word_q.valid && word_q.start;
  assign frame_word = word_q.valid && (word_q.start || live_q);
  assign old_abort = frame_start && live_q;
  assign cell_word = frame_word && word_q.opens_cell && !word_q.keep_error && !word_q.too_long;
  assign refused = cell_word && !grant;
  assign drop_now = frame_word &&
      (word_q.keep_error || word_q.too_long || refused || word_q.too_short);

  // A one-word frame is always short, so its cell is decided for the reason but not requested.
  assign alloc = cell_word && grant && !word_q.too_short;

  // A frame past its first word always holds a cell.
  assign abort = old_abort || (drop_now && !word_q.start);
  assign row_done = frame_word && !drop_now && (word_q.last || word_q.slot == '1);

  always_comb begin
    if (word_q.keep_error) begin
      reason = DropKeep;
    end else if (word_q.too_long) begin
      reason = DropLong;
    end else if (refused) begin
      reason = DropNoCell;
    end else begin
      reason = DropShort;
    end
  end

  // Request and abort register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      abort_q       <= 1'b0;
      alloc_hot_q   <= '0;
      abort_hot_q   <= '0;
      abort_cells_q <= '0;
    end else begin
      alloc_q.valid  <= alloc;
      alloc_q.first  <= word_q.start;
      alloc_q.tclass <= word_q.tclass;
      abort_q        <= abort;
      alloc_hot_q    <= alloc ? word_q.class_hot : '0;
      for (int c = 0; c < Classes; c++) begin
        abort_hot_q[c] <= abort && live_class_q == class_t'(c);
      end
      abort_cells_q <= live_cells_q;
    end
  end

  assign alloc_req_o = alloc_q;
  assign abort_o = abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      live_class_q <= '0;
      live_cells_q <= '0;
    end else begin
      if (frame_word) begin
        live_q <= !drop_now && !word_q.last;
      end
      if (frame_start) begin
        live_class_q <= word_q.tclass;
      end
      if (frame_start || abort) begin
        live_cells_q <= frame_cells_t'(alloc);
      end else if (alloc) begin
        live_cells_q <= live_cells_q + 1'b1;
      end
    end
  end

  // DROP EVENTS
  // A start word can end the old frame and fail its own checks in the same cycle. The second
  // event waits one cycle, which never overflows because the new frame is then already dropped.
  drop_event_t abort_event;
  drop_event_t check_event;
  drop_event_t drop_d;
  drop_event_t drop_q;
  drop_event_t pend_d;
  drop_event_t pend_q;

  always_comb begin
    abort_event        = '0;
    abort_event.valid  = old_abort;
    abort_event.tclass = live_class_q;
    abort_event.reason = DropAborted;
    check_event        = '0;
    check_event.valid  = drop_now;
    check_event.tclass = word_q.tclass;
    check_event.reason = reason;

    drop_d             = '0;
    pend_d             = '0;
    if (pend_q.valid) begin
      drop_d = pend_q;
      pend_d = abort_event.valid ? abort_event : check_event;
    end else if (abort_event.valid) begin
      drop_d = abort_event;
      pend_d = check_event;
    end else begin
      drop_d = check_event;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
      pend_q <= '0;
    end else begin
      drop_q <= drop_d;
      pend_q <= pend_d;
    end
  end

  assign drop_event_o = drop_q;

  // ROW STORE
  tul_enqueue_rows u_rows (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start),
      .frame_word_i  (frame_word),
      .abort_i       (abort),
      .old_abort_i   (old_abort),
      .alloc_i       (alloc),
      .row_done_i    (row_done),
      .word_slot_i   (word_q.slot),
      .word_row_i    (word_q.row),
      .word_last_i   (word_q.last),
      .word_length_i (word_q.length),
      .word_data_i   (word_q.data),
      .alloc_rsp_i   (alloc_rsp_i),
      .row_wr_o      (row_wr_o),
      .row_wr_ready_i(row_wr_ready_i),
      .commit_o      (commit_o)
  );

  // ASSERTIONS
  `TUL_ASSERT(ReadyLowInReset, !rst_ni |-> !s_axis_tready_o, clk_i, 1'b1)
  `TUL_ASSERT(ReadyHighAfterReset, $past(rst_ni) |-> s_axis_tready_o, clk_i, rst_ni)
  `TUL_ASSERT(AllocPerAcceptedWord, alloc_req_o.valid |-> $past(s_axis_tvalid_i && s_axis_tready_o,
                                                                2), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(AllocWithoutFreeCell, alloc && free_now == '0, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(AbortWithoutCells, abort && live_cells_q == '0, clk_i, rst_ni)
  `TUL_ASSERT_NEVER(DropEventOverflow, pend_q.valid && abort_event.valid && check_event.valid,
                    clk_i, rst_ni)
  `TUL_ASSERT_NEVER(AbortWithAlloc, abort && alloc && !word_q.start, clk_i, rst_ni)

`ifdef TUL_SVA
  // Gaps that the free list's return queue depth rests on: a frame asks for its next cell only
  // 32 words after the last one, and a frame of more than one cell has at least 33 words.
  localparam int unsigned NextCellGap = 32;
  localparam int unsigned LongAbortGap = 33;
  localparam int unsigned GapWidth = 6;

  typedef logic [GapWidth-1:0] gap_t;

  gap_t next_cell_gap_q;
  gap_t long_abort_gap_q;
  logic next_cell;
  logic long_abort;

  assign next_cell  = alloc_q.valid && !alloc_q.first;
  assign long_abort = abort_q && abort_cells_q > frame_cells_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_cell_gap_q  <= '1;
      long_abort_gap_q <= '1;
    end else begin
      if (next_cell) begin
        next_cell_gap_q <= gap_t'(1);
      end else if (next_cell_gap_q != '1) begin
        next_cell_gap_q <= next_cell_gap_q + 1'b1;
      end
      if (long_abort) begin
        long_abort_gap_q <= gap_t'(1);
      end else if (long_abort_gap_q != '1) begin
        long_abort_gap_q <= long_abort_gap_q + 1'b1;
      end
    end
  end

  `TUL_ASSERT(NextCellSpacing, next_cell |-> next_cell_gap_q >= gap_t'(NextCellGap), clk_i, rst_ni)
  `TUL_ASSERT(LongAbortSpacing, long_abort |-> long_abort_gap_q >= gap_t'(LongAbortGap), clk_i,
              rst_ni)
`endif

endmodule
