`timescale 1ps / 1ps

module tul_tb;
  import tul_tb_pkg::*;
  import tul_tb_model_pkg::*;
  import tul_tb_scoreboard_pkg::*;

  localparam longint DefaultBudget = 200000;
  localparam int     DrainTimeout  = 20000;

  // PORT SIGNALS
  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b1;
  logic        s_axis_tvalid_i;
  logic        s_axis_tready_o;
  logic [31:0] s_axis_tdata_i;
  logic [3:0]  s_axis_tkeep_i;
  logic        s_axis_tlast_i;
  logic [3:0]  s_axis_tuser_i;
  logic [47:0] ptp_sec_i;
  logic [29:0] ptp_nsec_i;
  logic [15:0] ptp_frac_i;
  logic        psel_i;
  logic        penable_i;
  logic        pwrite_i;
  logic [15:0] paddr_i;
  logic [31:0] pwdata_i;
  logic [3:0]  pstrb_i;
  logic [2:0]  pprot_i;
  logic        pready_o;
  logic [31:0] prdata_o;
  logic        pslverr_o;
  logic [1:0]  mac_link_rate_i;
  logic        mac_verified_i;
  logic        tx_valid_o;
  logic        tx_ready_i;
  logic [31:0] tx_data_o;
  logic [3:0]  tx_keep_o;
  logic        tx_last_o;
  logic        tx_express_o;
  logic        tx_start_o;
  logic [1:0]  tx_frame_cnt_o;
  logic [1:0]  tx_frag_cnt_o;
  logic        tx_final_o;
  logic        irq_o;

  // TESTBENCH STATE
  longint unsigned cycle = 0;
  int unsigned     tb_seed = 1;
  string           test_name;
  int unsigned     seed_state;
  longint          budget = DefaultBudget;
  longint          budget_start = 0;
  longint          release_cycle = -1;
  longint          ready_cycle = -1;
  int              apb_last_waits = 0;
  int unsigned     monitor_errors;

  logic [31:0] cnt_tx_frames    [ClassCount];
  logic [31:0] cnt_drop_short   [ClassCount];
  logic [31:0] cnt_drop_long    [ClassCount];
  logic [31:0] cnt_drop_keep    [ClassCount];
  logic [31:0] cnt_drop_nocell  [ClassCount];
  logic [31:0] cnt_drop_aborted [ClassCount];
  logic [31:0] cnt_cqf_overrun  [ClassCount];
  logic [31:0] cnt_cells_held   [ClassCount];
  logic [31:0] cnt_orphan_words;
  logic [31:0] cnt_free_cells;

  // CLOCK
  always #(ClockPs / 2) clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= tb_now() + 1;

  // DESIGN
  tul_sched_top u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tkeep_i (s_axis_tkeep_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .ptp_sec_i      (ptp_sec_i),
    .ptp_nsec_i     (ptp_nsec_i),
    .ptp_frac_i     (ptp_frac_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .pready_o       (pready_o),
    .prdata_o       (prdata_o),
    .pslverr_o      (pslverr_o),
    .mac_link_rate_i(mac_link_rate_i),
    .mac_verified_i (mac_verified_i),
    .tx_valid_o     (tx_valid_o),
    .tx_ready_i     (tx_ready_i),
    .tx_data_o      (tx_data_o),
    .tx_keep_o      (tx_keep_o),
    .tx_last_o      (tx_last_o),
    .tx_express_o   (tx_express_o),
    .tx_start_o     (tx_start_o),
    .tx_frame_cnt_o (tx_frame_cnt_o),
    .tx_frag_cnt_o  (tx_frag_cnt_o),
    .tx_final_o     (tx_final_o),
    .irq_o          (irq_o)
  );

  // PORT MODELS
  tul_tb_fabric u_fabric (
    .clk_i   (clk_i),
    .tvalid_o(s_axis_tvalid_i),
    .tready_i(s_axis_tready_o),
    .tdata_o (s_axis_tdata_i),
    .tkeep_o (s_axis_tkeep_i),
    .tlast_o (s_axis_tlast_i),
    .tuser_o (s_axis_tuser_i)
  );

  tul_tb_apb u_apb (
    .clk_i    (clk_i),
    .psel_o   (psel_i),
    .penable_o(penable_i),
    .pwrite_o (pwrite_i),
    .paddr_o  (paddr_i),
    .pwdata_o (pwdata_i),
    .pstrb_o  (pstrb_i),
    .pprot_o  (pprot_i),
    .pready_i (pready_o),
    .prdata_i (prdata_o),
    .pslverr_i(pslverr_o)
  );

  tul_tb_ptp u_ptp (
    .clk_i (clk_i),
    .sec_o (ptp_sec_i),
    .nsec_o(ptp_nsec_i),
    .frac_o(ptp_frac_i)
  );

  tul_tb_mac u_mac (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tx_valid_i    (tx_valid_o),
    .tx_ready_o    (tx_ready_i),
    .tx_data_i     (tx_data_o),
    .tx_keep_i     (tx_keep_o),
    .tx_last_i     (tx_last_o),
    .tx_express_i  (tx_express_o),
    .tx_start_i    (tx_start_o),
    .tx_frame_cnt_i(tx_frame_cnt_o),
    .tx_frag_cnt_i (tx_frag_cnt_o),
    .tx_final_i    (tx_final_o),
    .link_rate_o   (mac_link_rate_i),
    .verified_o    (mac_verified_i)
  );

  tul_tb_monitors u_monitors (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tkeep_i (s_axis_tkeep_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .ptp_sec_i      (ptp_sec_i),
    .ptp_nsec_i     (ptp_nsec_i),
    .ptp_frac_i     (ptp_frac_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .pready_o       (pready_o),
    .prdata_o       (prdata_o),
    .pslverr_o      (pslverr_o),
    .mac_link_rate_i(mac_link_rate_i),
    .mac_verified_i (mac_verified_i),
    .tx_valid_o     (tx_valid_o),
    .tx_ready_i     (tx_ready_i),
    .tx_data_o      (tx_data_o),
    .tx_keep_o      (tx_keep_o),
    .tx_last_o      (tx_last_o),
    .tx_express_o   (tx_express_o),
    .tx_start_o     (tx_start_o),
    .tx_frame_cnt_o (tx_frame_cnt_o),
    .tx_frag_cnt_o  (tx_frag_cnt_o),
    .tx_final_o     (tx_final_o),
    .irq_o          (irq_o),
    .errors_o       (monitor_errors)
  );

  tul_tb_cbs u_cbs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .ptp_sec_i      (ptp_sec_i),
    .ptp_nsec_i     (ptp_nsec_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pready_o       (pready_o),
    .prdata_o       (prdata_o),
    .pslverr_o      (pslverr_o),
    .mac_link_rate_i(mac_link_rate_i),
    .tx_valid_o     (tx_valid_o),
    .tx_ready_i     (tx_ready_i),
    .tx_data_o      (tx_data_o),
    .tx_keep_o      (tx_keep_o),
    .tx_last_o      (tx_last_o),
    .tx_express_o   (tx_express_o),
    .tx_start_o     (tx_start_o)
  );

  tul_tb_preempt_mon u_preempt_mon (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pready_o       (pready_o),
    .prdata_o       (prdata_o),
    .pslverr_o      (pslverr_o),
    .ptp_sec_i      (ptp_sec_i),
    .ptp_nsec_i     (ptp_nsec_i),
    .ptp_frac_i     (ptp_frac_i),
    .mac_link_rate_i(mac_link_rate_i),
    .mac_verified_i (mac_verified_i),
    .tx_valid_o     (tx_valid_o),
    .tx_ready_i     (tx_ready_i),
    .tx_data_o      (tx_data_o),
    .tx_last_o      (tx_last_o),
    .tx_keep_o      (tx_keep_o),
    .tx_express_o   (tx_express_o),
    .tx_start_o     (tx_start_o),
    .tx_final_o     (tx_final_o)
  );

  // COVER POINTS
  tul_tb_cover u_cover (.*);

  // RESET AND READY CHECKS
  always @(posedge clk_i) begin
    longint now;
    now = longint'(tb_now());
    if (!rst_ni && now > 0) begin
      if (s_axis_tready_o !== 1'b0 || pready_o !== 1'b0 || tx_valid_o !== 1'b0 ||
          irq_o !== 1'b0) begin
        tb_error($sformatf("in reset: tready %b pready %b tx_valid %b irq %b, all must be low",
                           s_axis_tready_o, pready_o, tx_valid_o, irq_o));
      end
    end else if (release_cycle >= 0) begin
      if (ready_cycle < 0 && s_axis_tready_o === 1'b1) ready_cycle = now;
      if (now == release_cycle + ReadyRiseCycles && pready_o !== 1'b1 &&
          !(psel_i && paddr_i >= AdminWindowBase)) begin
        tb_error($sformatf("pready_o not high %0d cycles after reset release", ReadyRiseCycles));
      end
      if (now >= release_cycle + ReadyRiseCycles && s_axis_tready_o !== 1'b1) begin
        tb_error("s_axis_tready_o low outside reset");
      end
    end
  end

`ifdef TUL_GATE_LEVEL
  // KNOWN CONTROL OUTPUTS
  // The netlist starts from X, so a control output that stays unknown after the reset has acted
  // shows a flop that the reset misses or an X that leaks into control state. The reduction is
  // used because Icarus evaluates $isunknown wrongly inside a condition.
  always @(posedge clk_i) begin
    if (tb_now() > 0 && (^{s_axis_tready_o, pready_o, pslverr_o, tx_valid_o, tx_last_o,
                           tx_express_o, tx_start_o, tx_frame_cnt_o, tx_frag_cnt_o, tx_final_o,
                           irq_o}) === 1'bx) begin
      tb_error($sformatf("unknown control output: %b %b %b %b %b %b %b %b %b %b %b",
                         s_axis_tready_o, pready_o, pslverr_o, tx_valid_o, tx_last_o,
                         tx_express_o, tx_start_o, tx_frame_cnt_o, tx_frag_cnt_o, tx_final_o,
                         irq_o));
    end
  end

  // SHORT RUN
  // A top-level test of full length runs for an hour or more on the netlist in Icarus, so
  // +gate_cycles=N ends the run N cycles after the reset release, wherever the test has got to.
  initial begin
    int gate_cycles;
    if ($value$plusargs("gate_cycles=%d", gate_cycles)) begin
      wait (release_cycle >= 0);
      repeat (gate_cycles) @(posedge clk_i);
      $display("INFO run ended %0d cycles after the reset release", gate_cycles);
      if (tb_error_count() == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", tb_error_count());
      $finish;
    end
  end
`endif

  // MODEL STEP
  // Port events of a cycle are sampled at its posedge and applied here in a fixed order.
  always @(negedge clk_i) begin
    longint unsigned now;
    now = tb_now();
    if (ev_apb_valid) begin
      model_apb(ev_apb_write, ev_apb_addr, ev_apb_wdata, ev_apb_strb, ev_apb_rdata, ev_apb_err,
                ev_apb_check_read);
    end
    if (ev_fab_valid) model_fabric_word(now, ev_fab_data, ev_fab_keep, ev_fab_last, ev_fab_user);
    if (ev_tx_done) begin
      sb_tx_frame(now, ev_tx_hash, ev_tx_len, ev_tx_tag, ev_tx_port_time, ev_tx_fragments,
                  ev_tx_after_refusal, ev_tx_wire);
    end
    model_end_cycle(now, irq_o);
    ev_apb_valid  = 1'b0;
    ev_fab_valid  = 1'b0;
    ev_tx_done    = 1'b0;
    ev_tx_start   = 1'b0;
    ev_tx_refused = 1'b0;
  end

  // WATCHDOG
  always @(posedge clk_i) begin
    if (longint'(tb_now()) > budget_start + budget) begin
      $display("FATAL watchdog: test %s ran past %0d cycles", test_name, budget);
      $display("TEST FAILED (watchdog, %0d errors)", tb_error_count());
      $finish;
    end
  end

  // GENERAL API
  // The monitors report through tb_error as well, so errors_o is a share of tb_errors.
  function automatic int tb_error_count();
    return (int'(monitor_errors) > tb_errors) ? int'(monitor_errors) : tb_errors;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic tb_set_budget(input longint cycles);
    budget_start = longint'(tb_now());
    budget       = cycles;
  endtask

  // RESET API
  task automatic reset_assert();
    @(negedge clk_i);
    #(ClockPs / 4);
    rst_ni        = 1'b0;
    dut_in_reset  = 1'b1;
    release_cycle = -1;
    ready_cycle   = -1;
    model_reset();
  endtask

  task automatic reset_release();
    @(negedge clk_i);
    #(ClockPs / 4);
    rst_ni             = 1'b1;
    dut_in_reset       = 1'b0;
    release_cycle      = longint'(tb_now()) + 1;
    last_reset_release = release_cycle;
  endtask

  task automatic wait_ready();
    int waited;
    waited = 0;
    while (!(s_axis_tready_o === 1'b1 && pready_o === 1'b1) && waited < 1000) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= 1000) tb_error("tready/pready never rose after reset");
  endtask

  task automatic reset_dut(input int cycles);
    reset_assert();
    repeat (cycles) @(posedge clk_i);
    reset_release();
    wait_ready();
  endtask

  function automatic longint first_ready_cycle();
    return ready_cycle;
  endfunction

  // FABRIC API
  function automatic fab_opt_t fabric_opt_none();
    return fab_opt_none();
  endfunction

  function automatic int fabric_frame(input int cls, input int len, input int unsigned seed);
    return u_fabric.queue_frame(cls, len, seed, fab_opt_none());
  endfunction

  function automatic int fabric_frame_opt(input int cls, input int len, input int unsigned seed,
                                          input fab_opt_t opt);
    return u_fabric.queue_frame(cls, len, seed, opt);
  endfunction

  function automatic void fabric_word(input logic [31:0] data, input logic [3:0] keep,
                                      input bit last, input logic [3:0] user);
    u_fabric.queue_word(data, keep, last, user);
  endfunction

  task automatic fabric_set_gaps(input int percent);
    u_fabric.gap_percent = percent;
  endtask

  task automatic fabric_set_pattern(input bit [31:0] pattern);
    u_fabric.pattern = pattern;
  endtask

  task automatic fabric_set_idle(input int min_cycles, input int max_cycles);
    u_fabric.idle_min = min_cycles;
    u_fabric.idle_max = max_cycles;
  endtask

  function automatic int fabric_pending();
    return u_fabric.pending();
  endfunction

  function automatic void fabric_flush();
    u_fabric.flush();
  endfunction

  task automatic fabric_wait_idle();
    while (u_fabric.pending() > 0) @(posedge clk_i);
  endtask

  // APB API
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output int waits);
    u_apb.access(write, addr, wdata, strb, 1'b0, 1'b1, 1'b0, rdata, err, waits);
    apb_last_waits = waits;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, input bit exp_err = 0);
    logic [31:0] rdata;
    bit          err;
    u_apb.access(1'b1, addr, data, 4'hF, exp_err, 1'b1, 1'b1, rdata, err, apb_last_waits);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, input bit exp_err = 0);
    bit err;
    u_apb.access(1'b0, addr, '0, 4'h0, exp_err, 1'b1, 1'b1, data, err, apb_last_waits);
  endtask

  task automatic apb_read_expect(input logic [15:0] addr);
    logic [31:0] data;
    logic [32:0] expected;
    bit          err;
    u_apb.access(1'b0, addr, '0, 4'h0, 1'b0, 1'b0, 1'b1, data, err, apb_last_waits);
    expected = expected_read(addr);
    if (!expected[32]) tb_error($sformatf("apb_read_expect: the model has no value for 0x%04h",
                                          addr));
    else if (data !== expected[31:0]) begin
      tb_error($sformatf("APB read 0x%04h returned 0x%08h, expected 0x%08h",
                         addr, data, expected[31:0]));
    end
  endtask

  function automatic void apb_post(input bit write, input logic [15:0] addr,
                                   input logic [31:0] data, input logic [3:0] strb,
                                   input bit exp_err);
    void'(u_apb.post(write, addr, data, strb, exp_err, 1'b1));
  endfunction

  task automatic apb_start_in_reset(input bit enable);
    u_apb.start_in_reset = enable;
  endtask

  task automatic apb_wait_idle();
    while (!u_apb.idle()) @(posedge clk_i);
  endtask

  // TIME API
  task automatic ptp_set(input longint unsigned sec, input int unsigned nsec,
                         input int unsigned frac);
    u_ptp.set_time(sec, nsec, frac);
  endtask

  task automatic ptp_run(input bit enable);
    u_ptp.running = enable;
  endtask

  task automatic ptp_step_at(input longint unsigned at_cycle, input longint delta_ns);
    u_ptp.step_at(at_cycle, delta_ns);
  endtask

  // Step first seen in monitor cycle `at_cycle`. The monitors count the posedge of tb_now() = n as
  // cycle n + 1, so the map is fixed. Reading u_monitors.cycle instead races with its own
  // increment when the caller resumes at a posedge, and Verilator then lands the step a cycle late.
  task automatic ptp_step_in(input longint at_cycle, input longint delta_ns);
    u_ptp.step_at(at_cycle - 1, delta_ns);
  endtask

  task automatic ptp_change_at(input longint unsigned at_cycle, input longint frac);
    u_ptp.change_at(at_cycle, frac);
  endtask

  task automatic ptp_set_rate(input int ppm);
    u_ptp.set_rate(ppm);
  endtask

  function automatic longint unsigned ptp_ns_now();
    return u_ptp.now_ns();
  endfunction

  // MAC API
  task automatic mac_set_rate(input int rate);
    u_mac.rate_setting = 2'(rate);
  endtask

  task automatic mac_set_verified(input bit verified);
    u_mac.verified_setting = verified;
  endtask

  task automatic mac_ready_always();
    u_mac.ready_mode           = ReadyAlways;
    u_mac.drop_start_countdown = 0;
  endtask

  task automatic mac_ready_random(input int percent_low);
    u_mac.ready_mode    = ReadyRandom;
    u_mac.ready_percent = percent_low;
  endtask

  task automatic mac_ready_drop_start(input int n);
    u_mac.drop_start_countdown = n;
  endtask

  function automatic int mac_refused_starts();
    return u_mac.refused_count;
  endfunction

  // DRAIN AND COUNTERS
  function automatic bit drained();
    return u_fabric.pending() == 0 && queued_total() == 0 && !mac_in_fragment &&
           !u_mac.preempted_open && u_apb.idle();
  endfunction

  task automatic wait_quiet();
    int waited;
    waited = 0;
    while (tb_now() < last_activity + QuietCycles && waited < DrainTimeout) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= DrainTimeout) tb_error("ports never went quiet");
  endtask

  task automatic wait_drain(input int timeout_cycles);
    int waited;
    waited = 0;
    while (!drained() && waited < timeout_cycles) begin
      @(posedge clk_i);
      waited++;
    end
    if (!drained()) begin
      tb_error($sformatf("drain timeout after %0d cycles, %0d fabric words and %0d frames left",
                         timeout_cycles, u_fabric.pending(), queued_total()));
    end else begin
      wait_quiet();
    end
  endtask

  // Array elements are not passed as task outputs because Icarus does not write them back.
  task automatic read_register(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    u_apb.access(1'b0, addr, '0, 4'h0, 1'b0, 1'b0, 1'b1, data, err, waits);
  endtask

  task automatic read_counters();
    logic [15:0] base;
    logic [31:0] data;
    for (int c = 0; c < ClassCount; c++) begin
      base = RegClassBase + RegClassStride * 16'(c);
      read_register(base + RegTxFrames, data);
      cnt_tx_frames[c] = data;
      read_register(base + RegDropShort, data);
      cnt_drop_short[c] = data;
      read_register(base + RegDropLong, data);
      cnt_drop_long[c] = data;
      read_register(base + RegDropKeep, data);
      cnt_drop_keep[c] = data;
      read_register(base + RegDropNocell, data);
      cnt_drop_nocell[c] = data;
      read_register(base + RegDropAborted, data);
      cnt_drop_aborted[c] = data;
      read_register(base + RegCqfOverrun, data);
      cnt_cqf_overrun[c] = data;
      read_register(base + RegCellsHeld, data);
      cnt_cells_held[c] = data;
    end
    read_register(RegOrphanWords, cnt_orphan_words);
    read_register(RegFreeCells, cnt_free_cells);
  endtask

  function automatic void compare_counter(input string name, input int cls, input logic [31:0] seen,
                                          input logic [31:0] expected);
    if (seen !== expected) begin
      tb_error($sformatf("%s of class %0d is %0d, expected %0d", name, cls, seen, expected));
    end
  endfunction

  task automatic check_counters();
    wait_quiet();
    read_counters();
    for (int c = 0; c < ClassCount; c++) begin
      compare_counter("TX_FRAMES", c, cnt_tx_frames[c], counters[CntTxFrames][c]);
      compare_counter("DROP_SHORT", c, cnt_drop_short[c], counters[CntDropShort][c]);
      compare_counter("DROP_LONG", c, cnt_drop_long[c], counters[CntDropLong][c]);
      compare_counter("DROP_KEEP", c, cnt_drop_keep[c], counters[CntDropKeep][c]);
      compare_counter("DROP_NOCELL", c, cnt_drop_nocell[c], counters[CntDropNocell][c]);
      compare_counter("DROP_ABORTED", c, cnt_drop_aborted[c], counters[CntDropAborted][c]);
      compare_counter("CQF_OVERRUN", c, cnt_cqf_overrun[c], 32'(u_cbs.cqf_overrun_expected[c]));
      compare_counter("CELLS_HELD", c, cnt_cells_held[c], 32'(held[c]));
    end
    if (cnt_orphan_words !== orphan_words) begin
      tb_error($sformatf("ORPHAN_WORDS is %0d, expected %0d", cnt_orphan_words, orphan_words));
    end
    if (cnt_free_cells !== 32'(free_cells)) begin
      tb_error($sformatf("FREE_CELLS is %0d, expected %0d", cnt_free_cells, free_cells));
    end
  endtask

  function automatic int model_cnt(input int kind, input int cls);
    if (kind == CntCellsHeld) return held[cls];
    return int'(counters[kind][cls]);
  endfunction

  function automatic int model_orphan_words();
    return int'(orphan_words);
  endfunction

  function automatic int model_free_cells();
    return free_cells;
  endfunction

  function automatic int model_fate(input int unsigned tag_id);
    int frame;
    if (tag_id == 0 || tag_frame[tag_id % MaxFrames] == 0) return FateUnknown;
    frame = tag_frame[tag_id % MaxFrames] - 1;
    if (fr_tag[frame] != tag_id) return FateUnknown;
    return fr_fate[frame];
  endfunction

  // STATISTICS
  function automatic int stat_frames_out(input int cls);
    return stat_count[cls];
  endfunction

  function automatic longint stat_bytes_out(input int cls);
    return stat_bytes[cls];
  endfunction

  function automatic longint stat_port_time(input int cls, input int k);
    if (k < 0 || k >= stat_count[cls] || k >= StatDepth) return -1;
    return stat_port[cls][k];
  endfunction

  function automatic longint stat_wire_cycles(input int cls, input int k);
    if (k < 0 || k >= stat_count[cls] || k >= StatDepth) return -1;
    return stat_wire[cls][k];
  endfunction

  function automatic int stat_gap_count();
    return gap_count;
  endfunction

  function automatic longint stat_gap(input int k);
    if (k < 0 || k >= gap_count || k >= GapDepth) return -1;
    return gap_list[k];
  endfunction

  function automatic longint stat_tag_port_time(input int unsigned tag_id);
    return tag_port[tag_id % MaxFrames];
  endfunction

  // SMOKE TEST
  task automatic smoke();
    int tags [ClassCount];
    for (int c = 0; c < ClassCount; c++) tags[c] = fabric_frame(c, 60 + 37 * c, tb_seed + c);
    wait_drain(DrainTimeout);
    for (int c = 0; c < ClassCount; c++) begin
      if (model_fate(tags[c]) != FateLeft) begin
        tb_error($sformatf("smoke: frame of class %0d has fate %0d", c, model_fate(tags[c])));
      end
      if (stat_frames_out(c) != 1) tb_error($sformatf("smoke: class %0d sent %0d frames",
                                                      c, stat_frames_out(c)));
    end
  endtask

  // TESTS
  `include "tul_tests.svh"

  // END OF TEST
  task automatic end_of_test();
    wait_drain(DrainTimeout + 2 * int'(queued_wire_cycles(mac_rate_now)) +
               2 * u_fabric.pending() * slot_period(mac_rate_now));
    check_counters();
    sb_final_check();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", tb_seed)) tb_seed = 1;
    tb_trace = $test$plusargs("trace");
    seed_state = tb_seed;
    void'($urandom(seed_state));
    $display("INFO test %s seed %0d", test_name, tb_seed);
    model_init();
    sb_init();

    // A falling edge is needed for the asynchronous reset to act before the first posedge.
    // With random initial state an internal reset net may see no edge, so the design is only
    // known to be in reset after the first posedge, and assertions start after it.
`ifdef TUL_SVA
    $assertoff;
`endif
    #(ClockPs / 16);
    rst_ni = 1'b0;
    @(negedge clk_i);
`ifdef TUL_SVA
    $asserton;
`endif

    repeat (3) @(posedge clk_i);
    reset_release();
    wait_ready();
    tb_set_budget(DefaultBudget);

    if (test_name == "smoke") smoke();
    else run_test(test_name);
    end_of_test();

    $display("INFO %0d frames checked at the transmit port", frames_checked);
    if (tb_error_count() == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors, monitors report %0d)", tb_error_count(), monitor_errors);
    end
    $finish;
  end

endmodule
