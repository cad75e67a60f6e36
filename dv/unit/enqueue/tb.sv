// Unit testbench of the enqueue unit against a model of the fabric contract and the buffer manager.
`timescale 1ps / 1ps

module tb;

  import tul_pkg::*;

  localparam int unsigned Classes = NumClasses;
  localparam int unsigned CommitLatencyMax = StoreLatencyMax - 6;  // the buffer manager takes 6
  localparam int unsigned RspLatencyMax = 4;
  localparam int unsigned DropLatencyMax = 2;
  localparam int unsigned WordsPerCell = CellBytes / WordBytes;
  localparam int unsigned CellsPerFrameMax = 32;
  localparam int unsigned TotalRows = NumCells * RowsPerCell;
  localparam int unsigned FabricSlots = 1 << 16;
  localparam int unsigned FrameSlots = 1 << 14;
  localparam int unsigned DataSlots = 1 << 18;
  localparam int unsigned EventSlots = 1 << 10;
  localparam int unsigned RspSlots = 64;
  localparam int unsigned OpenSlots = 4;
  localparam int unsigned PhantomTag = 1_000_000;
  localparam int Outcome_Commit = 7;
  localparam longint unsigned Watchdog = 4_000_000;

  // CLOCK AND RESET
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;
  int              errors = 0;
  longint unsigned trace_from = 0;  // +trace=N prints the ports from cycle N on
  logic            trace_on = 1'b0;

  always #1600 clk = !clk;

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // RANDOM
  // Own generators so that both simulators draw the same numbers.
  int unsigned gen_state = 32'h2545_f491;
  int unsigned model_state = 32'h9e37_79b9;

  function automatic int unsigned gen_below(int unsigned range);
    gen_state ^= gen_state << 13;
    gen_state ^= gen_state >> 17;
    gen_state ^= gen_state << 5;
    return gen_state % range;
  endfunction

  function automatic int unsigned model_below(int unsigned range);
    model_state ^= model_state << 13;
    model_state ^= model_state >> 17;
    model_state ^= model_state << 5;
    return model_state % range;
  endfunction

  // CONFIGURATION
  int                        cfg_reserved                    [Classes];
  int                        cfg_max                         [Classes];
  int                        cfg_max_frame = MaxFrameDefault;
  logic                      cfg_cqf_enable = 1'b0;
  int                        cfg_cqf_odd = 0;
  int                        cfg_cqf_even = 0;
  global_cfg_t               global_cfg;
  class_cfg_t                class_cfg                       [Classes];
  logic        [Classes-1:0] gate_now = '1;

  function automatic class_cfg_t make_class_cfg(int reserved, int maximum);
    class_cfg_t value;
    value                = '0;
    value.cells_reserved = cell_count_t'(reserved);
    value.cells_max      = cell_count_t'(maximum);
    return value;
  endfunction

  for (genvar c = 0; c < Classes; c++) begin : g_cfg
    assign class_cfg[c] = make_class_cfg(cfg_reserved[c], cfg_max[c]);
  end

  always_comb begin
    global_cfg            = '0;
    global_cfg.max_frame  = len_t'(cfg_max_frame);
    global_cfg.cqf_enable = cfg_cqf_enable;
    global_cfg.cqf_odd    = class_t'(cfg_cqf_odd);
    global_cfg.cqf_even   = class_t'(cfg_cqf_even);
  end

  // DUT
  logic                        s_axis_tvalid = 1'b0;
  logic                        s_axis_tready;
  logic        [DataWidth-1:0] s_axis_tdata = '0;
  logic        [KeepWidth-1:0] s_axis_tkeep = '0;
  logic                        s_axis_tlast = 1'b0;
  logic        [ ClassWidth:0] s_axis_tuser = '0;
  cell_count_t                 cells_free = cell_count_t'(NumCells);
  cell_count_t                 cells_held                           [Classes];
  alloc_req_t                  alloc_req;
  alloc_rsp_t                  alloc_rsp = '0;
  row_wr_t                     row_wr;
  logic                        row_wr_ready = 1'b0;
  commit_t                     commit;
  logic                        abort;
  drop_event_t                 drop_event;
  logic                        orphan_word;

  tul_enqueue #(
      .Classes(Classes)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tkeep_i (s_axis_tkeep),
      .s_axis_tlast_i (s_axis_tlast),
      .s_axis_tuser_i (s_axis_tuser),
      .global_cfg_i   (global_cfg),
      .class_cfg_i    (class_cfg),
      .gate_now_i     (gate_now),
      .cells_free_i   (cells_free),
      .cells_held_i   (cells_held),
      .alloc_req_o    (alloc_req),
      .alloc_rsp_i    (alloc_rsp),
      .row_wr_o       (row_wr),
      .row_wr_ready_i (row_wr_ready),
      .commit_o       (commit),
      .abort_o        (abort),
      .drop_event_o   (drop_event),
      .orphan_word_o  (orphan_word)
  );

  // FABRIC WORDS WAITING TO BE SENT
  logic [DataWidth-1:0] fab_data[FabricSlots];
  logic [KeepWidth-1:0] fab_keep[FabricSlots];
  logic fab_last[FabricSlots];
  logic [ClassWidth:0] fab_user[FabricSlots];
  int fab_gap[FabricSlots];
  int fab_tag[FabricSlots];  // generator frame number on a start word
  int unsigned fab_wr = 0;
  int unsigned fab_rd = 0;
  int gap_percent = 0;

  // HAND-WRITTEN EXPECTATIONS OF THE DIRECTED FRAMES
  int hand_outcome[FrameSlots];
  int hand_class[FrameSlots];
  int hand_expected = 0;
  int hand_checked = 0;
  int gen_frames = 0;

  // REFERENCE MODEL
  // The admission state follows the interface specification and never looks at the DUT.
  int ref_free;
  int ref_held[Classes];
  logic ref_open;
  logic ref_dropped;
  int ref_id;
  int ref_words;
  int ref_max;
  int ref_class;
  logic ref_cqf_assigned;
  logic ref_cqf_odd;
  int unsigned ref_frames = 0;
  int rf_class[FrameSlots];
  int rf_length[FrameSlots];
  int rf_cells[FrameSlots];
  int rf_tag[FrameSlots];
  int unsigned rf_data[FrameSlots];
  longint unsigned rf_tlast_cycle[FrameSlots];
  logic [DataWidth-1:0] ref_data[DataSlots];
  int unsigned ref_data_wr = 0;

  // Word accepted in the previous cycle, decided in this one
  logic pw_valid = 1'b0;
  logic [DataWidth-1:0] pw_data;
  logic [KeepWidth-1:0] pw_keep;
  logic pw_last;
  logic pw_start;
  int pw_class;
  int pw_max;
  int pw_tag;

  // Expected drop events and commits, in order
  int xd_class[EventSlots];
  int xd_reason[EventSlots];
  longint unsigned xd_cycle[EventSlots];
  int unsigned xd_wr = 0;
  int unsigned xd_rd = 0;
  int xc_id[EventSlots];
  int unsigned xc_wr = 0;
  int unsigned xc_rd = 0;

  // BUFFER MANAGER MODEL
  int bm_free;
  int bm_held[Classes];
  int pool[NumCells];
  int unsigned pool_head;
  int unsigned pool_count;
  int cell_state[NumCells];  // 0 free, 1 in reception, 2 queued
  logic cell_seen[NumCells];  // its alloc response was delivered
  logic [RowsPerCell-1:0] cell_rows[NumCells];
  row_t ram[TotalRows];
  int unsigned bm_frames = 0;
  int bf_class[FrameSlots];
  int bf_count[FrameSlots];
  int bf_cell[FrameSlots * CellsPerFrameMax];
  int bf_ref[FrameSlots];
  int bf_ref_class[FrameSlots];  // the model's class and cell count, copied at commit
  int bf_ref_cells[FrameSlots];
  logic bf_live[FrameSlots];
  int bf_tag[FrameSlots];
  int open_frame[OpenSlots];  // in reception or waiting for commit, oldest first
  int open_count;
  int queued[NumCells];  // frames that hold cells until they are returned
  int queued_count;
  int rsp_cell[RspSlots];
  longint unsigned rsp_due[RspSlots];
  int unsigned rsp_wr;
  int unsigned rsp_rd;
  longint unsigned rsp_last_due;
  int rsp_slow = 0;  // every cell response at the longest latency
  int return_permille = 0;
  int phantom_seq = 0;
  int phantom_done = 0;
  int phantom_class;
  int phantom_cells;
  int phantom_tag;
  int return_seq = 0;
  int return_done = 0;
  int return_tag;  // -1 returns every queued frame
  logic prev_rst_n = 1'b0;

  // COVERAGE
  int cov_reason[NumFabricDropReasons];
  int cov_commit = 0;
  int cov_abort = 0;
  int cov_orphan = 0;
  int cov_row_wait = 0;  // last row waiting for its cell as the next frame starts
  int cov_dead_rsp = 0;
  int cov_double = 0;
  int cov_grant_shared = 0;

  function automatic int ones(logic [KeepWidth-1:0] keep);
    int count;
    count = 0;
    for (int i = 0; i < KeepWidth; i++) begin
      count += int'(keep[i]);
    end
    return count;
  endfunction

  function automatic logic legal_last_keep(logic [KeepWidth-1:0] keep);
    return keep == 4'b0001 || keep == 4'b0011 || keep == 4'b0111 || keep == 4'b1111;
  endfunction

  function automatic int max0(int value);
    return value > 0 ? value : 0;
  endfunction

  // The admission rule of the interface specification
  function automatic logic ref_grant(int tclass);
    int others;
    others = 0;
    for (int d = 0; d < Classes; d++) begin
      if (d != tclass) begin
        others += max0(cfg_reserved[d] - ref_held[d]);
      end
    end
    if (ref_free < 1) begin
      return 1'b0;
    end
    if (ref_held[tclass] < cfg_reserved[tclass]) begin
      return 1'b1;
    end
    return ref_held[tclass] < cfg_max[tclass] && ref_free > others;
  endfunction

  task automatic expect_drop(input int tclass, input int reason, input int id);
    xd_class[xd_wr%EventSlots]  = tclass;
    xd_reason[xd_wr%EventSlots] = reason;
    xd_cycle[xd_wr%EventSlots]  = cycle;
    xd_wr++;
    cov_reason[reason]++;
    check_hand(id, reason);
  endtask

  task automatic check_hand(input int id, input int outcome);
    int tag;
    tag = rf_tag[id%FrameSlots];
    if (tag >= 0 && hand_outcome[tag%FrameSlots] >= 0) begin
      hand_checked++;
      if (hand_outcome[tag%FrameSlots] != outcome) begin
        fail($sformatf(
             "frame %0d: the model gives outcome %0d, the hand calculation %0d",
             tag,
             outcome,
             hand_outcome[tag%FrameSlots]
             ));
      end
    end
  endtask

  // One decision cycle of the model for the word accepted in the previous cycle
  task automatic ref_decide(output logic exp_alloc, output logic exp_first, output int exp_class,
                            output logic exp_abort, output logic exp_orphan);
    int   returned_class;
    int   returned_cells;
    int   own_cells;
    int   index;
    int   length;
    int   reason;
    logic grant;
    logic granted;

    exp_alloc = 1'b0;
    exp_first = 1'b0;
    exp_class = 0;
    exp_abort = 1'b0;
    exp_orphan = 1'b0;
    returned_cells = 0;
    returned_class = 0;
    own_cells = 0;
    granted = 1'b0;
    if (!pw_valid) begin
      return;
    end

    if (pw_start) begin
      if (ref_open && !ref_dropped) begin
        expect_drop(ref_class, DropAborted, ref_id);
        returned_cells = rf_cells[ref_id%FrameSlots];
        returned_class = ref_class;
        exp_abort = returned_cells > 0;
      end
      ref_frames++;
      ref_id = ref_frames;
      ref_open = 1'b1;
      ref_dropped = 1'b0;
      ref_words = 0;
      ref_max = pw_max;
      ref_class = pw_class;
      rf_class[ref_id%FrameSlots] = pw_class;
      rf_cells[ref_id%FrameSlots] = 0;
      rf_tag[ref_id%FrameSlots] = pw_tag;
      rf_data[ref_id%FrameSlots] = ref_data_wr;
      if (pw_tag >= 0 && hand_class[pw_tag % FrameSlots] >= 0 &&
          hand_class[pw_tag % FrameSlots] != pw_class) begin
        fail($sformatf(
             "frame %0d: the model puts it in class %0d, the hand calculation in %0d",
             pw_tag,
             pw_class,
             hand_class[pw_tag%FrameSlots]
             ));
      end
    end else if (!ref_open) begin
      exp_orphan = 1'b1;
      cov_orphan++;
      return;
    end

    if (ref_dropped) begin
      ref_open = !pw_last;
    end else begin
      index = ref_words;
      ref_words++;
      length = WordBytes * index + (pw_last ? ones(pw_keep) : WordBytes);
      reason = -1;
      grant  = 1'b0;
      if (pw_last ? !legal_last_keep(pw_keep) : pw_keep != 4'b1111) begin
        reason = DropKeep;
      end else if (length + FcsBytes > ref_max) begin
        reason = DropLong;
      end else if (index % WordsPerCell == 0) begin
        grant = ref_grant(ref_class);
        if (!grant) begin
          reason = DropNoCell;
        end
      end
      if (reason < 0 && pw_last && length < MinFabricBytes) begin
        reason = DropShort;
      end

      if (reason < 0 && grant) begin
        exp_alloc = 1'b1;
        exp_first = index == 0;
        exp_class = ref_class;
        granted   = 1'b1;
        if (ref_held[ref_class] >= cfg_reserved[ref_class]) begin
          cov_grant_shared++;
        end
      end

      if (reason >= 0) begin
        expect_drop(ref_class, reason, ref_id);
        own_cells   = rf_cells[ref_id%FrameSlots];
        exp_abort   = exp_abort || own_cells > 0;
        ref_dropped = 1'b1;
      end else begin
        ref_data[ref_data_wr%DataSlots] = pw_data;
        ref_data_wr++;
        if (pw_last) begin
          rf_length[ref_id%FrameSlots] = length;
          rf_tlast_cycle[ref_id%FrameSlots] = cycle - 1;
          xc_id[xc_wr%EventSlots] = ref_id;
          xc_wr++;
          check_hand(ref_id, Outcome_Commit);
        end
      end
      ref_open = !pw_last;
    end

    // Counts move after the decision
    ref_held[returned_class] -= returned_cells;
    ref_free += returned_cells;
    if (granted) begin
      ref_held[ref_class]++;
      ref_free--;
      rf_cells[ref_id%FrameSlots]++;
    end
    if (own_cells > 0) begin
      ref_held[ref_class] -= own_cells;
      ref_free += own_cells;
      rf_cells[ref_id%FrameSlots] = 0;
    end
    if (returned_cells > 0 && exp_abort) begin
      cov_abort++;
    end
  endtask

  // CQF queue choice at the start word
  task automatic ref_queue_class(input int fabric_class, output int queue_class);
    logic odd_closed;
    logic even_closed;
    queue_class = fabric_class;
    if (cfg_cqf_enable && (fabric_class == cfg_cqf_odd || fabric_class == cfg_cqf_even)) begin
      odd_closed  = !gate_now[cfg_cqf_odd];
      even_closed = !gate_now[cfg_cqf_even];
      if (odd_closed != even_closed) begin
        queue_class = odd_closed ? cfg_cqf_odd : cfg_cqf_even;
      end else if (ref_cqf_assigned) begin
        queue_class = ref_cqf_odd ? cfg_cqf_odd : cfg_cqf_even;
      end
    end
  endtask

  // The last decided CQF phase, kept in every cycle with or without frames
  task automatic ref_track_cqf();
    logic odd_closed;
    logic even_closed;
    odd_closed  = !gate_now[cfg_cqf_odd];
    even_closed = !gate_now[cfg_cqf_even];
    if (cfg_cqf_enable && odd_closed != even_closed) begin
      ref_cqf_assigned = 1'b1;
      ref_cqf_odd = odd_closed;
    end
  endtask

  task automatic model_reset();
    ref_free = NumCells;
    bm_free  = NumCells;
    for (int c = 0; c < Classes; c++) begin
      ref_held[c] = 0;
      bm_held[c]  = 0;
    end
    ref_open = 1'b0;
    ref_dropped = 1'b0;
    ref_cqf_assigned = 1'b0;
    ref_cqf_odd = 1'b0;
    pw_valid = 1'b0;
    xd_rd = xd_wr;
    xc_rd = xc_wr;
    for (int i = 0; i < NumCells; i++) begin
      pool[i] = i;
      cell_state[i] = 0;
      cell_seen[i] = 1'b0;
      cell_rows[i] = '0;
    end
    pool_head = 0;
    pool_count = NumCells;
    open_count = 0;
    queued_count = 0;
    for (int i = 0; i < FrameSlots; i++) begin
      bf_live[i] = 1'b0;
    end
    rsp_rd = rsp_wr;
    rsp_last_due = 0;
  endtask

  function automatic int pool_take();
    int cell_num;
    cell_num  = pool[pool_head];
    pool_head = (pool_head + 1) % NumCells;
    pool_count--;
    return cell_num;
  endfunction

  task automatic pool_give(input int cell_num);
    if (cell_state[cell_num] == 0) begin
      fail($sformatf("buffer manager model returns cell %0d twice", cell_num));
    end
    pool[(pool_head+pool_count)%NumCells] = cell_num;
    pool_count++;
    cell_state[cell_num] = 0;
    cell_seen[cell_num]  = 1'b0;
  endtask

  task automatic bm_return(input int frame);
    int tclass;
    tclass = bf_class[frame%FrameSlots];
    for (int i = 0; i < bf_count[frame%FrameSlots]; i++) begin
      pool_give(bf_cell[(frame%FrameSlots)*CellsPerFrameMax+i]);
    end
    bm_held[tclass] -= bf_count[frame%FrameSlots];
    bm_free += bf_count[frame%FrameSlots];
  endtask

  // A queued frame leaves: the buffer manager model and the reference model both return its cells.
  task automatic release_queued(input int position);
    int frame;
    int id;
    frame = queued[position];
    queued[position] = queued[queued_count-1];
    queued_count--;
    bm_return(frame);
    id = bf_ref[frame%FrameSlots];
    bf_live[frame%FrameSlots] = 1'b0;
    if (id < 0) begin
      ref_held[bf_class[frame%FrameSlots]] -= bf_count[frame%FrameSlots];
      ref_free += bf_count[frame%FrameSlots];
    end else begin
      ref_held[bf_ref_class[frame%FrameSlots]] -= bf_ref_cells[frame%FrameSlots];
      ref_free += bf_ref_cells[frame%FrameSlots];
    end
  endtask

  task automatic check_commit(input int frame, input int length);
    int id;
    int rows;
    int cells;
    int cell_num;
    int word;
    row_t row_data;
    logic [DataWidth-1:0] expected;
    logic [DataWidth-1:0] actual;
    logic [DataWidth-1:0] mask;

    if (xc_rd == xc_wr) begin
      fail("commit without a completed frame");
      return;
    end
    id = xc_id[xc_rd%EventSlots];
    xc_rd++;
    bf_ref[frame%FrameSlots] = id;
    bf_ref_class[frame%FrameSlots] = rf_class[id%FrameSlots];
    bf_ref_cells[frame%FrameSlots] = rf_cells[id%FrameSlots];
    cov_commit++;
    if (length != rf_length[id%FrameSlots]) begin
      fail($sformatf("commit length %0d, expected %0d", length, rf_length[id%FrameSlots]));
      return;
    end
    if (cycle - rf_tlast_cycle[id%FrameSlots] > CommitLatencyMax) begin
      fail($sformatf("commit %0d cycles after tlast", cycle - rf_tlast_cycle[id%FrameSlots]));
    end
    cells = (length + CellBytes - 1) / CellBytes;
    if (bf_count[frame%FrameSlots] != cells) begin
      fail($sformatf(
           "frame of %0d bytes committed with %0d cells", length, bf_count[frame%FrameSlots]));
      return;
    end
    rows = (length + RowBytes - 1) / RowBytes;
    for (int r = 0; r < rows; r++) begin
      cell_num = bf_cell[(frame%FrameSlots)*CellsPerFrameMax+r/RowsPerCell];
      if (!cell_rows[cell_num][r%RowsPerCell]) begin
        fail($sformatf("commit before row %0d of a %0d-byte frame was written", r, length));
        continue;
      end
      row_data = ram[cell_num*RowsPerCell+r%RowsPerCell];
      for (int w = 0; w < WordsPerRow; w++) begin
        word = r * WordsPerRow + w;
        if (word * WordBytes >= length) begin
          break;
        end
        expected = ref_data[(rf_data[id%FrameSlots]+word)%DataSlots];
        actual = row_data[w*DataWidth+:DataWidth];
        mask = '1;
        if ((word + 1) * WordBytes > length) begin
          mask = (1 << (8 * (length - word * WordBytes))) - 1;
        end
        if ((expected & mask) != (actual & mask)) begin
          fail($sformatf(
               "word %0d of a %0d-byte frame: %08x in the RAM, %08x sent",
               word,
               length,
               actual,
               expected
               ));
        end
      end
    end
    for (int i = 0; i < cells; i++) begin
      cell_state[bf_cell[(frame%FrameSlots)*CellsPerFrameMax+i]] = 2;
    end
  endtask

  // PORT TRACE

  always @(posedge clk) begin
    if (trace_on && cycle >= trace_from && cycle < trace_from + 400) begin
      $display(
          "%0d: in %0b%0b %h k%h l%0b u%h | alloc %0b f%0b c%0d | rsp %0b %0d | abort %0b | wr %0b/%0b c%0d r%0d | commit %0b %0d | drop %0b %0d %0d | free %0d",
          cycle, s_axis_tvalid, s_axis_tready, s_axis_tdata, s_axis_tkeep, s_axis_tlast,
          s_axis_tuser, alloc_req.valid, alloc_req.first, alloc_req.tclass, alloc_rsp.valid,
          alloc_rsp.cell_id, abort, row_wr.valid, row_wr_ready, row_wr.cell_id, row_wr.row,
          commit.valid, commit.length, drop_event.valid, drop_event.tclass, drop_event.reason,
          cells_free);
    end
  end

  // The request and abort ports are registered, so they show the decision of the cycle before
  logic pend_alloc = 1'b0;
  logic pend_first = 1'b0;
  int   pend_class = 0;
  logic pend_abort = 1'b0;
  int   pend_held[Classes];
  int   pend_free = 0;

  // MODELS, ONE STEP PER CLOCK
  always @(posedge clk) begin
    logic exp_alloc;
    logic exp_first;
    int   exp_class;
    logic exp_abort;
    logic exp_orphan;
    int   before_held[Classes];
    int   before_free;
    logic accepted;
    int   frame;
    int   cell_num;
    int   tclass;
    int   queue_class;

    if (cycle > Watchdog) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $finish;
    end

    if (!rst_n) begin
      if (s_axis_tready) begin
        fail("tready high in reset");
      end
      model_reset();
      pend_alloc = 1'b0;
      pend_abort = 1'b0;
      pend_free  = 0;
      for (int c = 0; c < Classes; c++) begin
        pend_held[c] = 0;
      end
      alloc_rsp <= '0;
      row_wr_ready <= 1'b0;
      cells_free <= cell_count_t'(NumCells);
      for (int c = 0; c < Classes; c++) begin
        cells_held[c] <= '0;
      end
    end else begin
      if (prev_rst_n && !s_axis_tready) begin
        fail("tready low outside reset");
      end

      // Decision of the word accepted in the previous cycle, seen at the ports one cycle later
      for (int c = 0; c < Classes; c++) begin
        before_held[c] = ref_held[c];
      end
      before_free = ref_free;
      ref_decide(exp_alloc, exp_first, exp_class, exp_abort, exp_orphan);
      if (alloc_req.valid !== pend_alloc) begin
        fail($sformatf("alloc_req.valid %0b, expected %0b", alloc_req.valid, pend_alloc));
      end else if (pend_alloc && (alloc_req.first !== pend_first || alloc_req.tclass != pend_class)) begin
        fail($sformatf(
             "alloc_req first %0b class %0d, expected first %0b class %0d",
             alloc_req.first,
             alloc_req.tclass,
             pend_first,
             pend_class
             ));
      end
      if (abort !== pend_abort) begin
        fail($sformatf("abort %0b, expected %0b", abort, pend_abort));
      end
      pend_alloc = exp_alloc;
      pend_first = exp_first;
      pend_class = exp_class;
      pend_abort = exp_abort;
      for (int c = 0; c < Classes; c++) begin
        pend_held[c] = ref_held[c] - before_held[c];
      end
      pend_free = ref_free - before_free;
      if (orphan_word !== exp_orphan) begin
        fail($sformatf("orphan_word %0b, expected %0b", orphan_word, exp_orphan));
      end

      // Drop events
      if (drop_event.valid) begin
        if (xd_rd == xd_wr) begin
          fail($sformatf(
               "unexpected drop event class %0d reason %0d", drop_event.tclass, drop_event.reason));
        end else begin
          if (drop_event.tclass != xd_class[xd_rd % EventSlots] ||
              drop_event.reason != xd_reason[xd_rd % EventSlots]) begin
            fail($sformatf(
                 "drop event class %0d reason %0d, expected class %0d reason %0d",
                 drop_event.tclass,
                 drop_event.reason,
                 xd_class[xd_rd%EventSlots],
                 xd_reason[xd_rd%EventSlots]
                 ));
          end
          if (xd_rd + 1 < xd_wr && xd_cycle[(xd_rd + 1) % EventSlots] == xd_cycle[xd_rd % EventSlots]) begin
            cov_double++;
          end
          xd_rd++;
        end
      end
      if (xd_rd != xd_wr && cycle > xd_cycle[xd_rd%EventSlots] + DropLatencyMax) begin
        fail("drop event missing or late");
        xd_rd++;
      end

      // Alloc responses delivered in this cycle
      if (alloc_rsp.valid) begin
        if (cell_state[alloc_rsp.cell_id] == 1) begin
          cell_seen[alloc_rsp.cell_id] = 1'b1;
        end else begin
          cov_dead_rsp++;
        end
      end

      // Buffer manager: a row write accepted with the abort of its frame lands at the same edge as
      // the return of its cells, then abort, alloc and commit in the order of the contract
      if (row_wr.valid && row_wr_ready) begin
        cell_num = row_wr.cell_id;
        if (cell_state[cell_num] != 1 || !cell_seen[cell_num]) begin
          fail($sformatf(
               "row write to cell %0d (state %0d, answered %0b), not a cell of a frame in reception",
               cell_num,
               cell_state[cell_num],
               cell_seen[cell_num]
               ));
        end else if (cell_rows[cell_num][row_wr.row]) begin
          fail($sformatf("row %0d of cell_num %0d written twice", row_wr.row, cell_num));
        end else begin
          cell_rows[cell_num][row_wr.row] = 1'b1;
          ram[cell_num*RowsPerCell+row_wr.row] = row_wr.data;
        end
      end
      if (abort) begin
        if (open_count == 0 || bf_count[open_frame[open_count-1]%FrameSlots] == 0) begin
          fail("abort without a frame holding cells");
        end else begin
          open_count--;
          bm_return(open_frame[open_count]);
          bf_live[open_frame[open_count]%FrameSlots] = 1'b0;
        end
      end
      if (alloc_req.valid) begin
        if (bm_free == 0 || pool_count == 0) begin
          fail("alloc_req with no free cell_num");
        end else begin
          if (alloc_req.first) begin
            if (open_count == OpenSlots) begin
              fail("too many frames open at the buffer manager");
              open_count--;
            end
            bm_frames++;
            frame = bm_frames;
            if (bf_live[frame%FrameSlots]) begin
              fail("frame records of the buffer manager model exhausted");
            end
            bf_live[frame%FrameSlots] = 1'b1;
            bf_class[frame%FrameSlots] = alloc_req.tclass;
            bf_count[frame%FrameSlots] = 0;
            bf_ref[frame%FrameSlots] = -1;
            bf_tag[frame%FrameSlots] = -1;
            open_frame[open_count] = frame;
            open_count++;
          end else if (open_count == 0) begin
            fail("alloc_req for a later cell_num without an open frame");
            frame = -1;
          end else begin
            frame = open_frame[open_count-1];
            if (bf_class[frame%FrameSlots] != alloc_req.tclass) begin
              fail("alloc_req class changed within a frame");
            end
          end
          if (frame >= 0) begin
            cell_num = pool_take();
            cell_state[cell_num] = 1;
            cell_seen[cell_num] = 1'b0;
            cell_rows[cell_num] = '0;
            if (bf_count[frame%FrameSlots] < CellsPerFrameMax) begin
              bf_cell[(frame%FrameSlots)*CellsPerFrameMax+bf_count[frame%FrameSlots]] = cell_num;
              bf_count[frame%FrameSlots]++;
            end else begin
              fail("more cells than a frame can have");
            end
            tclass = alloc_req.tclass;
            bm_held[tclass]++;
            bm_free--;
            rsp_cell[rsp_wr%RspSlots] = cell_num;
            rsp_due[rsp_wr%RspSlots] = cycle + (rsp_slow ? RspLatencyMax :
                                                1 + model_below(RspLatencyMax));
            if (rsp_due[rsp_wr%RspSlots] <= rsp_last_due) begin
              rsp_due[rsp_wr%RspSlots] = rsp_last_due + 1;
            end
            rsp_last_due = rsp_due[rsp_wr%RspSlots];
            rsp_wr++;
          end
        end
      end
      if (row_wr.valid && !row_wr_ready) begin
        fail("row write offered while the data RAM is in reset");
      end
      if (u_dut.u_rows.row_full_q != '0 && !row_wr.valid && u_dut.frame_start) begin
        cov_row_wait++;
      end
      if (commit.valid) begin
        if (open_count == 0) begin
          fail("commit without an open frame");
        end else begin
          frame = open_frame[0];
          for (int i = 1; i < open_count; i++) begin
            open_frame[i-1] = open_frame[i];
          end
          open_count--;
          check_commit(frame, commit.length);
          queued[queued_count] = frame;
          queued_count++;
        end
      end

      // Phantom frames and returns of queued frames
      // A phantom frame stands for queued frames of a class, in records of at most 32 cells
      if (phantom_seq != phantom_done) begin
        for (int i = 0; i < phantom_cells; i++) begin
          if (i % CellsPerFrameMax == 0) begin
            bm_frames++;
            frame = bm_frames;
            if (bf_live[frame%FrameSlots]) begin
              fail("frame records of the buffer manager model exhausted");
            end
            bf_live[frame%FrameSlots] = 1'b1;
            bf_class[frame%FrameSlots] = phantom_class;
            bf_count[frame%FrameSlots] = 0;
            bf_ref[frame%FrameSlots] = -1;
            bf_tag[frame%FrameSlots] = phantom_tag;
            queued[queued_count] = frame;
            queued_count++;
          end
          cell_num = pool_take();
          cell_state[cell_num] = 2;
          bf_cell[(frame%FrameSlots)*CellsPerFrameMax+bf_count[frame%FrameSlots]] = cell_num;
          bf_count[frame%FrameSlots]++;
        end
        bm_held[phantom_class] += phantom_cells;
        bm_free -= phantom_cells;
        ref_held[phantom_class] += phantom_cells;
        ref_free -= phantom_cells;
        phantom_done = phantom_seq;
      end
      if (return_seq != return_done) begin
        for (int i = queued_count - 1; i >= 0; i--) begin
          frame = queued[i];
          if (return_tag < 0 || bf_tag[frame % FrameSlots] == return_tag ||
              (bf_ref[frame % FrameSlots] >= 0 &&
               rf_tag[bf_ref[frame % FrameSlots] % FrameSlots] == return_tag)) begin
            release_queued(i);
          end
        end
        return_done = return_seq;
      end else if (queued_count > 0 && model_below(1000) < return_permille) begin
        release_queued(model_below(queued_count));
      end

      // The models must agree on every count, the decision still in the port register aside
      if (bm_free + pend_free != ref_free) begin
        fail($sformatf("free cells %0d at the buffer manager and %0d in flight, %0d in the model",
                       bm_free, pend_free, ref_free));
        ref_free = bm_free + pend_free;
      end
      for (int c = 0; c < Classes; c++) begin
        if (bm_held[c] + pend_held[c] != ref_held[c]) begin
          fail($sformatf(
               "class %0d holds %0d cells at the buffer manager and %0d in flight, %0d in the model",
               c,
               bm_held[c],
               pend_held[c],
               ref_held[c]
               ));
          ref_held[c] = bm_held[c] + pend_held[c];
        end
      end
      tclass = bm_free;
      for (int c = 0; c < Classes; c++) begin
        tclass += bm_held[c];
      end
      if (tclass != NumCells || bm_free != pool_count) begin
        fail("cells not conserved in the buffer manager model");
      end

      cells_free <= cell_count_t'(bm_free);
      for (int c = 0; c < Classes; c++) begin
        cells_held[c] <= cell_count_t'(bm_held[c]);
      end

      // Next alloc response
      if (rsp_rd != rsp_wr && rsp_due[rsp_rd%RspSlots] == cycle + 1) begin
        alloc_rsp.valid   <= 1'b1;
        alloc_rsp.cell_id <= cell_t'(rsp_cell[rsp_rd%RspSlots]);
        rsp_rd++;
      end else begin
        alloc_rsp <= '0;
      end

      // The data RAM takes every row write in the cycle it is offered
      row_wr_ready <= 1'b1;
    end
    prev_rst_n = rst_n;

    // Fabric: the accepted word goes to the model, then the next word is presented
    accepted   = s_axis_tvalid && s_axis_tready;
    pw_valid   = 1'b0;
    if (rst_n && accepted) begin
      pw_valid = 1'b1;
      pw_data  = s_axis_tdata;
      pw_keep  = s_axis_tkeep;
      pw_last  = s_axis_tlast;
      pw_start = s_axis_tuser[ClassWidth];
      pw_max   = cfg_max_frame;
      pw_tag   = fab_tag[fab_rd%FabricSlots];
      if (pw_start) begin
        ref_queue_class(int'(s_axis_tuser[ClassWidth-1:0]), queue_class);
        pw_class = queue_class;
      end
      fab_rd++;
    end
    if (rst_n) begin
      ref_track_cqf();
    end
    if (accepted || !s_axis_tvalid) begin
      if (fab_rd != fab_wr && fab_gap[fab_rd%FabricSlots] > 0) begin
        fab_gap[fab_rd%FabricSlots]--;
        s_axis_tvalid <= 1'b0;
      end else if (fab_rd != fab_wr) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= fab_data[fab_rd%FabricSlots];
        s_axis_tkeep  <= fab_keep[fab_rd%FabricSlots];
        s_axis_tlast  <= fab_last[fab_rd%FabricSlots];
        s_axis_tuser  <= fab_user[fab_rd%FabricSlots];
      end else begin
        s_axis_tvalid <= 1'b0;
      end
    end

    cycle <= cycle + 1;
  end

  // GENERATOR
  task automatic push_word(input logic [DataWidth-1:0] data, input logic [KeepWidth-1:0] keep,
                           input logic last, input logic start, input int tclass, input int tag);
    while (fab_wr - fab_rd >= FabricSlots - 8) begin
      @(posedge clk);
    end
    fab_data[fab_wr%FabricSlots] = data;
    fab_keep[fab_wr%FabricSlots] = keep;
    fab_last[fab_wr%FabricSlots] = last;
    fab_user[fab_wr%FabricSlots] = {start, class_t'(tclass)};
    fab_gap[fab_wr%FabricSlots]  = gen_below(100) < gap_percent ? 1 + gen_below(3) : 0;
    fab_tag[fab_wr%FabricSlots]  = tag;
    fab_wr++;
  endtask

  function automatic logic [KeepWidth-1:0] last_keep(int bytes);
    case (bytes % WordBytes)
      1: return 4'b0001;
      2: return 4'b0011;
      3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // Sends a frame of the given bytes. A bad keep can replace word bad_word, cut_words > 0 sends
  // only that many words and no tlast, and pause_words > 0 waits after that many words until
  // they were accepted and then sets MaxFrame to pause_max_frame.
  task automatic send_frame(input int tclass, input int bytes, input int outcome,
                            input int queue_class = -1, input int bad_word = -1,
                            input logic [KeepWidth-1:0] bad_keep = 4'b0000, input int cut_words = 0,
                            input int pause_words = 0, input int pause_max_frame = 0);
    int words;
    int tag;
    logic [KeepWidth-1:0] keep;
    gen_frames++;
    tag = gen_frames;
    hand_outcome[tag%FrameSlots] = outcome;
    hand_class[tag%FrameSlots] = queue_class;
    if (outcome >= 0) begin
      hand_expected++;
    end
    words = (bytes + WordBytes - 1) / WordBytes;
    if (cut_words > 0 && cut_words < words) begin
      words = cut_words;
    end else begin
      cut_words = 0;
    end
    for (int i = 0; i < words; i++) begin
      keep = (i == words - 1 && cut_words == 0) ? last_keep(bytes) : 4'b1111;
      if (i == bad_word) begin
        keep = bad_keep;
      end
      push_word({16'(gen_below(1 << 16)), 16'(gen_below(1 << 16))}, keep,
                i == words - 1 && cut_words == 0, i == 0, tclass, i == 0 ? tag : -1);
      if (pause_words > 0 && i == pause_words - 1) begin
        wait_fabric();
        @(posedge clk);
        cfg_max_frame <= pause_max_frame;
      end
    end
  endtask

  task automatic send_orphans(input int count);
    for (int i = 0; i < count; i++) begin
      push_word({16'(gen_below(1 << 16)), 16'(gen_below(1 << 16))}, 4'b1111, 1'b0, 1'b0, 0, -1);
    end
  endtask

  task automatic wait_fabric();
    while (fab_rd != fab_wr || s_axis_tvalid) begin
      @(posedge clk);
    end
  endtask

  // Waits until every word was decided and every completed frame committed
  task automatic settle();
    int quiet;
    wait_fabric();
    quiet = 0;
    while (quiet < 24) begin
      @(posedge clk);
      if (xc_rd == xc_wr && xd_rd == xd_wr && !row_wr.valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic add_phantom(input int tclass, input int cells, input int tag);
    @(posedge clk);
    phantom_class = tclass;
    phantom_cells = cells;
    phantom_tag   = tag;
    phantom_seq++;
    while (phantom_done != phantom_seq) begin
      @(posedge clk);
    end
  endtask

  task automatic return_frames(input int tag);
    @(posedge clk);
    return_tag = tag;
    return_seq++;
    while (return_done != return_seq) begin
      @(posedge clk);
    end
  endtask

  task automatic set_limits(input int tclass, input int reserved, input int maximum);
    @(posedge clk);
    cfg_reserved[tclass] <= reserved;
    cfg_max[tclass] <= maximum;
    @(posedge clk);
  endtask

  task automatic default_config();
    @(posedge clk);
    for (int c = 0; c < Classes; c++) begin
      cfg_reserved[c] <= 0;
      cfg_max[c] <= NumCells;
    end
    cfg_max_frame <= MaxFrameDefault;
    cfg_cqf_enable <= 1'b0;
    gate_now <= '1;
    @(posedge clk);
  endtask

  // SCENARIOS
  task automatic scenario_reset();
    // The tail of a frame cut by a reset waits at the port while the block is in reset
    send_orphans(3);
    send_frame(2, 64, Outcome_Commit);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    settle();
    if (cov_orphan != 3) begin
      fail($sformatf("%0d orphan words after reset, expected 3", cov_orphan));
    end
  endtask

  task automatic scenario_checks();
    gap_percent = 0;
    send_frame(1, 60, Outcome_Commit);
    send_frame(1, 59, DropShort);
    send_frame(1, 61, Outcome_Commit);
    send_frame(1, 62, Outcome_Commit);
    send_frame(1, 63, Outcome_Commit);
    send_frame(1, 1, DropShort);
    send_frame(1, 4, DropShort);
    send_frame(1, 1, DropKeep, -1, 0, 4'b0010);
    send_frame(3, 100, DropKeep, -1, 3, 4'b0111);
    send_frame(3, 100, DropKeep, -1, 24, 4'b0101);
    send_frame(3, 100, DropKeep, -1, 24, 4'b0000);
    send_frame(3, 99, DropKeep, -1, 24, 4'b1000);
    send_frame(3, 40, DropKeep, -1, 9, 4'b1110);
    send_frame(4, 1518, Outcome_Commit);
    send_frame(4, 1519, DropLong);
    send_frame(4, 1600, DropLong);
    send_frame(5, 129, Outcome_Commit);
    send_frame(5, 257, Outcome_Commit);
    send_frame(5, 256, Outcome_Commit);
    send_orphans(2);
    send_frame(6, 500, DropAborted, -1, -1, 4'b0000, 20);
    send_frame(6, 300, Outcome_Commit);
    send_frame(6, 300, DropKeep, -1, 5, 4'b0001, 30);
    send_frame(6, 200, DropAborted, -1, -1, 4'b0000, 1);
    send_frame(6, 2, DropShort);
    send_frame(7, 300, DropAborted, -1, -1, 4'b0000, 40);
    send_frame(7, 1, DropKeep, -1, 0, 4'b0000);
    send_frame(7, 64, Outcome_Commit);
    settle();

    // MaxFrame is taken at the start word
    send_frame(2, 1518, Outcome_Commit, -1, -1, 4'b0000, 0, 100, 64);
    send_frame(2, 1518, DropLong, -1, -1, 4'b0000, 0, 10, MaxFrameDefault);
    settle();
    @(posedge clk);
    cfg_max_frame <= 2048;
    send_frame(0, 2044, Outcome_Commit);
    send_frame(0, 2045, DropLong);
    settle();

    // Keep before long at the same word
    @(posedge clk);
    cfg_max_frame <= 64;
    send_frame(0, 100, DropKeep, -1, 15, 4'b0111);
    send_frame(0, 100, DropLong);
    send_frame(0, 60, Outcome_Commit);
    send_frame(0, 61, DropLong);
    settle();

    // Long at the word that opens the second cell, which then asks for no cell
    @(posedge clk);
    cfg_max_frame <= 132;
    send_frame(0, 200, DropLong);
    send_frame(0, 128, Outcome_Commit);
    send_frame(0, 129, DropLong);
    settle();

    // A full row, then a one-word last row waiting for its cell, then the next frame at once
    @(posedge clk);
    cfg_max_frame <= MaxFrameDefault;
    rsp_slow = 1;
    send_frame(1, 132, Outcome_Commit);
    send_frame(1, 68, Outcome_Commit);
    send_frame(1, 260, Outcome_Commit);
    send_frame(1, 129, Outcome_Commit);
    send_frame(1, 164, Outcome_Commit);
    send_frame(1, 100, DropAborted, -1, -1, 4'b0000, 8);
    send_frame(1, 132, Outcome_Commit);
    send_frame(1, 300, DropAborted, -1, -1, 4'b0000, 16);
    send_frame(1, 100, Outcome_Commit);
    settle();
    rsp_slow = 0;
    if (cov_row_wait == 0) begin
      fail("no last row waited for its cell as the next frame started");
    end
    default_config();
  endtask

  task automatic scenario_admission();
    gap_percent = 0;
    return_frames(-1);
    default_config();

    // Pool empty: every reason still takes its place in the order
    add_phantom(0, 500, PhantomTag + 1);
    add_phantom(0, 12, PhantomTag + 2);
    send_frame(1, 1, DropNoCell);
    send_frame(1, 100, DropKeep, -1, 0, 4'b0111);
    settle();
    @(posedge clk);
    cfg_max_frame <= 7;
    send_frame(1, 100, DropLong);
    settle();
    @(posedge clk);
    cfg_max_frame <= MaxFrameDefault;

    // A reservation raised while the pool is full still needs a free cell_num
    set_limits(3, 8, NumCells);
    send_frame(3, 60, DropNoCell);
    settle();

    // Shared cells are counted net of the other classes' unused reservations
    return_frames(PhantomTag + 2);
    send_frame(5, 1500, DropNoCell);
    send_frame(3, 1000, Outcome_Commit);
    send_frame(3, 200, Outcome_Commit);
    send_frame(6, 256, Outcome_Commit);
    settle();
    if (ref_free != 0) begin
      fail($sformatf("admission scenario expected an empty pool, the model has %0d", ref_free));
    end
    set_limits(6, 10, NumCells);
    send_frame(6, 60, DropNoCell);
    send_frame(4, 60, DropNoCell);
    settle();
    return_frames(gen_frames - 4);
    send_frame(7, 60, DropNoCell);
    send_frame(6, 60, Outcome_Commit);
    send_frame(3, 60, Outcome_Commit);
    settle();

    // Maximum per class
    return_frames(-1);
    default_config();
    set_limits(2, 0, 3);
    send_frame(2, 384, Outcome_Commit);
    send_frame(2, 60, DropNoCell);
    send_frame(2, 385, DropNoCell);
    settle();
    @(posedge clk);
    cfg_max_frame <= 132;
    return_frames(-1);
    set_limits(2, 0, 1);
    send_frame(2, 200, DropLong);
    @(posedge clk);
    cfg_max_frame <= MaxFrameDefault;
    send_frame(2, 200, DropNoCell);
    settle();
    return_frames(-1);
    set_limits(2, 4, 4);
    send_frame(2, 512, Outcome_Commit);
    send_frame(2, 60, DropNoCell);
    settle();

    // Decisions in consecutive cycles: the 129-byte frame takes its second cell at its last word,
    // and the start word right behind it must see that cell. The 1-word frame then aborts the
    // cut frame, and the start word right behind it must see the cell returned.
    return_frames(-1);
    set_limits(2, 0, 2);
    send_frame(2, 129, Outcome_Commit);
    send_frame(2, 60, DropNoCell);
    settle();
    return_frames(-1);
    set_limits(2, 0, 1);
    send_frame(2, 100, DropAborted, -1, -1, 4'b0000, 3);
    send_frame(2, 4, DropNoCell);
    send_frame(2, 60, Outcome_Commit);
    settle();

    // The same two cases on the free count alone, with the pool nearly empty
    return_frames(-1);
    default_config();
    add_phantom(0, NumCells - 2, PhantomTag + 3);
    send_frame(1, 129, Outcome_Commit);
    send_frame(1, 60, DropNoCell);
    settle();
    return_frames(-1);
    add_phantom(0, NumCells - 1, PhantomTag + 4);
    send_frame(1, 100, DropAborted, -1, -1, 4'b0000, 3);
    send_frame(1, 4, DropNoCell);
    send_frame(1, 60, Outcome_Commit);
    settle();
    return_frames(-1);
    default_config();
  endtask

  task automatic scenario_cqf();
    gap_percent = 0;
    @(posedge clk);
    cfg_cqf_enable <= 1'b1;
    cfg_cqf_odd <= 2;
    cfg_cqf_even <= 5;
    gate_now <= '1;
    send_frame(2, 60, Outcome_Commit, 2);
    send_frame(5, 60, Outcome_Commit, 5);
    wait_fabric();
    @(posedge clk);
    gate_now <= 8'b1111_1011;
    send_frame(5, 60, Outcome_Commit, 2);
    send_frame(2, 60, Outcome_Commit, 2);
    wait_fabric();
    @(posedge clk);
    gate_now <= '1;
    send_frame(5, 60, Outcome_Commit, 2);
    send_frame(3, 60, Outcome_Commit, 3);
    wait_fabric();
    @(posedge clk);
    gate_now <= 8'b1101_1111;
    send_frame(2, 60, Outcome_Commit, 5);
    send_frame(2, 1, DropShort, 5);
    wait_fabric();
    @(posedge clk);
    gate_now <= 8'b1101_1011;
    send_frame(2, 60, Outcome_Commit, 5);
    send_frame(7, 60, Outcome_Commit, 7);
    wait_fabric();
    @(posedge clk);
    cfg_cqf_enable <= 1'b0;
    send_frame(2, 60, Outcome_Commit, 2);
    send_frame(5, 60, Outcome_Commit, 5);
    settle();
    return_frames(-1);
    default_config();
  endtask

  // Random traffic with errors, cuts, orphans, limit changes and a changing pool
  task automatic scenario_random(input int frames);
    int   tclass;
    int   bytes;
    int   pick;
    int   remaining;
    logic cut_pending;
    logic gate_toggle;

    return_frames(-1);
    cut_pending = 1'b0;
    for (int n = 0; n < frames; n++) begin
      if (n % 200 == 0) begin
        @(posedge clk);
        remaining = NumCells;
        for (int c = 0; c < Classes; c++) begin
          pick = gen_below(4) == 0 ? 0 : gen_below(remaining / 4 + 1);
          remaining -= pick;
          cfg_reserved[c] <= pick;
          cfg_max[c] <= gen_below(3) == 0 ? pick + gen_below(40) : NumCells;
        end
        case (gen_below(
            4
        ))
          0: cfg_max_frame <= MaxFrameDefault;
          1: cfg_max_frame <= 2048;
          2: cfg_max_frame <= 64 + gen_below(600);
          default: cfg_max_frame <= 1000;
        endcase
        cfg_cqf_enable <= gen_below(2);
        cfg_cqf_odd <= gen_below(Classes);
        cfg_cqf_even <= gen_below(Classes);
        gap_percent = gen_below(3) == 0 ? 0 : gen_below(40);
        return_permille = gen_below(4) == 0 ? 0 : gen_below(60);
      end
      if (gen_below(50) == 0) begin
        @(posedge clk);
        tclass = gen_below(Classes);
        pick   = gen_below(30);
        cfg_reserved[tclass] <= pick;
        cfg_max[tclass] <= pick + gen_below(NumCells - pick + 1);
      end
      gate_toggle = gen_below(4) == 0;
      if (gate_toggle) begin
        gate_now <= gen_below(256);
      end

      tclass = gen_below(Classes);
      pick   = gen_below(100);
      if (pick < 25) begin
        bytes = 1 + gen_below(80);
      end else if (pick < 65) begin
        bytes = 60 + gen_below(540);
      end else begin
        bytes = 600 + gen_below(1500);
      end
      pick = gen_below(100);
      if (pick < 5) begin
        send_frame(tclass, bytes, -1, -1, gen_below((bytes + 3) / 4), gen_below(16));
      end else if (pick < 10) begin
        send_frame(tclass, bytes, -1, -1, -1, 4'b0000, 1 + gen_below((bytes + 3) / 4));
      end else begin
        send_frame(tclass, bytes, -1);
        if (pick < 13) begin
          send_orphans(1 + gen_below(3));
        end
      end
      if (gen_below(300) == 0) begin
        return_frames(-1);
      end
    end
    // A closing frame ends a frame that was left without its tlast
    send_frame(0, 60, -1);
    settle();
    return_frames(-1);
  endtask

  // A reset in the middle of traffic, after which the rest of the cut frame is counted as orphans
  task automatic scenario_reset_mid();
    int orphans_before;
    default_config();
    gap_percent = 0;
    send_frame(3, 1500, -1);
    while (fab_wr - fab_rd > 200) begin
      @(posedge clk);
    end
    orphans_before = cov_orphan;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    send_frame(4, 200, Outcome_Commit);
    settle();
    if (cov_orphan - orphans_before < 150) begin
      fail($sformatf(
           "only %0d orphan words after a reset inside a frame", cov_orphan - orphans_before));
    end
  endtask

  // Asserted after time zero so that the asynchronous reset sees an edge
  initial begin
    #100 rst_n = 1'b0;
  end

  initial begin
    int seed;
    int frames;
    if ($value$plusargs("seed=%d", seed)) begin
      gen_state   = gen_state ^ (seed * 32'h9e37_79b9);
      model_state = model_state ^ (seed * 32'h85eb_ca6b);
      if (gen_state == 0) gen_state = 1;
      if (model_state == 0) model_state = 1;
    end
    trace_on = $value$plusargs("trace=%d", trace_from);
    if (!$value$plusargs("frames=%d", frames)) begin
      frames = 1500;
    end
    for (int i = 0; i < FrameSlots; i++) begin
      hand_outcome[i] = -1;
      hand_class[i]   = -1;
    end
    for (int i = 0; i < NumFabricDropReasons; i++) begin
      cov_reason[i] = 0;
    end
    for (int c = 0; c < Classes; c++) begin
      cfg_reserved[c] = 0;
      cfg_max[c] = NumCells;
      cells_held[c] = '0;
    end
    model_reset();

    #200;
    scenario_reset();
    $display("reset done at cycle %0d", cycle);
    scenario_checks();
    $display("frame checks done at cycle %0d", cycle);
    scenario_admission();
    $display("admission done at cycle %0d", cycle);
    scenario_cqf();
    $display("CQF done at cycle %0d", cycle);
    if (hand_checked != hand_expected) begin
      fail($sformatf("%0d hand-calculated outcomes checked of %0d", hand_checked, hand_expected));
    end
    scenario_random(frames);
    $display("random traffic done at cycle %0d", cycle);
    scenario_reset_mid();
    scenario_random(frames / 4);
    default_config();

    // Drained: nothing open, nothing in flight
    settle();
    repeat (10) @(posedge clk);
    if (open_count != 0 || rsp_rd != rsp_wr || xc_rd != xc_wr || xd_rd != xd_wr) begin
      fail("frames, responses or events left over at the end");
    end
    if (bm_free != NumCells) begin
      fail($sformatf("%0d cells free at the end", bm_free));
    end

    $display("commits %0d, aborts %0d, orphans %0d, rows waiting at a start %0d, dead responses %0d",
             cov_commit, cov_abort, cov_orphan, cov_row_wait, cov_dead_rsp);
    $display("drops: short %0d, long %0d, keep %0d, nocell %0d, aborted %0d, two in a cycle %0d",
             cov_reason[DropShort], cov_reason[DropLong], cov_reason[DropKeep],
             cov_reason[DropNoCell], cov_reason[DropAborted], cov_double);
    $display("grants from the shared pool %0d", cov_grant_shared);
    for (int i = 0; i < NumFabricDropReasons; i++) begin
      if (cov_reason[i] == 0) begin
        fail($sformatf("drop reason %0d never seen", i));
      end
    end
    if (cov_double == 0 || cov_dead_rsp == 0 || cov_abort == 0 || cov_grant_shared == 0) begin
      fail("a case of the coverage list was never reached");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d errors", errors);
    end
    $finish;
  end

endmodule
