module tb;

  import tul_pkg::*;
  import tul_buf_pkg::*;

  // SETTINGS
  localparam int Classes = NumClasses;
  localparam int FrameSlots = 4096;
  localparam int RandomFramesShort = 600;
  localparam int RandomFramesLong = 4000;
  localparam int LineRateFrames = 40;
  localparam int WatchdogCycles = 2_000_000;
  localparam int StallCycles = 20_000;
  localparam int AllocLatencyMax = 4;
  localparam int LineRateCycles = 21;
  localparam int DropFreeMax = 10;  // pulse to the chain return, counted in cells_free by pulse + 11
  localparam int DropWaitMax = 9;  // cycles a drop stays pending after its first
  localparam int DropJudgeMax = 11;  // pulse to the frame behind on head_o, sample + 12
  localparam int RefillWaitMax = 10;  // cycles the frame after a started head may stay unknown
  localparam int RefillDropWaitMax = 12;  // the same after a dropped head
  localparam int ShowToStartMin = 12;  // first sample of a head to its start at the top level
  localparam int ReserveToStartMin = 3;  // reservation to start in this testbench

  // DUT CONNECTIONS
  logic clk;
  logic rst_n;
  alloc_req_t alloc_req;
  alloc_rsp_t alloc_rsp;
  row_wr_t row_wr;
  logic row_wr_ready;
  commit_t commit;
  logic abort;
  cell_count_t cells_free;
  cell_count_t cells_held[Classes];
  head_info_t head[Classes];
  head_info_t shaper_head[Classes];
  chan_reserve_t chan_reserve[2];
  logic [1:0] chan_cancel;
  logic [1:0] chan_start;
  logic [1:0] chan_done;
  logic [1:0] chan_discard;
  logic [Classes-1:0] head_drop;
  chan_word_t chan_word[2];
  logic [1:0] chan_word_valid;
  logic [1:0] chan_word_ready;

  tul_buffer_mgr #(
      .Classes(Classes)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_req_i      (alloc_req),
      .alloc_rsp_o      (alloc_rsp),
      .row_wr_i         (row_wr),
      .row_wr_ready_o   (row_wr_ready),
      .commit_i         (commit),
      .abort_i          (abort),
      .cells_free_o     (cells_free),
      .cells_held_o     (cells_held),
      .head_o           (head),
      .shaper_head_o    (shaper_head),
      .chan_reserve_i   (chan_reserve),
      .chan_cancel_i    (chan_cancel),
      .chan_start_i     (chan_start),
      .chan_done_i      (chan_done),
      .chan_discard_i   (chan_discard),
      .head_drop_i      (head_drop),
      .chan_word_o      (chan_word),
      .chan_word_valid_o(chan_word_valid),
      .chan_word_ready_i(chan_word_ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // CLASS ORDER WATCH
  // The proof's watch of two consecutive frames of a class, armed at random commits
  logic order_arm;
  logic [Classes-1:0] order_pop;
  cell_t order_head_cell[Classes];

  for (genvar c = 0; c < Classes; c++) begin : g_order
    assign order_pop[c] = dut.queue_pop[c];
    assign order_head_cell[c] = dut.head_cell[c];
  end

  always @(negedge clk) order_arm <= ($urandom_range(0, 3) == 0);

  fv_order_watch #(
      .Classes(Classes)
  ) u_order_watch (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .arm_i       (order_arm),
      .push_i      (dut.queue_push.valid),
      .push_class_i(dut.queue_push.tclass),
      .push_cell_i (dut.queue_push.cell_id),
      .pop_i       (order_pop),
      .head_cell_i (order_head_cell)
  );

  // PHASES
  localparam int PhaseFill = 0;
  localparam int PhaseOverflow = 1;
  localparam int PhaseRunts = 2;
  localparam int PhaseEmpty = 3;
  localparam int PhaseLine = 4;
  localparam int PhaseCrossing = 5;
  localparam int PhaseCrossingEnd = 6;
  localparam int PhaseRandom = 7;
  localparam int PhaseDrain = 8;
  localparam int PhaseRefill = 9;
  localparam int PhaseFinal = 10;
  localparam int PhaseLead = 11;
  localparam int PhaseStorm = 12;
  localparam int OverflowFrames = 64;
  localparam int RuntFrames = 3000;
  localparam int CrossingPairs = 12;
  localparam int CrossingFrames = 2 * CrossingPairs + 1;  // ends with a frame that is sent
  localparam int CrossingLength = 91;
  localparam int CrossingSentClass = 4;
  localparam int CrossingDroppedClass = 7;
  localparam int CommitDelayMax = 2;
  localparam int LeadFrames = 400;
  localparam int LeadLength = 68;  // 17 words, the last row holds one
  localparam int LeadPeriod = 23;  // wire cycles of a 68-byte frame at 10 Gb/s
  localparam int OpenMax = 2;

  // RUN STATE
  int seed;
  int seed_state;
  int random_frames;
  string test_name;
  int cycle;
  int errors;
  int phase;
  int frames_done;
  int last_progress;

  // FRAME TABLE
  int frame_length[FrameSlots];
  int frame_class[FrameSlots];
  int frame_requested[FrameSlots];
  int frame_delivered[FrameSlots];
  int frame_cell[FrameSlots][16];
  int frame_rows[FrameSlots];
  int frame_rows_written[FrameSlots];
  bit frame_dropped[FrameSlots];
  bit frame_aborted[FrameSlots];
  int frame_request_cycle[FrameSlots];
  int frame_commit_delay[FrameSlots];
  int next_seq;
  int open_frames;  // requested a cell and not yet committed or aborted

  // CELL OWNERSHIP AND COUNTS
  int owner[NumCells];
  int model_free;
  int model_held[Classes];

  // CLASS QUEUES
  int queue_seq[Classes][FrameSlots];
  int queue_rd[Classes];
  int queue_wr[Classes];
  int head_since[Classes];

  // ALLOCATION REQUESTS IN FLIGHT
  int request_seq[1024];
  int request_index[1024];
  int request_cycle[1024];
  int request_rd;
  int request_wr;

  // ROWS WAITING FOR THE RAM
  int row_seq[FrameSlots];
  int row_index[FrameSlots];
  int row_rd;
  int row_wr_ptr;
  bit row_busy;

  // FRAMES WAITING FOR THEIR COMMIT OR ABORT
  int commit_seq[FrameSlots];
  int commit_rd;
  int commit_wr;
  int abort_seq[FrameSlots];
  int abort_rd;
  int abort_wr;

  // FABRIC
  bit fabric_active;
  int fabric_seq;
  int fabric_word;
  int fabric_words;
  int fabric_drop_at;
  int fabric_cut_at;  // word at which the next frame starts
  int fabric_idle;
  int fabric_frames;

  // TRANSMIT SIDE
  int channel_count[2];
  int channel_seq[2][2];
  int channel_reserved_at[2][2];
  bit channel_started[2][2];
  int channel_popped[2][2];
  int channel_first_pop[2][2];
  int channel_last_pop[2][2];
  int channel_first_valid[2][2];
  int channel_prev_last[2];
  int channel_planned[2][2];  // cycle of the first pop on the shared wire, -1 while not planned
  int channel_mode[2];  // 0 full rate, 1 random, 2 held
  int channel_hold[2];
  bit class_reserved[Classes];
  int class_free_at[Classes];
  int class_start_at[Classes];  // first cycle a reservation may be made after a drop
  int worst_latency;
  int worst_latency_idle;
  int worst_wait[2];
  int wait_now[2];
  int wait_enqueue;
  int worst_wait_enqueue;
  int line_first_pop;
  int line_worst_gap;
  int line_frames;
  int crossing_sent;
  int settle;
  bit channel_discarding[2];
  int lead_wire_free;
  bit lead_taken;
  int lead_frames;
  int lead_express;
  int lead_behind;  // express reservations with a preemptable frame reserved and waiting
  int lead_margin;  // fewest cycles from a first word to its planned pop

  // DROP STORMS
  // Classes that drop every head as fast as they can while other classes send
  localparam int StormSetups = 7;
  localparam int StormFullClass = 7;  // sends and drops in the eight-class setup
  localparam int StormFullDepth = 40;  // frames queued per class before the eight-class storm
  localparam int StormFullLate = 64;  // frames that arrive during the eight-class storm
  localparam int StormLongBytes = 700;  // dropped in the four-class setup, sent frames are shorter
  localparam int StormMixDepth = 24;  // frames queued per class before the mixed storm
  localparam int StormMixLate = 400;  // runts and cut frames that arrive during the mixed storm
  localparam int StormMixPeriod = 8;  // pattern of the late frames of the mixed storm
  bit storm_test;
  bit storm_mixed;  // adds the mixed setup after the others
  int storm_setup;
  int storm_frames;
  int storm_length[FrameSlots];
  int storm_class[FrameSlots];
  bit storm_dropper[Classes];
  bit storm_released;
  int storm_release_at;  // frames committed before the drops start
  bit storm_send[FrameSlots];
  bit storm_abort[FrameSlots];  // cut after its first word, so its one cell comes back by abort
  bit frame_storm_send[FrameSlots];
  int storm_sent;
  int storm_dropped;
  int storm_sent_expected;
  int storm_dropped_expected;
  int refill_wait[Classes];
  int worst_refill_wait;
  int worst_drop_wait;
  int worst_judge_wait;
  int worst_return_count;
  int worst_pending;  // cycles a drop has stayed pending after its first
  int pending_cycles[Classes];
  int seen_storm_mix;  // cycles of the mixed storm with a drop return, an abort and a channel return
  int seen_abort_run;  // aborts in consecutive cycles
  int seen_spare_reuse;  // cell handed out in the cycle after its one-cell abort
  int seen_return_wait;  // queued chain kept back by a chain write
  bit abort_last;
  bit spare_pushed_last;

  // HEAD DROPS
  bit drop_waiting[Classes];
  bit dropped_last;  // a head drop went out in the last cycle
  int drop_seq[Classes];
  int drop_cycle[Classes];
  int judge_due[Classes];  // cycle by which the frame behind a drop must show, -1 if none

  // SCENARIO COUNTS
  int seen_cancel;
  int seen_abort;
  int seen_abort_multi;
  int seen_abort_with_alloc;
  int seen_abort_before_commit;
  int seen_commit_with_abort;
  int seen_no_cell;
  int seen_alloc_wait;
  int seen_discard;
  int seen_recycle;
  int seen_append;
  int seen_list_pop;
  int seen_head_drop;
  int seen_head_drop_multi;
  int seen_chan_discard;
  int seen_chan_discard_behind;  // with a reserved frame behind it

  // WORD CONTENT
  function automatic logic [31:0] word_data(int seq, int index);
    logic [31:0] a;
    a = 32'(seq) * 32'h9E37_79B1;
    return a ^ (32'(index) * 32'h85EB_CA77) ^ {16'(index), 16'(seq)};
  endfunction

  function automatic logic [3:0] last_keep(int length);
    case (length % 4)
      1: return 4'b0001;
      2: return 4'b0011;
      3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // MODEL CHECKS OF THE REGISTERED OUTPUTS
  task automatic check_counts();
    int total;
    total = int'(cells_free);
    if (int'(cells_free) != model_free) begin
      fail($sformatf("cells_free %0d, model %0d", cells_free, model_free));
    end
    for (int c = 0; c < Classes; c++) begin
      total += int'(cells_held[c]);
      if (int'(cells_held[c]) != model_held[c]) begin
        fail($sformatf("cells_held[%0d] %0d, model %0d", c, cells_held[c], model_held[c]));
      end
    end
    if (total != NumCells) fail($sformatf("cells not conserved, total %0d", total));
  endtask

  task automatic check_empty(input string where);
    if (int'(cells_free) != NumCells) begin
      fail($sformatf("%s: cells_free %0d with no frame left", where, cells_free));
    end
    for (int c = 0; c < Classes; c++) begin
      if (cells_held[c] != '0) begin
        fail($sformatf("%s: cells_held[%0d] %0d with no frame left", where, c, cells_held[c]));
      end
    end
  endtask

  // The shaper's head is valid exactly while the model holds a frame of the class, a dropped head
  // not counted.
  task automatic check_heads();
    for (int c = 0; c < Classes; c++) begin
      head_info_t h;
      head_info_t shaper_view;
      h = head[c];
      shaper_view = shaper_head[c];
      if (shaper_view.valid != (queue_rd[c] != queue_wr[c])) begin
        fail($sformatf("shaper_head_o[%0d] valid %b with %0d frames queued", c, shaper_view.valid,
                       queue_wr[c] - queue_rd[c]));
      end
      if (queue_rd[c] == queue_wr[c]) begin
        if (h.valid) fail($sformatf("head_o[%0d] valid on an empty queue", c));
      end else begin
        int seq;
        seq = queue_seq[c][queue_rd[c]%FrameSlots];
        if (h.valid && int'(h.length) != frame_length[seq]) begin
          fail($sformatf("head_o[%0d] length %0d, model %0d", c, h.length, frame_length[seq]));
        end
        if (!h.valid && cycle - head_since[c] > 6) begin
          fail($sformatf(
               "head_o[%0d] not valid %0d cycles after the frame reached the head",
               c,
               cycle - head_since[c]
               ));
        end
      end
    end
  endtask

  task automatic check_alloc_rsp();
    if (!alloc_rsp.valid && request_rd != request_wr &&
        cycle - request_cycle[request_rd%1024] == AllocLatencyMax + 1) begin
      fail($sformatf("no alloc_rsp %0d cycles after the request", AllocLatencyMax + 1));
    end
    if (!alloc_rsp.valid) return;
    if (request_rd == request_wr) begin
      fail("alloc_rsp without a request");
      return;
    end
    begin
      int seq;
      int index;
      seq   = request_seq[request_rd%1024];
      index = request_index[request_rd%1024];
      if (cycle - request_cycle[request_rd%1024] > AllocLatencyMax) begin
        fail($sformatf(
             "alloc_rsp %0d cycles after its request", cycle - request_cycle[request_rd%1024]));
      end
      request_rd++;
      if (!frame_aborted[seq]) begin
        int buffer_cell;
        buffer_cell = int'(alloc_rsp.cell_id);
        if (owner[buffer_cell] != -1) begin
          fail($sformatf(
               "cell %0d handed out while held by frame %0d", buffer_cell, owner[buffer_cell]));
        end
        owner[buffer_cell] = seq;
        frame_cell[seq][index] = buffer_cell;
        frame_delivered[seq]++;
      end
    end
  endtask

  task automatic release_cells(int seq, int count);
    for (int k = 0; k < count; k++) begin
      if (owner[frame_cell[seq][k]] != seq) begin
        fail($sformatf("frame %0d returns cell %0d it does not own", seq, frame_cell[seq][k]));
      end
      owner[frame_cell[seq][k]] = -1;
    end
  endtask

  // ENQUEUE SIDE
  task automatic new_frame();
    int seq;
    int length;
    int kind;
    int pair;
    seq = next_seq % FrameSlots;
    next_seq++;
    kind = $urandom_range(0, 99);
    pair = fabric_frames / 2;
    fabric_cut_at = -1;
    frame_commit_delay[seq] = 0;
    if (phase == PhaseCrossing) begin
      // Pairs of a sent frame and a dropped one, with the commit of the first moved against the
      // abort of the second
      if (fabric_frames % 2 == 0) begin
        length = CrossingLength;
        frame_commit_delay[seq] = pair % (CommitDelayMax + 1);
      end else if ((pair / (CommitDelayMax + 1)) % 2 == 0) begin
        length = $urandom_range(5, 8);
      end else begin
        length = CrossingLength;
        fabric_cut_at = 1;
      end
    end else if (phase == PhaseFill || phase == PhaseRefill) begin
      length = 2044;
    end else if (phase == PhaseRunts) begin
      length = $urandom_range(1, 4);
    end else if (phase == PhaseLine) begin
      length = 60;
    end else if (phase == PhaseLead) begin
      length = LeadLength;
    end else if (phase == PhaseStorm) begin
      length = storm_length[fabric_frames];
    end else if (kind < 8) begin
      length = $urandom_range(1, 59);
    end else if (kind < 30) begin
      length = $urandom_range(60, 128);
    end else begin
      length = $urandom_range(60, 2044);
    end
    frame_length[seq] = length;
    if (phase == PhaseCrossing) begin
      frame_class[seq] = (fabric_frames % 2 == 0) ? CrossingSentClass : CrossingDroppedClass;
    end else if (phase == PhaseLine) begin
      frame_class[seq] = Classes - 1;
    end else if (phase == PhaseStorm) begin
      frame_class[seq] = storm_class[fabric_frames];
      frame_storm_send[seq] = storm_send[fabric_frames];
      if (storm_abort[fabric_frames]) fabric_cut_at = 1;
    end else begin
      frame_class[seq] = $urandom_range(0, Classes - 1);
    end
    frame_requested[seq] = 0;
    frame_delivered[seq] = 0;
    frame_rows[seq] = ceil_div(length, RowBytes);
    frame_rows_written[seq] = 0;
    frame_dropped[seq] = 1'b0;
    frame_aborted[seq] = 1'b0;
    frame_request_cycle[seq] = -1;
    fabric_seq = seq;
    fabric_word = 0;
    fabric_words = ceil_div(length, 4);
    fabric_drop_at = (phase == PhaseRandom && kind >= 8 && $urandom_range(0, 99) < 6) ?
        $urandom_range(0, fabric_words - 1) : -1;
    if (fabric_drop_at > 0 && $urandom_range(0, 1) == 0) begin
      fabric_cut_at  = fabric_drop_at;
      fabric_drop_at = -1;
    end
    if (phase == PhaseRandom && $urandom_range(0, 3) == 0) begin
      frame_commit_delay[seq] = $urandom_range(1, CommitDelayMax + 1);
    end
    fabric_active = 1'b1;
    fabric_frames++;
  endtask

  task automatic drop_frame(int seq);
    frame_dropped[seq] = 1'b1;
    fabric_active = 1'b0;
    if (frame_requested[seq] != 0) begin
      abort_seq[abort_wr%FrameSlots] = seq;
      abort_wr++;
    end
  endtask

  // The enqueue keeps at most two frames between their first cell and their commit or abort, and
  // a frame whose abort is queued closes no later than the next frame's first request.
  function automatic bit may_open();
    return open_frames - (abort_wr - abort_rd) < OpenMax;
  endfunction

  task automatic drive_fabric();
    int frames_target;
    alloc_req = '0;
    case (phase)
      PhaseFill, PhaseRefill: frames_target = NumCells / 16;
      PhaseOverflow: frames_target = OverflowFrames;
      PhaseRunts: frames_target = RuntFrames;
      PhaseLine: frames_target = LineRateFrames;
      PhaseLead: frames_target = LeadFrames;
      PhaseCrossing: frames_target = CrossingFrames;
      PhaseRandom: frames_target = random_frames;
      PhaseStorm: frames_target = storm_released ? storm_frames : storm_release_at;
      default: frames_target = 0;
    endcase
    if (fabric_active && fabric_word == fabric_cut_at) begin
      drop_frame(fabric_seq);
    end
    if (!fabric_active) begin
      if (fabric_idle > 0) begin
        fabric_idle--;
        return;
      end
      if (fabric_frames >= frames_target || !may_open()) return;
      new_frame();
    end
    begin
      int seq;
      seq = fabric_seq;
      if (fabric_word == fabric_drop_at) begin
        drop_frame(seq);
        fabric_idle = $urandom_range(0, 2);
        return;
      end
      if (fabric_word % 32 == 0) begin
        if (cells_free == '0) begin
          seen_no_cell++;
          drop_frame(seq);
          // Runts on a full buffer retry at once, so the first request after a chain return
          // waits while the cells reach the prefetch and its frame is aborted meanwhile.
          fabric_idle = (phase == PhaseRunts) ? 0 : $urandom_range(0, 2);
          return;
        end
        alloc_req.valid = 1'b1;
        alloc_req.first = (fabric_word == 0);
        alloc_req.tclass = class_t'(frame_class[seq]);
        request_seq[request_wr%1024] = seq;
        request_index[request_wr%1024] = fabric_word / 32;
        request_cycle[request_wr%1024] = cycle;
        request_wr++;
        if (frame_requested[seq] == 0) open_frames++;
        frame_requested[seq]++;
        frame_request_cycle[seq] = cycle;
        model_free--;
        model_held[frame_class[seq]]++;
      end
      if (fabric_word % WordsPerRow == WordsPerRow - 1 || fabric_word == fabric_words - 1) begin
        row_seq[row_wr_ptr%FrameSlots]   = seq;
        row_index[row_wr_ptr%FrameSlots] = fabric_word / WordsPerRow;
        row_wr_ptr++;
      end
      fabric_word++;
      if (fabric_word == fabric_words) begin
        fabric_active = 1'b0;
        if (frame_length[seq] < MinFabricBytes) begin
          drop_frame(seq);
        end else begin
          commit_seq[commit_wr%FrameSlots] = seq;
          commit_wr++;
        end
        fabric_idle = (phase == PhaseRandom && $urandom_range(0, 3) == 0) ? $urandom_range(0, 40) :
            0;
        if (phase == PhaseLead) fabric_idle = LeadPeriod - fabric_words;
      end
    end
  endtask

  task automatic account_rows();
    if (row_busy && row_wr_ready) begin
      frame_rows_written[row_seq[row_rd%FrameSlots]]++;
      row_rd++;
      row_busy = 1'b0;
    end
  endtask

  task automatic drive_rows();
    if (row_busy) return;
    row_wr = '0;
    while (row_rd != row_wr_ptr && frame_dropped[row_seq[row_rd%FrameSlots]]) row_rd++;
    if (row_rd == row_wr_ptr) return;
    begin
      int   seq;
      int   index;
      int   cell_index;
      row_t data;
      seq = row_seq[row_rd%FrameSlots];
      index = row_index[row_rd%FrameSlots];
      cell_index = index / RowsPerCell;
      if (frame_delivered[seq] <= cell_index) return;
      row_wr.valid = 1'b1;
      row_wr.cell_id = cell_t'(frame_cell[seq][cell_index]);
      row_wr.row = 2'(index % RowsPerCell);
      for (int w = 0; w < WordsPerRow; w++) begin
        if (index * WordsPerRow + w < ceil_div(frame_length[seq], 4)) begin
          data[w*32+:32] = word_data(seq, index * WordsPerRow + w);
        end else begin
          data[w*32+:32] = $urandom;
        end
      end
      row_wr.data = data;
      row_busy = 1'b1;
    end
  endtask

  // The enqueue commits a frame in the cycle after its last row write, here delayed further by
  // the frame's own commit delay.
  task automatic drive_commit();
    commit = '0;
    if (commit_rd == commit_wr) return;
    begin
      int seq;
      int c;
      seq = commit_seq[commit_rd%FrameSlots];
      c   = frame_class[seq];
      if (frame_rows_written[seq] != frame_rows[seq]) return;
      if (frame_commit_delay[seq] > 0) begin
        frame_commit_delay[seq]--;
        return;
      end
      commit.valid  = 1'b1;
      commit.length = len_t'(frame_length[seq]);
      if (queue_rd[c] == queue_wr[c]) head_since[c] = cycle + 1;
      queue_seq[c][queue_wr[c]%FrameSlots] = seq;
      queue_wr[c]++;
      commit_rd++;
      open_frames--;
    end
  endtask

  // An abort never shares the cycle of its own frame's cell request, as in the enqueue, where
  // such a frame is a runt whose cell is not requested.
  task automatic drive_abort();
    abort = 1'b0;
    if (abort_rd == abort_wr) return;
    begin
      int seq;
      int c;
      seq = abort_seq[abort_rd%FrameSlots];
      c   = frame_class[seq];
      if (frame_request_cycle[seq] == cycle) return;
      abort = 1'b1;
      seen_abort++;
      if (frame_requested[seq] > 1) seen_abort_multi++;
      if (alloc_req.valid) seen_abort_with_alloc++;
      if (commit.valid) seen_commit_with_abort++;
      if (commit_rd != commit_wr) seen_abort_before_commit++;
      frame_aborted[seq] = 1'b1;
      model_free += frame_requested[seq];
      model_held[c] -= frame_requested[seq];
      release_cells(seq, frame_delivered[seq]);
      frames_done++;
      abort_rd++;
      open_frames--;
    end
  endtask

  // TRANSMIT SIDE
  function automatic int pending_slot(int ch);
    for (int k = 0; k < channel_count[ch]; k++) begin
      if (!channel_started[ch][k]) return k;
    end
    return -1;
  endfunction

  task automatic remove_frame(int ch, int k);
    for (int j = k; j < 1; j++) begin
      channel_seq[ch][j] = channel_seq[ch][j+1];
      channel_reserved_at[ch][j] = channel_reserved_at[ch][j+1];
      channel_started[ch][j] = channel_started[ch][j+1];
      channel_popped[ch][j] = channel_popped[ch][j+1];
      channel_first_pop[ch][j] = channel_first_pop[ch][j+1];
      channel_last_pop[ch][j] = channel_last_pop[ch][j+1];
      channel_first_valid[ch][j] = channel_first_valid[ch][j+1];
      channel_planned[ch][j] = channel_planned[ch][j+1];
    end
    channel_count[ch]--;
  endtask

  task automatic drive_channel(int ch);
    int k;
    chan_reserve[ch] = '0;
    chan_cancel[ch] = 1'b0;
    chan_start[ch] = 1'b0;
    chan_done[ch] = 1'b0;
    chan_discard[ch] = 1'b0;
    chan_word_ready[ch] = 1'b0;
    if (phase == PhaseFill || phase == PhaseOverflow || phase == PhaseRefill) return;

    // Done for a started frame whose last word went out two cycles ago
    if (channel_count[ch] > 0 && channel_started[ch][0] && channel_last_pop[ch][0] >= 0 &&
        cycle == channel_last_pop[ch][0] + 2) begin
      int seq;
      int c;
      seq = channel_seq[ch][0];
      c = frame_class[seq];
      chan_done[ch] = 1'b1;
      if (phase == PhaseCrossing || phase == PhaseCrossingEnd) crossing_sent++;
      if (phase == PhaseStorm) storm_sent++;
      model_free += ceil_div(frame_length[seq], CellBytes);
      model_held[c] -= ceil_div(frame_length[seq], CellBytes);
      release_cells(seq, ceil_div(frame_length[seq], CellBytes));
      frames_done++;
      remove_frame(ch, 0);
    end

    // Discard a started frame part way, as the transmit path does with a remainder that has no
    // window left. Its rows are still in the FIFO, so the consumer stays idle in this cycle.
    channel_discarding[ch] = 1'b0;
    if (phase == PhaseRandom && channel_count[ch] > 0 && channel_started[ch][0] &&
        channel_last_pop[ch][0] < 0 && $urandom_range(0, 299) == 0) begin
      int seq;
      int c;
      int cells;
      chain_t returned;
      seq = channel_seq[ch][0];
      c = frame_class[seq];
      cells = ceil_div(frame_length[seq], CellBytes);
      returned = dut.chan_return[ch];
      chan_discard[ch] = 1'b1;
      channel_discarding[ch] = 1'b1;
      seen_chan_discard++;
      if (channel_count[ch] > 1) seen_chan_discard_behind++;
      check_chain($sformatf("channel %0d discard", ch), returned, seq);
      model_free += cells;
      model_held[c] -= cells;
      release_cells(seq, cells);
      frames_done++;
      remove_frame(ch, 0);
      channel_prev_last[ch] = cycle;
    end

    // Start or cancel the reserved frame
    k = pending_slot(ch);
    if (k >= 0) begin
      int seq;
      int c;
      bit popped_first;
      seq = channel_seq[ch][k];
      c = frame_class[seq];
      popped_first = channel_first_pop[ch][k] >= 0;
      if ((popped_first && cycle == channel_first_pop[ch][k] + 2 && phase == PhaseRandom &&
           $urandom_range(
              0, 9
          ) == 0) || (!popped_first && phase == PhaseRandom && $urandom_range(
              0, 199
          ) == 0)) begin
        chan_cancel[ch] = 1'b1;
        seen_cancel++;
        class_reserved[c] = 1'b0;
        class_free_at[c]  = cycle + 3;
        remove_frame(ch, k);
      end else if (popped_first && cycle == channel_first_pop[ch][k] + 2) begin
        chan_start[ch] = 1'b1;
        channel_started[ch][k] = 1'b1;
        class_reserved[c] = 1'b0;
        class_free_at[c] = cycle + 3;
        queue_rd[c]++;
        head_since[c] = cycle + 1;
      end
    end

    // Wire slot in the lead phase. The express channel takes the slot whenever it has a frame, so
    // a preemptable frame reserved early waits behind it with its rows prefetched.
    if (phase == PhaseLead && !lead_taken && cycle + ChanLatencyMax >= lead_wire_free) begin
      k = pending_slot(ch);
      if (k >= 0 && channel_planned[ch][k] < 0) begin
        channel_planned[ch][k] = cycle + ChanLatencyMax;
        lead_wire_free = cycle + ChanLatencyMax + LeadPeriod;
        lead_taken = 1'b1;
        lead_frames++;
      end
    end

    // New reservation
    if (pending_slot(ch) < 0 && channel_count[ch] < 2 && $urandom_range(0, 3) != 0 &&
        (phase != PhaseLead || ch == int'(ChanPreemptable) ||
         (!lead_taken && cycle + ChanLatencyMax >= lead_wire_free))) begin
      int start;
      bit reserved_now;
      reserved_now = 1'b0;
      start = $urandom_range(0, Classes - 1);
      for (int j = 0; j < Classes; j++) begin
        int c;
        c = (start + j) % Classes;
        if ((c >= Classes / 2) == (ch == int'(ChanExpress)) && !class_reserved[c] &&
            cycle >= class_free_at[c] && cycle >= class_start_at[c] &&
            queue_rd[c] != queue_wr[c] && head_valid(
                c
            ) && !reserved_now && (phase != PhaseStorm || storm_may_send(c))) begin
          reserved_now = 1'b1;
          chan_reserve[ch] = {1'b1, class_t'(c)};
          class_reserved[c] = 1'b1;
          k = channel_count[ch];
          channel_seq[ch][k] = queue_seq[c][queue_rd[c]%FrameSlots];
          channel_reserved_at[ch][k] = cycle;
          channel_started[ch][k] = 1'b0;
          channel_popped[ch][k] = 0;
          channel_first_pop[ch][k] = -1;
          channel_last_pop[ch][k] = -1;
          channel_first_valid[ch][k] = -1;
          channel_planned[ch][k] = -1;
          if (phase == PhaseLead && !lead_taken && cycle + ChanLatencyMax >= lead_wire_free) begin
            channel_planned[ch][k] = cycle + ChanLatencyMax;
            lead_wire_free = cycle + ChanLatencyMax + LeadPeriod;
            lead_taken = 1'b1;
            lead_frames++;
            if (ch == int'(ChanExpress)) begin
              lead_express++;
              k = pending_slot(int'(ChanPreemptable));
              if (k >= 0 && channel_planned[ChanPreemptable][k] < 0) lead_behind++;
            end
          end
          channel_count[ch]++;
        end
      end
    end

    // Consumer
    k = -1;
    for (int j = 0; j < channel_count[ch] && !channel_discarding[ch]; j++) begin
      if (k < 0 && channel_last_pop[ch][j] < 0 && channel_reserved_at[ch][j] < cycle) k = j;
    end
    if (k >= 0) begin
      int seq;
      int words;
      int base;
      bit ready;
      seq = channel_seq[ch][k];
      words = ceil_div(frame_length[seq], 4);
      base  = (channel_prev_last[ch] > channel_reserved_at[ch][k]) ? channel_prev_last[ch] : channel_reserved_at[ch][k];
      if (channel_popped[ch][k] == 0) begin
        int latency;
        if (chan_word_valid[ch] && channel_first_valid[ch][k] < 0) begin
          channel_first_valid[ch][k] = cycle;
          latency = cycle - channel_reserved_at[ch][k];
          if (channel_prev_last[ch] < channel_reserved_at[ch][k] && latency > worst_latency_idle) begin
            worst_latency_idle = latency;
          end
          if (cycle - base > worst_latency) worst_latency = cycle - base;
        end
        if (!chan_word_valid[ch] && cycle >= base + ChanLatencyMax) begin
          fail($sformatf(
               "channel %0d: first word of frame %0d not valid %0d cycles after its reservation",
               ch,
               seq,
               cycle - channel_reserved_at[ch][k]
               ));
        end
        if (phase == PhaseLead && channel_planned[ch][k] >= 0 &&
            cycle >= channel_planned[ch][k]) begin
          if (!chan_word_valid[ch]) begin
            fail($sformatf("channel %0d: first word of frame %0d not valid at its planned start",
                           ch, seq));
          end
          if (channel_planned[ch][k] - channel_first_valid[ch][k] < lead_margin) begin
            lead_margin = channel_planned[ch][k] - channel_first_valid[ch][k];
          end
        end
        if (phase == PhaseLead) begin
          ready = channel_planned[ch][k] >= 0 && cycle >= channel_planned[ch][k];
        end else if (phase == PhaseLine) begin
          ready = (cycle >= channel_reserved_at[ch][k] + ChanLatencyMax) &&
              (line_first_pop < 0 || cycle >= line_first_pop + LineRateCycles);
        end else begin
          ready = (cycle >= channel_reserved_at[ch][k] + $urandom_range(1, ChanLatencyMax));
        end
      end else if (!channel_started[ch][k] && channel_popped[ch][k] >= 2) begin
        ready = 1'b0;
      end else if (channel_mode[ch] == 0) begin
        ready = 1'b1;
        if (!chan_word_valid[ch]) begin
          fail($sformatf(
               "channel %0d: underrun in frame %0d at word %0d", ch, seq, channel_popped[ch][k]));
        end
      end else if (channel_mode[ch] == 1) begin
        ready = ($urandom_range(0, 2) == 0);
      end else begin
        if (channel_hold[ch] > 0) begin
          channel_hold[ch]--;
          ready = 1'b0;
        end else begin
          ready = 1'b1;
          if ($urandom_range(0, 15) == 0) channel_hold[ch] = $urandom_range(1, 400);
        end
      end

      chan_word_ready[ch] = ready;
      if (ready && chan_word_valid[ch]) begin
        int index;
        bit last;
        chan_word_t word;
        index = channel_popped[ch][k];
        last  = (index == words - 1);
        word  = chan_word[ch];
        if (word.data !== word_data(
                seq, index
            ) || word.last !== last || word.keep !== (last ? last_keep(
                frame_length[seq]
            ) : 4'b1111)) begin
          fail($sformatf(
               "channel %0d: frame %0d word %0d is %h keep %b last %b",
               ch,
               seq,
               index,
               word.data,
               word.keep,
               word.last
               ));
        end
        if (index == 0) begin
          channel_first_pop[ch][k] = cycle;
          if (phase == PhaseLine) begin
            if (line_first_pop >= 0 && cycle - line_first_pop > line_worst_gap) begin
              line_worst_gap = cycle - line_first_pop;
            end
            line_first_pop = cycle;
            line_frames++;
          end
        end
        channel_popped[ch][k]++;
        if (last) begin
          channel_last_pop[ch][k] = cycle;
          channel_prev_last[ch]   = cycle;
        end
      end
    end
  endtask

  // The returned chain must be exactly the frame's cells, first to last. A channel discard is
  // checked in the cycle it is driven, before its valid has settled, so valid is left out there.
  task automatic check_chain(input string where, input chain_t returned, input int seq);
    int cells;
    cells = ceil_div(frame_length[seq], CellBytes);
    if (int'(returned.count) != cells ||
        int'(returned.first) != frame_cell[seq][0] || int'(returned.last) != frame_cell[seq][cells-1])
    begin
      fail($sformatf(
           "%s of frame %0d returns valid %b cells %0d..%0d count %0d, model %0d..%0d count %0d",
           where,
           seq,
           returned.valid,
           returned.first,
           returned.last,
           returned.count,
           frame_cell[seq][0],
           frame_cell[seq][cells-1],
           cells
           ));
    end
  endtask

  // HEAD DROPS
  // A head frame that is not reserved is dropped now and then. It must vanish from head_o at once,
  // the frame behind it must show within DropJudgeMax cycles of the pulse, and its chain must come
  // back whole within DropFreeMax cycles.
  task automatic drive_head_drop();
    bit paced;
    head_drop = '0;
    paced = dropped_last;
    dropped_last = 1'b0;
    for (int c = 0; c < Classes; c++) begin
      if (drop_waiting[c] && cycle - drop_cycle[c] > DropFreeMax) begin
        fail($sformatf("head drop of class %0d not returned after %0d cycles", c, DropFreeMax));
        drop_waiting[c] = 1'b0;
      end
    end

    // Selection makes no drop in the cycle after one
    if (paced) return;

    // Storm droppers go highest class first, as selection does, in every cycle one can
    if (phase == PhaseStorm) begin
      if (!storm_released) return;
      for (int c = Classes - 1; c >= 0; c--) begin
        if (storm_dropper[c] && may_drop(c) && head_drop == '0 && !storm_may_send(c)) begin
          drop_head(c);
        end
      end
    end else if (phase == PhaseRandom && $urandom_range(0, 149) == 0) begin
      for (int j = 0; j < Classes; j++) begin
        int c;
        c = (j + cycle) % Classes;
        if (may_drop(c) && head_drop == '0) drop_head(c);
      end
    end
    dropped_last = (head_drop != '0);
  endtask

  function automatic bit may_drop(int c);
    return !drop_waiting[c] && !class_reserved[c] && cycle >= class_free_at[c] &&
        queue_rd[c] != queue_wr[c] && head_valid(c);
  endfunction

  task automatic drop_head(int c);
    int seq;
    seq = queue_seq[c][queue_rd[c]%FrameSlots];
    head_drop[c] = 1'b1;
    drop_waiting[c] = 1'b1;
    drop_seq[c] = seq;
    drop_cycle[c] = cycle;
    queue_rd[c]++;
    judge_due[c] = (queue_rd[c] != queue_wr[c]) ? cycle + DropJudgeMax : -1;
    if (judge_due[c] >= 0) class_start_at[c] = judge_due[c] + ShowToStartMin - ReserveToStartMin;
    head_since[c] = cycle + DropFreeMax;
    class_free_at[c] = cycle + DropFreeMax;
  endtask

  // REFILL BOUND
  // After a pop the frame behind the head must be known again within RefillWaitMax cycles,
  // whatever the other classes pop, or a start can find it missing. After a drop the new head is
  // started no sooner than ShowToStartMin cycles after it shows, which leaves the refill longer.
  task automatic check_refills();
    for (int c = 0; c < Classes; c++) begin
      int limit;
      limit = dut.drop_popped_q[c] ? RefillDropWaitMax : RefillWaitMax;
      if (dut.pop_ready[c]) begin
        refill_wait[c] = 0;
      end else begin
        refill_wait[c]++;
        if (refill_wait[c] > worst_refill_wait) worst_refill_wait = refill_wait[c];
        if (refill_wait[c] == limit + 1) begin
          fail($sformatf("frame after the head of class %0d unknown for %0d cycles", c,
                         refill_wait[c]));
        end
      end
    end
  endtask

  // DROP WAIT
  // A drop stays pending from the cycle after its pulse until its frame leaves the queue.
  task automatic check_drop_wait();
    for (int c = 0; c < Classes; c++) begin
      if (dut.drop_pending_q[c]) begin
        pending_cycles[c]++;
        if (pending_cycles[c] - 1 > worst_pending) worst_pending = pending_cycles[c] - 1;
        if (pending_cycles[c] - 1 == DropWaitMax + 1) begin
          fail($sformatf("drop of class %0d pending %0d cycles after its first", c,
                         DropWaitMax + 1));
        end
      end else begin
        pending_cycles[c] = 0;
      end
    end
  endtask

  // DROP STORM SETUPS
  // 0: classes 3 and 4 drop 30 frames each while class 7 sends three frames
  // 1: the same with class 1 sending, below the droppers
  // 2: classes 1 to 4 drop their 700-byte frames, and classes 3 and 4 send the short frame
  //    queued behind their four long ones
  // 3: classes 0 to 6 drop while class 7 sends
  // 4: classes 1 to 7 drop while class 0 sends
  // 5: all eight classes drop one-cell heads in every cycle they can, class 7 sends every fourth
  //    frame, and frames keep arriving and committing behind the drops
  // 6: all eight classes drop heads of up to three cells while classes 0 and 7 send 60-byte frames
  //    on both channels. Frames cut after their first word bring an abort in every cycle of a run,
  //    and two-word runts one in every second cycle.
  function automatic bit storm_may_send(int c);
    if (!storm_released) return 1'b0;
    if (storm_setup == 2) begin
      return frame_length[queue_seq[c][queue_rd[c]%FrameSlots]] < StormLongBytes;
    end
    if (storm_setup >= 5) return frame_storm_send[queue_seq[c][queue_rd[c]%FrameSlots]];
    return !storm_dropper[c];
  endfunction

  task automatic add_storm_frame(int c, int length);
    storm_class[storm_frames]  = c;
    storm_length[storm_frames] = length;
    storm_send[storm_frames]   = 1'b0;
    storm_abort[storm_frames]  = 1'b0;
    storm_frames++;
  endtask

  task automatic start_storm(int setup);
    int sender;
    storm_setup = setup;
    storm_frames = 0;
    storm_released = 1'b0;
    storm_sent = 0;
    storm_dropped = 0;
    fabric_frames = 0;
    for (int c = 0; c < Classes; c++) storm_dropper[c] = 1'b0;
    if (setup < 2) begin
      sender = (setup == 0) ? 7 : 1;
      storm_dropper[3] = 1'b1;
      storm_dropper[4] = 1'b1;
      for (int i = 0; i < 30; i++) begin
        add_storm_frame(3, $urandom_range(60, 600));
        add_storm_frame(4, $urandom_range(60, 600));
      end
      add_storm_frame(sender, 61);
      add_storm_frame(sender, 1510);
      add_storm_frame(sender, 124);
      storm_sent_expected = 3;
      storm_dropped_expected = 60;
    end else if (setup == 5) begin
      storm_sent_expected = 0;
      for (int c = 0; c < Classes; c++) storm_dropper[c] = 1'b1;
      for (int i = 0; i < StormFullDepth + StormFullLate / Classes; i++) begin
        if (i == StormFullDepth) storm_release_at = storm_frames;
        for (int c = 0; c < Classes; c++) begin
          add_storm_frame(c, $urandom_range(60, CellBytes));
          if (c == StormFullClass && i % 4 == 3) begin
            storm_send[storm_frames-1] = 1'b1;
            storm_sent_expected++;
          end
        end
      end
      storm_dropped_expected = storm_frames - storm_sent_expected;
      return;
    end else if (setup == 6) begin
      storm_sent_expected = 0;
      storm_dropped_expected = 0;
      for (int c = 0; c < Classes; c++) storm_dropper[c] = 1'b1;
      for (int i = 0; i < StormMixDepth; i++) begin
        for (int c = 0; c < Classes; c++) begin
          if ((c == 0 || c == Classes - 1) && i % 3 != 0) begin
            add_storm_frame(c, 60);
            storm_send[storm_frames-1] = 1'b1;
            storm_sent_expected++;
          end else begin
            add_storm_frame(c, $urandom_range(60, 3 * CellBytes));
            storm_dropped_expected++;
          end
        end
      end
      storm_release_at = storm_frames;
      for (int i = 0; i < StormMixLate; i++) begin
        int step;
        step = i % StormMixPeriod;
        if (step < 5) begin
          add_storm_frame($urandom_range(0, Classes - 1), $urandom_range(60, CellBytes));
          storm_abort[storm_frames-1] = 1'b1;
        end else begin
          add_storm_frame($urandom_range(0, Classes - 1), $urandom_range(5, 8));
        end
      end
      return;
    end else if (setup > 2) begin
      sender = (setup == 3) ? 7 : 0;
      for (int c = 0; c < Classes; c++) storm_dropper[c] = (c != sender);
      for (int i = 0; i < 12; i++) begin
        for (int c = 0; c < Classes; c++) begin
          if (c != sender) add_storm_frame(c, $urandom_range(60, 300));
        end
        if (i % 4 == 0) add_storm_frame(sender, $urandom_range(60, 1510));
      end
      storm_sent_expected = 3;
      storm_dropped_expected = 12 * (Classes - 1);
    end else begin
      for (int c = 1; c <= 4; c++) storm_dropper[c] = 1'b1;
      for (int c = 4; c >= 3; c--) begin
        for (int i = 0; i < 4; i++) add_storm_frame(c, StormLongBytes);
        add_storm_frame(c, 100);
      end
      for (int i = 0; i < 20; i++) begin
        add_storm_frame(2, StormLongBytes);
        add_storm_frame(1, StormLongBytes);
      end
      storm_sent_expected = 2;
      storm_dropped_expected = 48;
    end
    storm_release_at = storm_frames;
  endtask

  task automatic check_head_drops();
    chain_t returned;
    int c;
    for (int j = 0; j < Classes; j++) begin
      if (drop_waiting[j] && head_valid(j)) begin
        fail($sformatf("head_o[%0d] valid while its dropped head waits", j));
      end
      if (judge_due[j] >= 0 && head_valid(j)) begin
        if (cycle - judge_due[j] + DropJudgeMax > worst_judge_wait) begin
          worst_judge_wait = cycle - judge_due[j] + DropJudgeMax;
        end
        judge_due[j] = -1;
        // Selection starts a new head no sooner than this, so its frame behind may still be
        // unknown before then
        class_start_at[j] = cycle + ShowToStartMin - ReserveToStartMin;
      end else if (judge_due[j] >= 0 && cycle == judge_due[j]) begin
        fail($sformatf("class %0d: frame behind a dropped head not shown %0d cycles after pulse", j,
                       DropJudgeMax));
      end
    end
    // Two return ports: one for a drop whose descriptor was just read, one for the rest
    for (int port = 0; port < 2; port++) begin
      returned = (port == 0) ? dut.drop_return : dut.drop_read_return;
      c = (port == 0) ? int'(dut.drop_class) : int'(dut.drop_read_class);
      if (returned.valid) take_drop_return(returned, c);
    end
  endtask

  task automatic take_drop_return(input chain_t returned, input int c);
    int seq;
    int cells;
    if (!drop_waiting[c]) begin
      fail($sformatf("head of class %0d returned without a drop", c));
      return;
    end
    seq = drop_seq[c];
    cells = ceil_div(frame_length[seq], CellBytes);
    check_chain("head drop", returned, seq);
    if (cycle - drop_cycle[c] > worst_drop_wait) worst_drop_wait = cycle - drop_cycle[c];
    if (phase == PhaseStorm) storm_dropped++;
    seen_head_drop++;
    if (cells > 1) seen_head_drop_multi++;
    model_free += cells;
    model_held[c] -= cells;
    release_cells(seq, cells);
    frames_done++;
    drop_waiting[c] = 1'b0;
    head_since[c] = drop_cycle[c] + DropJudgeMax;
    class_free_at[c] = cycle + 2;
  endtask

  task automatic count_scenarios();
    if (dut.serve_discard) seen_discard++;
    if (dut.pending_push) seen_alloc_wait++;
    if (dut.u_free_list.recycle) seen_recycle++;
    if (dut.u_free_list.append) seen_append++;
    if (dut.u_free_list.list_pop) seen_list_pop++;
    if (int'(dut.u_free_list.return_count_q) > worst_return_count) begin
      worst_return_count = int'(dut.u_free_list.return_count_q);
    end
    if (dut.u_free_list.return_count_q != '0 && !dut.u_free_list.return_leave) seen_return_wait++;
    if (abort && abort_last) seen_abort_run++;
    if (spare_pushed_last && dut.u_free_list.spare_take) seen_spare_reuse++;
    abort_last = abort;
    spare_pushed_last = dut.u_free_list.spare_push;
  endtask

  task automatic measure_waits();
    if (row_wr.valid && !row_wr_ready) begin
      wait_enqueue++;
      if (wait_enqueue > worst_wait_enqueue) worst_wait_enqueue = wait_enqueue;
    end else begin
      wait_enqueue = 0;
    end
    for (int ch = 0; ch < 2; ch++) begin
      row_req_t request;
      request = dut.read_req[ch];
      if (request.valid && !dut.read_gnt[ch]) begin
        wait_now[ch]++;
        if (wait_now[ch] > worst_wait[ch]) worst_wait[ch] = wait_now[ch];
      end else begin
        wait_now[ch] = 0;
      end
    end
  endtask

  // MIXED RETURNS
  // Sampled at the rising edge, where the inputs and the drop returns belong to the same cycle
  always @(posedge clk) begin
    if (rst_n && phase == PhaseStorm && storm_setup == 6 && dut.abort_i && dut.chan_done_i != '0 &&
        (dut.drop_return.valid || dut.drop_read_return.valid)) begin
      seen_storm_mix++;
    end
  end

  // READ REQUEST HOLD
  // A data RAM read that loses arbitration must stay raised, with its address, until it is
  // granted. Only a cancel or a discard on the channel may withdraw it. Sampled at the rising edge, where the
  // inputs driven at the falling edge have settled.
  row_req_t held_request[2];
  bit held_valid[2];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin : hold_check
        row_req_t request;
        row_req_t held;
        request = dut.read_req[ch];
        held = held_request[ch];
        if (held_valid[ch] && !chan_cancel[ch] && !chan_discard[ch] &&
            (!request.valid || request.addr != held.addr))
        begin
          fail($sformatf("channel %0d: read of row %0h withdrawn before its grant", ch, held.addr));
        end
        held_valid[ch]   = request.valid && !dut.read_gnt[ch];
        held_request[ch] = request;
      end
    end else begin
      held_valid[0] = 1'b0;
      held_valid[1] = 1'b0;
    end
  end

  // MAIN LOOP
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "short";
    seed_state = seed;
    void'($urandom(seed_state));
    storm_mixed = (test_name == "drop_storm_mixed");
    storm_test = (test_name == "drop_storm") || storm_mixed;
    if (test_name == "long") begin
      random_frames = RandomFramesLong;
    end else if (test_name == "short" || storm_test) begin
      random_frames = RandomFramesShort;
    end else begin
      $display("ERROR unknown test %s", test_name);
      $finish;
    end
    $display("test %s, seed %0d, %0d random frames", test_name, seed, random_frames);
    errors = 0;
    cycle = 0;
    phase = 0;
    next_seq = 0;
    frames_done = 0;
    last_progress = 0;
    model_free = NumCells;
    request_rd = 0;
    request_wr = 0;
    row_rd = 0;
    row_wr_ptr = 0;
    row_busy = 1'b0;
    commit_rd = 0;
    commit_wr = 0;
    abort_rd = 0;
    abort_wr = 0;
    open_frames = 0;
    crossing_sent = 0;
    settle = 0;
    fabric_active = 1'b0;
    fabric_idle = 0;
    fabric_frames = 0;
    worst_latency = 0;
    seen_cancel = 0;
    seen_abort = 0;
    seen_abort_multi = 0;
    seen_abort_with_alloc = 0;
    seen_abort_before_commit = 0;
    seen_commit_with_abort = 0;
    seen_no_cell = 0;
    seen_alloc_wait = 0;
    seen_discard = 0;
    seen_recycle = 0;
    seen_append = 0;
    seen_list_pop = 0;
    seen_head_drop = 0;
    seen_head_drop_multi = 0;
    seen_chan_discard = 0;
    seen_chan_discard_behind = 0;
    wait_enqueue = 0;
    worst_wait_enqueue = 0;
    worst_latency_idle = 0;
    line_first_pop = -1;
    line_worst_gap = 0;
    line_frames = 0;
    lead_wire_free = 0;
    lead_taken = 1'b0;
    lead_frames = 0;
    lead_express = 0;
    lead_behind = 0;
    lead_margin = ChanLatencyMax;
    worst_refill_wait = 0;
    worst_drop_wait = 0;
    worst_judge_wait = 0;
    worst_return_count = 0;
    worst_pending = 0;
    seen_storm_mix = 0;
    seen_abort_run = 0;
    seen_spare_reuse = 0;
    seen_return_wait = 0;
    abort_last = 1'b0;
    spare_pushed_last = 1'b0;
    dropped_last = 1'b0;
    for (int buffer_cell = 0; buffer_cell < NumCells; buffer_cell++) owner[buffer_cell] = -1;
    for (int c = 0; c < Classes; c++) begin
      model_held[c] = 0;
      queue_rd[c] = 0;
      queue_wr[c] = 0;
      head_since[c] = 0;
      class_reserved[c] = 1'b0;
      class_free_at[c] = 0;
      class_start_at[c] = 0;
      drop_waiting[c] = 1'b0;
      judge_due[c] = -1;
      refill_wait[c] = 0;
      pending_cycles[c] = 0;
    end
    for (int ch = 0; ch < 2; ch++) begin
      channel_count[ch] = 0;
      channel_prev_last[ch] = -1;
      channel_mode[ch] = 0;
      channel_hold[ch] = 0;
      worst_wait[ch] = 0;
      wait_now[ch] = 0;
      chan_reserve[ch] = '0;
      channel_discarding[ch] = 1'b0;
    end
    alloc_req = '0;
    row_wr = '0;
    commit = '0;
    abort = 1'b0;
    chan_cancel = '0;
    chan_start = '0;
    chan_done = '0;
    chan_discard = '0;
    head_drop = '0;
    chan_word_ready = '0;

    if (storm_test) begin
      phase = PhaseStorm;
      start_storm(0);
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;

      check_counts();
      check_heads();
      check_alloc_rsp();
      check_refills();
      check_drop_wait();
      measure_waits();
      count_scenarios();

      account_rows();
      drive_commit();
      drive_rows();
      drive_fabric();
      drive_abort();
      if (abort_wr - abort_rd > 1) fail("two aborts waiting");
      lead_taken = 1'b0;
      drive_channel(int'(ChanExpress));
      drive_channel(int'(ChanPreemptable));
      check_head_drops();
      drive_head_drop();

      if (chan_done != 0 || abort || commit.valid) last_progress = cycle;

      // PHASES
      if ((phase == PhaseFill || phase == PhaseRefill) && fabric_frames == NumCells / 16 &&
          !fabric_active && commit_rd == commit_wr && abort_rd == abort_wr) begin
        if (cells_free != '0 || model_free != 0) begin
          fail($sformatf("%0d cells free after the fill", cells_free));
        end
        for (int buffer_cell = 0; buffer_cell < NumCells; buffer_cell++) begin
          if (owner[buffer_cell] < 0)
            fail($sformatf("cell %0d not handed out by the fill", buffer_cell));
        end
        $display("fill: %0d cells handed out, each once, by cycle %0d", NumCells, cycle);
        phase = (phase == PhaseFill) ? PhaseOverflow : PhaseFinal;
        fabric_frames = 0;
      end else if (phase == PhaseOverflow && fabric_frames == OverflowFrames && !fabric_active) begin
        if (seen_no_cell != OverflowFrames) begin
          fail($sformatf("%0d of %0d frames refused on a full buffer", seen_no_cell, OverflowFrames
               ));
        end
        phase = PhaseRunts;
        fabric_frames = 0;
      end else if (phase == PhaseRunts && fabric_frames == RuntFrames && !fabric_active) begin
        phase = PhaseEmpty;
      end else if (phase == PhaseEmpty && idle_and_empty()) begin
        phase = PhaseLine;
        fabric_frames = 0;
      end else if (phase == PhaseLine && fabric_frames == LineRateFrames && !fabric_active &&
                   idle_and_empty()) begin
        phase = PhaseLead;
        fabric_frames = 0;
        lead_wire_free = 0;
      end else if (phase == PhaseLead && fabric_frames == LeadFrames && !fabric_active &&
                   idle_and_empty()) begin
        phase = PhaseCrossing;
        fabric_frames = 0;
      end else if (phase == PhaseCrossing && fabric_frames == CrossingFrames && !fabric_active &&
                   idle_and_empty()) begin
        phase  = PhaseCrossingEnd;
        settle = 0;
      end else if (phase == PhaseCrossingEnd) begin
        // Every frame is gone, so the counters must read empty once the last return has landed
        settle++;
        if (settle == 3) begin
          check_empty("crossing");
          if (crossing_sent != CrossingPairs + 1) begin
            fail($sformatf("crossing phase sent %0d of %0d frames", crossing_sent, CrossingPairs + 1
                 ));
          end
          $display(
              "crossing: %0d frames sent, %0d dropped, %0d aborts ahead of a commit, %0d together",
              crossing_sent, CrossingPairs, seen_abort_before_commit, seen_commit_with_abort);
          phase = PhaseRandom;
          fabric_frames = 0;
          channel_mode[ChanPreemptable] = 2;
        end
      end else if (phase == PhaseRandom && fabric_frames == random_frames && !fabric_active) begin
        phase = PhaseDrain;
      end else if (phase == PhaseDrain && idle_and_empty()) begin
        phase = PhaseRefill;
        fabric_frames = 0;
      end else if (phase == PhaseStorm && !storm_released && fabric_frames == storm_release_at &&
                   !fabric_active && commit_rd == commit_wr && abort_rd == abort_wr) begin
        storm_released = 1'b1;
      end else if (phase == PhaseStorm && storm_released && idle_and_empty()) begin
        $display("drop storm %0d: %0d frames sent, %0d dropped, ended in cycle %0d", storm_setup,
                 storm_sent, storm_dropped, cycle);
        if (storm_sent != storm_sent_expected || storm_dropped != storm_dropped_expected) begin
          fail($sformatf("drop storm %0d sent %0d and dropped %0d frames, expected %0d and %0d",
                         storm_setup, storm_sent, storm_dropped, storm_sent_expected,
                         storm_dropped_expected));
        end
        if (storm_setup + 1 < (storm_mixed ? StormSetups : StormSetups - 1)) begin
          start_storm(storm_setup + 1);
        end else begin
          phase = PhaseFinal;
        end
      end else if (phase == PhaseFinal && idle_and_empty()) begin
        @(negedge clk);
        quiet_inputs();
        repeat (4) @(negedge clk);
        finish_run();
      end

      // A random phase change of the consumers keeps slow and held channels in the mix.
      if (phase == PhaseRandom && $urandom_range(0, 999) == 0) begin
        channel_mode[ChanExpress] = $urandom_range(0, 1);
        channel_mode[ChanPreemptable] = $urandom_range(0, 2);
      end

      if (cycle - last_progress > StallCycles) begin
        fail("no frame finished for too long");
        for (int ch = 0; ch < 2; ch++) begin
          $display("channel %0d holds %0d frames, first %0d popped %0d of %0d, valid %b", ch,
                   channel_count[ch], channel_seq[ch][0], channel_popped[ch][0], ceil_div(
                   frame_length[channel_seq[ch][0]], 4), chan_word_valid[ch]);
        end
        for (int c = 0; c < Classes; c++) begin
          $display("class %0d queue %0d frames, head valid %b", c, queue_wr[c] - queue_rd[c],
                   head_valid(c));
        end
        $display("phase %0d, frames %0d, row busy %b", phase, fabric_frames, row_busy);
        $display("fabric active %b, waiting: requests %0d, commits %0d, aborts %0d, rows %0d",
                 fabric_active, request_wr - request_rd, commit_wr - commit_rd,
                 abort_wr - abort_rd, row_wr_ptr - row_rd);
        finish_run();
      end
      if (cycle > WatchdogCycles) begin
        fail("watchdog expired");
        finish_run();
      end
    end
  end

  task automatic quiet_inputs();
    alloc_req = '0;
    row_wr = '0;
    commit = '0;
    abort = 1'b0;
    chan_cancel = '0;
    chan_start = '0;
    chan_done = '0;
    chan_discard = '0;
    head_drop = '0;
    chan_word_ready = '0;
    chan_reserve[0] = '0;
    chan_reserve[1] = '0;
  endtask

  function automatic bit head_valid(int c);
    head_info_t h;
    h = head[c];
    return h.valid;
  endfunction

  function automatic bit idle_and_empty();
    if (fabric_active || commit_rd != commit_wr || abort_rd != abort_wr) return 1'b0;
    if (row_rd != row_wr_ptr || row_busy) return 1'b0;
    if (channel_count[0] != 0 || channel_count[1] != 0) return 1'b0;
    for (int c = 0; c < Classes; c++) begin
      if (queue_rd[c] != queue_wr[c] || drop_waiting[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic finish_run();
    check_counts();
    if (int'(cells_free) != NumCells) fail($sformatf("%0d cells free after the drain", cells_free));
    for (int buffer_cell = 0; buffer_cell < NumCells; buffer_cell++) begin
      if (owner[buffer_cell] >= 0)
        fail($sformatf("cell %0d still held by frame %0d", buffer_cell, owner[buffer_cell]));
    end
    if (!storm_test && line_frames != LineRateFrames) begin
      fail($sformatf("line rate phase sent %0d of %0d frames", line_frames, LineRateFrames));
    end
    if (!storm_test && line_worst_gap > LineRateCycles) begin
      fail($sformatf("line rate gap %0d cycles", line_worst_gap));
    end
    $display("frames finished %0d, cycles %0d", frames_done, cycle);
    $display("worst first-word latency %0d cycles (idle channel %0d)", worst_latency,
             worst_latency_idle);
    $display(
        "worst data RAM wait: enqueue %0d, express channel %0d, preemptable channel %0d cycles",
        worst_wait_enqueue, worst_wait[0], worst_wait[1]);
    $display("line rate: %0d frames, worst first-word spacing %0d cycles", line_frames,
             line_worst_gap);
    $display("lead: %0d frames, %0d express (%0d behind a reserved preemptable), margin %0d cycles",
             lead_frames, lead_express, lead_behind, lead_margin);
    $display("worst wait: refill %0d cycles, head drop %0d cycles, frame behind a drop %0d cycles",
             worst_refill_wait, worst_drop_wait, worst_judge_wait);
    $display("worst return queue of the free list: %0d chains, worst drop pending %0d cycles",
             worst_return_count, worst_pending);
    $display(
        "scenarios: mixed storm returns %0d, abort runs %0d, spare reuse %0d, queued chain kept %0d",
        seen_storm_mix, seen_abort_run, seen_spare_reuse, seen_return_wait);
    if (storm_mixed && (seen_storm_mix == 0 || seen_abort_run == 0 || seen_spare_reuse == 0)) begin
      fail("the mixed storm never met drop returns, aborts and channel returns in one cycle");
    end
    if (!storm_test && (lead_frames < LeadFrames || lead_behind == 0)) begin
      fail("lead phase did not send every frame or never reserved express behind preemptable");
    end
    $display(
        "scenarios: cancel %0d, abort %0d (multi-cell %0d, with a request in the same cycle %0d)",
        seen_cancel, seen_abort, seen_abort_multi, seen_abort_with_alloc);
    $display("scenarios: no-cell drop %0d, waiting request %0d, discarded response %0d",
             seen_no_cell, seen_alloc_wait, seen_discard);
    $display("scenarios: recycled cell %0d, appended chain %0d, list pop %0d", seen_recycle,
             seen_append, seen_list_pop);
    $display("scenarios: abort ahead of an older commit %0d, commit and abort together %0d",
             seen_abort_before_commit, seen_commit_with_abort);
    $display("scenarios: head drop %0d (multi-cell %0d), channel discard %0d (frame behind %0d)",
             seen_head_drop, seen_head_drop_multi, seen_chan_discard, seen_chan_discard_behind);
    if (!storm_test && (seen_head_drop == 0 || seen_head_drop_multi == 0 || seen_chan_discard == 0 ||
        seen_chan_discard_behind == 0 ||
        seen_cancel == 0 || seen_abort == 0 || seen_abort_multi == 0 || seen_no_cell == 0 ||
        seen_abort_with_alloc == 0 || seen_alloc_wait == 0 || seen_discard == 0 ||
        seen_recycle == 0 || seen_append == 0 || seen_list_pop == 0 ||
        seen_abort_before_commit == 0 || seen_commit_with_abort == 0)) begin
      fail("a required scenario was never exercised");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endtask

endmodule
