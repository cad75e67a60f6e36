// Unit testbench of the register file, checked against a register model of its own.
`timescale 1ps / 1ps

module tb;

  import tul_pkg::*;

  localparam int unsigned Classes = NumClasses;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned SlopeLatency = 12;  // write to incr fields, upper bound

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  int unsigned seed = 1;

  always #1600 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  logic                         psel = 1'b0;
  logic                         penable = 1'b0;
  logic                         pwrite = 1'b0;
  logic         [         15:0] paddr = '0;
  logic         [         31:0] pwdata = '0;
  logic         [          3:0] pstrb = '0;
  logic         [          2:0] pprot = '0;
  logic                         pready;
  logic         [         31:0] prdata;
  logic                         pslverr;
  global_cfg_t                  global_cfg;
  class_cfg_t                   class_cfg                            [Classes];
  gate_cfg_t                    gate_cfg;
  logic                         config_change;
  list_req_t                    list_req;
  list_rsp_t                    list_rsp;
  gate_status_t                 gate_status;
  logic                         list_change_done = 1'b0;
  link_rate_e                   link_rate = Rate10G;
  logic                         mac_verified = 1'b0;
  logic                         preempt_active = 1'b0;
  cell_count_t                  cells_free = cell_count_t'(NumCells);
  cell_count_t                  cells_held                           [Classes];
  credit_t                      credit                               [Classes];
  drop_event_t                  drop_event = '0;
  drop_event_t                  head_drop = '0;
  drop_event_t                  tx_discard = '0;
  logic         [  Classes-1:0] cqf_overrun = '0;
  logic                         orphan_word = 1'b0;
  class_event_t                 tx_frame = '0;
  logic         [WireWidth-1:0] hold_advance = '0;
  logic         [WireWidth-1:0] release_advance = '0;
  logic                         irq;

  tul_regfile #(
      .Classes(Classes)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .pready_o          (pready),
      .prdata_o          (prdata),
      .pslverr_o         (pslverr),
      .global_cfg_o      (global_cfg),
      .class_cfg_o       (class_cfg),
      .gate_cfg_o        (gate_cfg),
      .config_change_o   (config_change),
      .list_req_o        (list_req),
      .list_rsp_i        (list_rsp),
      .gate_status_i     (gate_status),
      .list_change_done_i(list_change_done),
      .link_rate_i       (link_rate),
      .mac_verified_i    (mac_verified),
      .preempt_active_i  (preempt_active),
      .cells_free_i      (cells_free),
      .cells_held_i      (cells_held),
      .credit_i          (credit),
      .drop_event_i      (drop_event),
      .tx_discard_i      (tx_discard),
      .head_drop_i       (head_drop),
      .cqf_overrun_i     (cqf_overrun),
      .orphan_word_i     (orphan_word),
      .tx_frame_i        (tx_frame),
      .hold_advance_i    (hold_advance),
      .release_advance_i (release_advance),
      .irq_o             (irq)
  );

  function automatic int unsigned pick(int unsigned range);
    return $urandom % range;
  endfunction

  task automatic fail(input string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // STATUS INPUTS
  logic list_locked = 1'b0;

  always_comb begin
    gate_status = '0;
    gate_status.gate_enabled = 1'b1;
    gate_status.config_pending = 1'b1;
    gate_status.list_locked = list_locked;
    gate_status.oper_gate_states = 8'hA5;
    gate_status.oper_list_len = 11'd37;
    gate_status.oper_cycle_time = 32'd250_000;
    gate_status.oper_cycle_ext = 32'd1_234;
    gate_status.oper_base_sec = 48'h1234_5678_9ABC;
    gate_status.oper_base_nsec = 30'd999_999_999;
    gate_status.config_change_time = 64'hFEDC_BA98_7654_3210;
    gate_status.config_change_error = 16'hBEEF;
  end

  // COUNTER EVENTS
  // Events are driven at the falling edge and counted by the model at the rising edge, so a
  // read sampled in its access cycle sees the count before that cycle's events.
  int unsigned model_tx         [Classes];
  int unsigned model_drop       [Classes] [NumFabricDropReasons];
  int unsigned model_orphan = 0;
  int unsigned model_overrun    [Classes];
  int unsigned model_nowindow   [Classes];
  int unsigned model_remainder  [Classes];
  bit          events_on = 1'b0;
  bit          events_flood = 1'b0;  // every source in every cycle, one drop counter only
  drop_reason_e flood_reason = DropLong;
  class_t      flood_class = class_t'(5);

  always @(negedge clk) begin
    if (events_flood) begin
      tx_frame.valid <= 1'b1;
      tx_frame.tclass <= class_t'(pick(Classes));
      drop_event.valid <= 1'b1;
      drop_event.tclass <= flood_class;
      drop_event.reason <= flood_reason;
      orphan_word <= 1'b1;
      head_drop.valid <= 1'b1;
      head_drop.tclass <= class_t'(pick(Classes));
      head_drop.reason <= DropNoWindow;
      tx_discard.valid <= 1'b1;
      tx_discard.tclass <= class_t'(pick(Classes));
      tx_discard.reason <= DropRemainder;
      cqf_overrun <= '1;
    end else if (events_on) begin
      tx_frame.valid <= pick(3) == 0;
      tx_frame.tclass <= class_t'(pick(Classes));
      drop_event.valid <= pick(4) == 0;
      drop_event.tclass <= class_t'(pick(Classes));
      drop_event.reason <= drop_reason_e'(pick(NumFabricDropReasons));
      orphan_word <= pick(5) == 0;
      head_drop.valid <= pick(6) == 0;
      head_drop.tclass <= class_t'(pick(Classes));
      head_drop.reason <= DropNoWindow;
      tx_discard.valid <= pick(6) == 0;
      tx_discard.tclass <= class_t'(pick(Classes));
      tx_discard.reason <= DropRemainder;
      cqf_overrun <= (pick(4) == 0) ? Classes'($urandom) : '0;
    end else begin
      tx_frame.valid <= 1'b0;
      drop_event.valid <= 1'b0;
      orphan_word <= 1'b0;
      head_drop.valid <= 1'b0;
      tx_discard.valid <= 1'b0;
      cqf_overrun <= '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Classes; c++) begin
        model_tx[c] = 0;
        model_overrun[c] = 0;
        model_nowindow[c] = 0;
        model_remainder[c] = 0;
        for (int r = 0; r < NumFabricDropReasons; r++) begin
          model_drop[c][r] = 0;
        end
      end
      model_orphan = 0;
    end else begin
      if (tx_frame.valid) begin
        model_tx[tx_frame.tclass]++;
      end
      if (drop_event.valid) begin
        model_drop[drop_event.tclass][drop_event.reason]++;
      end
      if (orphan_word) begin
        model_orphan++;
      end
      if (head_drop.valid) begin
        model_nowindow[head_drop.tclass]++;
      end
      if (tx_discard.valid) begin
        model_remainder[tx_discard.tclass]++;
      end
      for (int c = 0; c < Classes; c++) begin
        if (cqf_overrun[c]) begin
          model_overrun[c]++;
        end
      end
    end
  end

  int unsigned snap_tx[Classes];
  int unsigned snap_drop[Classes][NumFabricDropReasons];
  int unsigned snap_orphan;
  int unsigned snap_overrun[Classes];
  int unsigned snap_nowindow[Classes];
  int unsigned snap_remainder[Classes];

  task automatic snapshot();
    for (int c = 0; c < Classes; c++) begin
      snap_tx[c] = model_tx[c];
      snap_overrun[c] = model_overrun[c];
      snap_nowindow[c] = model_nowindow[c];
      snap_remainder[c] = model_remainder[c];
      for (int r = 0; r < NumFabricDropReasons; r++) begin
        snap_drop[c][r] = model_drop[c][r];
      end
    end
    snap_orphan = model_orphan;
  endtask

  // GATE LIST RESPONDER
  logic        [31:0] list_mem               [2][ListEntries][2];
  bit                 list_error_next = 1'b0;
  int unsigned        list_requests = 0;
  int unsigned        list_max_delay = 6;

  initial begin
    list_rsp = '0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < ListEntries; i++) begin
        list_mem[b][i][0] = 32'(i * 3 + b);
        list_mem[b][i][1] = 32'(1000 + i + 5000 * b);
      end
    end
    forever begin
      @(negedge clk);
      list_rsp = '0;
      if (rst_n && list_req.valid) begin : respond
        list_req_t   held;
        int unsigned delay;
        bit          refuse;
        held = list_req;
        // the gate engine checks the list lock in the first cycle of the request
        refuse = list_error_next || (held.write && list_locked);
        list_requests++;
        delay = pick(list_max_delay);
        for (int d = 0; d < delay; d++) begin
          @(negedge clk);
          if (list_req !== held) begin
            fail("list_req changed before done");
          end
          if (pready) begin
            fail("pready high while the list request waits");
          end
        end
        list_rsp.done  = 1'b1;
        list_rsp.error = refuse;
        list_rsp.rdata = held.write ? 32'hDEAD_0000 : list_mem[held.oper][held.index][held.word];
        if (held.write && !refuse) begin
          list_mem[held.oper][held.index][held.word] = held.wdata;
        end
        @(negedge clk);
        list_rsp = '0;
        if (list_req.valid) begin
          fail("list_req still valid after done");
        end
      end : respond
    end
  end

  // CONFIG CHANGE PULSES
  int unsigned change_pulses = 0;
  logic        config_change_last = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (config_change) begin
        change_pulses++;
      end
      if (config_change && config_change_last) begin
        fail("config_change_o longer than one cycle");
      end
      config_change_last <= config_change;
    end
  end

  // APB MASTER
  // Signals change at the falling edge and the result is sampled in the access cycle.
  typedef enum int unsigned {
    StartIdle,           // setup phase out of reset
    StartSetupInReset,   // psel held through reset, penable rises as reset ends
    StartAccessInReset,  // psel and penable both high when reset ends
    StartAtResetExit     // setup phase in the first cycle after reset
  } start_e;

  task automatic apb_setup(input bit write, input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'(pick(8));
  endtask

  task automatic reset_cycles(input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("pready_o high in reset");
    end
  endtask

  bit back_to_back = 1'b0;  // next setup phase right after the access cycle

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input start_e start, output logic [31:0] rdata,
                     output logic err, output int unsigned waits);
    @(negedge clk);
    if (start != StartIdle) begin
      rst_n = 1'b0;
      reset_cycles(1 + pick(3));
    end

    case (start)
      StartSetupInReset: begin
        apb_setup(write, addr, data, strb);
        reset_cycles(1 + pick(3));
        rst_n = 1'b1;
      end
      StartAccessInReset: begin
        apb_setup(write, addr, data, strb);
        reset_cycles(1 + pick(2));
        penable = 1'b1;
        reset_cycles(1 + pick(2));
        rst_n = 1'b1;
      end
      StartAtResetExit: begin
        rst_n = 1'b1;
        apb_setup(write, addr, data, strb);
        @(negedge clk);
      end
      default: begin
        apb_setup(write, addr, data, strb);
        @(negedge clk);
      end
    endcase

    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      waits++;
      if (waits > 50) begin
        fail($sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    snapshot();
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (!back_to_back && pick(2) == 0) begin
      repeat (pick(3)) @(posedge clk);
    end
  endtask

  // REGISTER MODEL
  logic               m_preempt_en;
  logic        [ 1:0] m_irq_status;
  logic        [ 1:0] m_irq_enable;
  logic        [15:0] m_error_addr;
  logic        [31:0] m_max_frame;
  logic        [31:0] m_add_frag;
  logic        [31:0] m_cqf;
  logic               m_gate_enabled;
  logic        [31:0] m_admin              [      7];  // 0x44 to 0x5C
  logic        [31:0] m_mode               [Classes];
  logic        [31:0] m_slope              [Classes];
  logic        [31:0] m_limits             [Classes];
  int unsigned        changes_expected = 0;

  function automatic logic [31:0] admin_mask(int unsigned i);
    case (i)
      0: return 32'h0000_00FF;
      1: return 32'h0000_07FF;
      4: return 32'h3FFF_FFFF;
      6: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] admin_reset(int unsigned i);
    case (i)
      0: return 32'h0000_00FF;
      1: return 32'h0000_0001;
      2: return 32'd1_000_000;
      default: return 32'h0;
    endcase
  endfunction

  task automatic model_reset();
    m_preempt_en = 1'b0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_error_addr = '0;
    m_max_frame = 32'd1522;
    m_add_frag = '0;
    m_cqf = '0;
    m_gate_enabled = 1'b0;
    for (int i = 0; i < 7; i++) begin
      m_admin[i] = admin_reset(i);
    end
    for (int c = 0; c < Classes; c++) begin
      m_mode[c]   = '0;
      m_slope[c]  = '0;
      m_limits[c] = 32'(NumCells) << 16;
    end
  endtask

  function automatic int unsigned reserved_sum_except(int unsigned skip);
    int unsigned sum = 0;
    for (int c = 0; c < Classes; c++) begin
      if (c != skip) begin
        sum += m_limits[c][9:0];
      end
    end
    return sum;
  endfunction

  // Address kinds: 0 unmapped, 1 RO, 2 RW plain, 3 list window
  function automatic int kind_of(logic [15:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr >= 16'h4000 && addr <= 16'h7FFC) return 3;
    if (addr <= 16'h0030) begin
      case (addr)
        16'h0004, 16'h000C, 16'h0010, 16'h0018, 16'h001C, 16'h0020: return 2;
        default: return 1;
      endcase
    end
    if (addr >= 16'h0040 && addr <= 16'h0084) return (addr <= 16'h005C) ? 2 : 1;
    if (addr >= 16'h0100 && addr < 16'h0100 + 16'h40 * Classes) begin
      if (addr[5:0] > 6'h38) return 0;
      return (addr[5:0] <= 6'h08) ? 2 : 1;
    end
    return 0;
  endfunction

  function automatic bit write_valid(logic [15:0] addr, logic [31:0] data);
    int unsigned c;
    if (addr >= 16'h0044 && addr <= 16'h005C && list_locked) return 0;
    case (addr)
      16'h0018: return data[11:0] >= 64 && data[11:0] <= 2048;
      16'h0020: return !(data[0] && data[6:4] == data[10:8]);
      16'h0040: return !(data[1] && list_locked);
      16'h0048: return data[10:0] >= 1 && data[10:0] <= 1024;
      16'h004C: return data != 0;
      16'h0054: return data[29:0] < 30'd1_000_000_000;
      default:  ;
    endcase
    if (addr >= 16'h0100 && addr < 16'h0300) begin
      c = (addr - 16'h0100) >> 6;
      if (addr[5:0] == 6'h00) return data[2:0] <= 4;
      if (addr[5:0] == 6'h08) begin
        return data[9:0] <= data[25:16] && data[25:16] <= 512 &&
            reserved_sum_except(c) + data[9:0] <= 512;
      end
    end
    if (addr >= 16'h4000 && addr < 16'h6000) begin
      if (addr[2] == 0) return data[9:8] != 2'd3;
      return data >= 32;
    end
    return 1;
  endfunction

  function automatic logic [31:0] sign_hi(credit_t value);
    return {{24{value[CreditWidth-1]}}, value[CreditWidth-1:32]};
  endfunction

  // Expected read value of a plain register
  function automatic logic [31:0] expected_read(logic [15:0] addr);
    int unsigned c;
    case (addr)
      16'h0000: return 32'h5453_4E31;
      16'h0004: return 32'(m_preempt_en);
      16'h0008:
      return {
        24'h0,
        gate_status.gate_enabled,
        preempt_active,
        2'(link_rate),
        1'b0,
        mac_verified,
        gate_status.list_locked,
        gate_status.config_pending
      };
      16'h000C: return 32'(m_irq_status);
      16'h0010: return 32'(m_irq_enable);
      16'h0014: return 32'(m_error_addr);
      16'h0018: return m_max_frame & 32'hFFF;
      16'h001C: return m_add_frag & 32'h3;
      16'h0020: return m_cqf & 32'h771;
      16'h0024: return 32'(cells_free);
      16'h0028: return 32'(hold_advance);
      16'h002C: return 32'(release_advance);
      16'h0030: return snap_orphan;
      16'h0040: return 32'(m_gate_enabled);
      16'h0060: return 32'(gate_status.oper_gate_states);
      16'h0064: return 32'(gate_status.oper_list_len);
      16'h0068: return gate_status.oper_cycle_time;
      16'h006C: return gate_status.oper_cycle_ext;
      16'h0070: return 32'(gate_status.oper_base_nsec);
      16'h0074: return gate_status.oper_base_sec[31:0];
      16'h0078: return 32'(gate_status.oper_base_sec[47:32]);
      16'h007C: return gate_status.config_change_time[31:0];
      16'h0080: return gate_status.config_change_time[63:32];
      16'h0084: return 32'(gate_status.config_change_error);
      default: ;
    endcase
    if (addr >= 16'h0044 && addr <= 16'h005C) begin
      return m_admin[(addr-16'h0044)>>2] & admin_mask((addr - 16'h0044) >> 2);
    end
    c = (addr - 16'h0100) >> 6;
    case (addr[5:0])
      6'h00:   return m_mode[c] & 32'h17;
      6'h04:   return m_slope[c] & 32'hF_FFFF;
      6'h08:   return m_limits[c] & 32'h03FF_03FF;
      6'h0C:   return 32'(cells_held[c]);
      6'h10:   return credit[c][31:0];
      6'h14:   return sign_hi(credit[c]);
      6'h18:   return snap_tx[c];
      6'h1C:   return snap_drop[c][DropShort];
      6'h20:   return snap_drop[c][DropLong];
      6'h24:   return snap_drop[c][DropKeep];
      6'h28:   return snap_drop[c][DropNoCell];
      6'h2C:   return snap_drop[c][DropAborted];
      6'h30:   return snap_overrun[c];
      6'h34:   return snap_nowindow[c];
      6'h38:   return snap_remainder[c];
      default: return 32'hXXXX_XXXX;
    endcase
  endfunction

  // Model effect of an accepted write
  task automatic model_write(logic [15:0] addr, logic [31:0] data);
    int unsigned c;
    case (addr)
      16'h0004: m_preempt_en = data[0];
      16'h000C: m_irq_status = m_irq_status & ~data[1:0];
      16'h0010: m_irq_enable = data[1:0];
      16'h0018: m_max_frame = data;
      16'h001C: m_add_frag = data;
      16'h0020: m_cqf = data;
      16'h0040: begin
        m_gate_enabled = data[0];
        if (data[1]) changes_expected++;
      end
      default:  ;
    endcase
    if (addr >= 16'h0044 && addr <= 16'h005C) begin
      m_admin[(addr-16'h0044)>>2] = data;
    end
    if (addr >= 16'h0100 && addr < 16'h0300) begin
      c = (addr - 16'h0100) >> 6;
      case (addr[5:0])
        6'h00:   m_mode[c] = data;
        6'h04:   m_slope[c] = data;
        6'h08:   m_limits[c] = data;
        default: ;
      endcase
    end
  endtask

  bit last_refused;

  // One checked access. The expected outcome is worked out before the access.
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, input start_e start = StartIdle);
    int                 kind;
    bit                 refuse;
    logic        [31:0] rdata;
    logic               err;
    logic        [31:0] expect_data;
    logic        [31:0] list_expect;
    bit                 list_fail;
    int unsigned        waits;
    int unsigned        decode_waits;

    // The access completes after the reset, so it sees the reset values
    if (start != StartIdle) begin
      model_reset();
    end
    decode_waits = (start == StartSetupInReset || start == StartAccessInReset) ? 1 : 0;

    kind = kind_of(addr);
    refuse = kind == 0;
    if (write && kind != 0) begin
      refuse = strb != 4'hF || kind == 1 || !write_valid(addr, data);
      if (kind == 3 && addr >= 16'h6000) refuse = 1;
    end
    list_fail = kind == 3 && !refuse && (list_error_next || (write && list_locked));
    if (kind == 3 && !write) begin
      list_expect = list_mem[addr[13]][addr[12:3]][addr[2]];
    end

    last_refused = refuse;
    apb(write, addr, data, strb, start, rdata, err, waits);

    // Wait states
    if ((kind != 3 || refuse) && waits != decode_waits) begin
      fail($sformatf(
           "%s %h: %0d wait states, expected %0d",
           write ? "write" : "read",
           addr,
           waits,
           decode_waits
           ));
    end
    if (kind == 3 && !refuse && waits < decode_waits + 1) begin
      fail($sformatf("list access %h: %0d wait states", addr, waits));
    end

    if (!write && kind != 0 && kind != 3) begin
      expect_data = expected_read(addr);
    end else if (!write && kind == 3) begin
      expect_data = list_expect;
    end

    if (err !== (refuse || list_fail)) begin
      fail($sformatf(
           "%s %h data %h strb %h: pslverr %b, expected %b",
           write ? "write" : "read",
           addr,
           data,
           strb,
           err,
           refuse || list_fail
           ));
    end
    if (refuse || list_fail) begin
      m_irq_status[1] = 1'b1;
      m_error_addr = addr;
    end else if (write && kind != 3) begin
      model_write(addr, data);
    end else if (!write && rdata !== expect_data) begin
      fail($sformatf("read %h: %h, expected %h", addr, rdata, expect_data));
    end
  endtask

  task automatic read_check(input logic [15:0] addr);
    access (1'b0, addr, '0, '0);
  endtask

  task automatic write_check(input logic [15:0] addr, input logic [31:0] data);
    access (1'b1, addr, data, 4'hF);
  endtask

  function automatic logic [15:0] class_addr(int unsigned c, int unsigned offset);
    return 16'(16'h0100 + 16'h40 * c + offset);
  endfunction

  // Every mapped plain address
  logic [15:0] plain_addrs[$];

  task automatic read_all();
    foreach (plain_addrs[i]) begin
      read_check(plain_addrs[i]);
    end
  endtask

  // Register values carried by the configuration outputs
  task automatic check_outputs();
    if (global_cfg.max_frame !== m_max_frame[11:0]
        || global_cfg.add_frag_size !== m_add_frag[1:0]
        || global_cfg.preempt_enable !== m_preempt_en
        || global_cfg.cqf_enable !== m_cqf[0]
        || global_cfg.cqf_odd !== m_cqf[6:4]
        || global_cfg.cqf_even !== m_cqf[10:8]) begin
      fail("global_cfg_o differs from the registers");
    end
    if (gate_cfg.gate_enabled !== m_gate_enabled
        || gate_cfg.admin_gate_states !== m_admin[0][7:0]
        || gate_cfg.admin_list_len !== m_admin[1][10:0]
        || gate_cfg.admin_cycle_time !== m_admin[2]
        || gate_cfg.admin_cycle_ext !== m_admin[3]
        || gate_cfg.admin_base_nsec !== m_admin[4][29:0]
        || gate_cfg.admin_base_sec !== {m_admin[6][15:0], m_admin[5]}) begin
      fail("gate_cfg_o differs from the registers");
    end
    for (int c = 0; c < Classes; c++) begin
      longint unsigned x;
      class_cfg_t cfg;
      x   = m_slope[c][19:0];
      cfg = class_cfg[c];
      if (cfg.mode !== class_mode_e'(m_mode[c][2:0])
          || cfg.preemptable !== m_mode[c][4]
          || cfg.idle_slope !== m_slope[c][19:0]
          || cfg.cells_reserved !== m_limits[c][9:0]
          || cfg.cells_max !== m_limits[c][25:16]) begin
        fail($sformatf("class_cfg_o[%0d] differs from the registers", c));
      end
      // 3.2 port bits per cycle at 1 Gb/s, rounded to nearest
      if (cfg.incr_1g !== incr_t'((x * 32 + 5) / 10)) begin
        fail($sformatf("class %0d 1 Gb/s increment %0d for slope %0d", c, cfg.incr_1g, x));
      end
    end
  endtask

  // RANDOM VALUES THAT ARE MOSTLY VALID
  function automatic logic [31:0] random_data(logic [15:0] addr);
    logic [31:0] data;
    data = $urandom;
    if (pick(4) == 0) return data;
    case (addr)
      16'h0018: data[11:0] = 12'(64 + pick(1985));
      16'h0020: data[10:8] = data[6:4] + 3'd1;
      16'h0040: data[1] = 1'b0;
      16'h0048: data[10:0] = 11'(1 + pick(1024));
      16'h0054: data[29:0] = 30'(pick(1_000_000_000));
      default:  ;
    endcase
    if (addr >= 16'h0100 && addr < 16'h0300) begin
      if (addr[5:0] == 6'h00) data[2:0] = 3'(pick(5));
      if (addr[5:0] == 6'h08) begin
        data[25:16] = 10'(pick(513));
        data[9:0]   = 10'(pick(65));
        if (data[9:0] > data[25:16]) data[9:0] = data[25:16];
      end
    end
    if (addr >= 16'h4000 && addr < 16'h6000) begin
      if (addr[2] == 0) data[9:8] = 2'(pick(3));
      else data = 32 + pick(100000);
    end
    return data;
  endfunction

  logic [15:0] rw_addrs[$];

  // Values on both sides of each range limit
  logic [15:0] boundary_addrs[$] = '{
      16'h0018,
      16'h0018,
      16'h0018,
      16'h0018,
      16'h0048,
      16'h0048,
      16'h0048,
      16'h0048,
      16'h004C,
      16'h004C,
      16'h0054,
      16'h0054,
      16'h0020,
      16'h0020,
      16'h0020,
      16'h4004,
      16'h4004,
      16'h4000,
      16'h4000
  };
  logic [31:0] boundary_data[$] = '{
      32'd63,
      32'd64,
      32'd2048,
      32'd2049,
      32'd0,
      32'd1,
      32'd1024,
      32'd1025,
      32'd0,
      32'd1,
      32'd1_000_000_000,
      32'd999_999_999,
      32'h0000_0331,
      32'h0000_0330,
      32'h0000_0321,
      32'd31,
      32'd32,
      32'h0000_03FF,
      32'h0000_02FF
  };

  // TESTS
  initial begin
    logic        [31:0] rdata;
    logic               err;
    int unsigned        requests_before;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    begin
      int unsigned state;
      state = seed;
      void'($urandom(state));
    end

    for (int c = 0; c < Classes; c++) begin
      cells_held[c] = cell_count_t'(pick(512));
      credit[c] = credit_t'({$urandom, $urandom});
    end

    for (logic [15:0] a = 16'h0000; a <= 16'h0030; a += 4) plain_addrs.push_back(a);
    for (logic [15:0] a = 16'h0040; a <= 16'h0084; a += 4) plain_addrs.push_back(a);
    for (int c = 0; c < Classes; c++) begin
      for (int o = 0; o <= 16'h38; o += 4) plain_addrs.push_back(class_addr(c, o));
    end
    foreach (plain_addrs[i]) begin
      if (kind_of(plain_addrs[i]) == 2) rw_addrs.push_back(plain_addrs[i]);
    end

    // Reset
    model_reset();
    repeat (5) begin
      @(negedge clk);
      if (pready !== 1'b0 || irq !== 1'b0) fail("pready_o or irq_o high in reset");
    end
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (pready !== 1'b1) fail("pready_o low 3 cycles after reset");

    // Reset values
    read_all();
    check_outputs();

    // Every RW register, random values, with counter events running
    events_on = 1'b1;
    for (int n = 0; n < 600; n++) begin
      logic [15:0] addr;
      addr = rw_addrs[pick(rw_addrs.size())];
      write_check(addr, random_data(addr));
      if (pick(3) == 0) begin
        read_check(addr);
      end
      if (pick(4) == 0) begin
        read_check(plain_addrs[pick(plain_addrs.size())]);
      end
    end
    repeat (SlopeLatency) @(posedge clk);
    check_outputs();
    read_all();

    // Partial strobes, read-only and unmapped addresses
    for (int n = 0; n < 200; n++) begin
      logic [15:0] addr;
      addr = plain_addrs[pick(plain_addrs.size())];
      access (1'b1, addr, random_data(addr), 4'(pick(15)));
      addr = 16'($urandom);
      if (addr >= 16'h4000 && addr < 16'h8000) addr[15] = 1'b1;
      access (pick(2) == 1, addr, $urandom, 4'hF);
      read_check(16'h0014);
    end
    for (int c = 0; c < Classes; c++) begin
      read_check(class_addr(c, 16'h3C));
      write_check(class_addr(c, 16'h38), 32'h1);
      write_check(class_addr(c, 16'h3C), 32'h1);
    end
    access (1'b0, 16'h0002, '0, '0);
    write_check(16'h0006, 32'h1);
    read_check(16'h0034);
    read_check(16'h0088);
    read_check(class_addr(Classes, 0));
    check_outputs();

    // Limits of the valid ranges
    foreach (boundary_addrs[i]) begin
      write_check(boundary_addrs[i], boundary_data[i]);
    end
    for (int c = 0; c < Classes; c++) begin
      for (int m = 0; m < 8; m++) begin
        write_check(class_addr(c, 0), 32'(m) | 32'(pick(2)) << 4);
      end
    end
    check_outputs();

    // Cell reservations up to the buffer size
    for (int c = 0; c < Classes; c++) begin
      write_check(class_addr(c, 8), (32'd512 << 16) | 32'd64);
    end
    write_check(class_addr(0, 8), (32'd512 << 16) | 32'd65);
    write_check(class_addr(0, 8), (32'd512 << 16) | 32'd0);
    write_check(class_addr(1, 8), (32'd512 << 16) | 32'd128);
    write_check(class_addr(2, 8), (32'd512 << 16) | 32'd1);
    write_check(class_addr(3, 8), (32'd513 << 16) | 32'd0);
    write_check(class_addr(4, 8), (32'd10 << 16) | 32'd11);
    check_outputs();

    // Idle slope increments, including the extremes
    for (int c = 0; c < Classes; c++) begin
      write_check(class_addr(c, 4), 32'hF_FFFF);
    end
    repeat (SlopeLatency) @(posedge clk);
    check_outputs();
    for (int n = 0; n < 3000; n++) begin
      int unsigned c;
      logic [31:0] x;
      c = pick(Classes);
      x = (pick(4) == 0) ? 32'(pick(16)) : $urandom;
      write_check(class_addr(c, 4), x);
      if (pick(8) == 0) begin
        repeat (SlopeLatency) @(posedge clk);
        check_outputs();
      end
    end
    repeat (SlopeLatency) @(posedge clk);
    check_outputs();

    // Gate list window with wait states
    for (int n = 0; n < 300; n++) begin
      logic [15:0] addr;
      list_max_delay = 1 + pick(8);
      list_error_next = pick(8) == 0;
      addr = 16'h4000 + 16'(pick(4096)) * 4;
      requests_before = list_requests;
      if (pick(2) == 0) begin
        read_check(addr);
      end else begin
        write_check(addr, random_data(addr));
      end
      if (list_requests != requests_before + (last_refused ? 0 : 1)) begin
        fail($sformatf("list access to %h: %0d requests", addr, list_requests - requests_before));
      end
    end
    list_error_next = 1'b0;

    // Refused list writes issue no request
    requests_before = list_requests;
    write_check(16'h4000, 32'h0000_0300);
    write_check(16'h4004, 32'd31);
    write_check(16'h6000, 32'h0000_0001);
    if (list_requests != requests_before) fail("a refused list write reached the gate engine");

    // Config change and the list lock
    changes_expected = 0;
    change_pulses = 0;
    write_check(16'h0040, 32'h3);
    write_check(16'h0040, 32'h2);
    list_locked = 1'b1;
    requests_before = list_requests;
    write_check(16'h0040, 32'h2);
    write_check(16'h0040, 32'h1);
    for (logic [15:0] a = 16'h0044; a <= 16'h005C; a += 4) begin
      write_check(a, random_data(a));
    end
    write_check(16'h4008, 32'h0000_0001);
    write_check(16'h400C, 32'd100);
    read_check(16'h4008);
    read_check(16'h0008);
    list_locked = 1'b0;
    write_check(16'h0044, 32'h0F);
    write_check(16'h0040, 32'h2);
    repeat (3) @(posedge clk);
    if (change_pulses != changes_expected) begin
      fail($sformatf("%0d config_change_o pulses, expected %0d", change_pulses, changes_expected));
    end

    // Lock rising between setup and access refuses the write
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h0050;
    pwdata = 32'h1111;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    list_locked = 1'b1;
    #1;
    if (!pready || !pslverr) fail("admin write completing in the first locked cycle was accepted");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    m_irq_status[1] = 1'b1;
    m_error_addr = 16'h0050;
    list_locked = 1'b0;
    read_check(16'h0050);

    // Lock falling between setup and access lets a list write through
    requests_before = list_requests;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h4010;
    pwdata = 32'd500;
    pstrb = 4'hF;
    list_locked = 1'b1;
    @(posedge clk);
    #1;
    list_locked = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    if (pslverr) fail("list write whose access began after the lock fell was refused");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (list_requests != requests_before + 1) fail("list write after the lock fell made no request");
    if (list_mem[0][2][0] !== 32'd500) fail("list write after the lock fell did not reach the list");
    read_check(16'h4010);

    // Interrupts
    write_check(16'h000C, 32'h3);
    write_check(16'h0010, 32'h3);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high with no status bit set");
    @(negedge clk);
    list_change_done = 1'b1;
    @(negedge clk);
    list_change_done = 1'b0;
    m_irq_status[0]  = 1'b1;
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("irq_o low after LIST_DONE");
    read_check(16'h000C);
    write_check(16'h0010, 32'h2);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq_o high with LIST_DONE masked");
    read_check(16'h0);
    read_check(16'h1234);
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("irq_o low after CONFIG_ERROR");
    write_check(16'h000C, 32'h2);
    read_check(16'h000C);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq_o high after clearing CONFIG_ERROR");

    // Counters read in the cycle of their increment
    for (int n = 0; n < 2000; n++) begin
      int unsigned c;
      c = pick(Classes);
      read_check(class_addr(c, 16'h18 + 4 * pick(9)));
      if (pick(8) == 0) read_check(16'h0030);
    end

    // Every counter source in every cycle, with counter reads back to back. The RAM sweep then
    // gets one cycle in two, which is what the accumulator width is sized for.
    events_on = 1'b0;
    events_flood = 1'b1;
    back_to_back = 1'b1;
    for (int n = 0; n < 1500; n++) begin
      int unsigned c;
      c = pick(Classes);
      case (pick(4))
        0: read_check(class_addr(flood_class, 16'h1C + 4 * flood_reason));
        1: read_check(16'h0030);
        default: read_check(class_addr(c, 16'h18 + 4 * pick(9)));
      endcase
    end
    back_to_back = 1'b0;
    repeat (600) @(posedge clk);
    for (int n = 0; n < 200; n++) begin
      read_check(class_addr(pick(Classes), 16'h18 + 4 * pick(9)));
    end
    events_flood = 1'b0;
    events_on = 1'b1;

    // Status inputs
    link_rate = Rate2G5;
    mac_verified = 1'b1;
    preempt_active = 1'b1;
    cells_free = 10'd77;
    hold_advance = 16'd4321;
    release_advance = 16'd1234;
    for (int c = 0; c < Classes; c++) begin
      credit[c] = (c % 2 == 0) ? -credit_t'(c + 5) : credit_t'(c) << 33;
    end
    read_all();
    events_on = 1'b0;
    repeat (2) @(posedge clk);
    read_all();
    check_outputs();

    // Reset clears the counters and restores the defaults
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    read_all();
    check_outputs();

    // Accesses in progress when reset ends
    access (1'b0, 16'h0000, '0, '0, StartSetupInReset);
    access (1'b1, 16'h0018, 32'd1000, 4'hF, StartSetupInReset);
    read_check(16'h0018);
    access (1'b0, 16'h0000, '0, '0, StartAccessInReset);
    access (1'b1, 16'h0020, 32'h0000_0231, 4'hF, StartAccessInReset);
    read_check(16'h0020);
    access (1'b1, 16'h0008, 32'h1, 4'hF, StartSetupInReset);
    read_check(16'h0014);
    read_check(16'h000C);
    access (1'b0, 16'h0000, '0, '0, StartAtResetExit);
    access (1'b1, 16'h0004, 32'h1, 4'hF, StartAtResetExit);
    read_check(16'h0004);
    access (1'b1, class_addr(3, 4), 32'h0_1234, 4'hF, StartAccessInReset);
    repeat (SlopeLatency) @(posedge clk);
    check_outputs();
    access (1'b0, 16'h4010, '0, '0, StartSetupInReset);
    access (1'b1, 16'h4014, 32'd777, 4'hF, StartAccessInReset);
    read_check(16'h4014);

    events_on = 1'b1;
    for (int n = 0; n < 200; n++) begin
      logic [15:0] addr;
      start_e start;
      bit write;
      int unsigned region;
      start  = start_e'(1 + pick(3));
      write  = pick(2) == 0;
      region = pick(3);
      if (region == 0) addr = plain_addrs[pick(plain_addrs.size())];
      else if (region == 1) addr = rw_addrs[pick(rw_addrs.size())];
      else addr = 16'h4000 + 16'(pick(4096)) * 4;
      list_max_delay = 1 + pick(4);
      access (write, addr, random_data(addr), write ? 4'hF : 4'h0, start);
      if (write && !last_refused) begin
        read_check(addr);
      end
      if (pick(4) == 0) begin
        read_check(plain_addrs[pick(plain_addrs.size())]);
      end
    end
    events_on = 1'b0;
    repeat (SlopeLatency) @(posedge clk);
    check_outputs();
    read_all();

    if (errors == 0) begin
      $display("TEST PASSED seed %0d, %0d cycles", seed, cycle);
    end else begin
      $display("ERROR %0d checks failed", errors);
    end
    $finish;
  end

endmodule
