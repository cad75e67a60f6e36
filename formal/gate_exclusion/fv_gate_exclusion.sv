// Formal harness: a gate reported open stays open for the time left it reports.
module fv_gate_exclusion
  import tul_pkg::*;
  import tul_gate_pkg::*;
(
    input logic clk_i,
    input logic advance_four_i  // free each step: the time advances 4 ns, else 3 ns
);

  `include "tul_assert.svh"

  localparam int unsigned Classes = 4;
  localparam int unsigned Entries = 16;
  localparam int unsigned Latency = 3;  // executor state to its outputs

  // The engine publishes a change time at least the wire time of the longest frame ahead, and a
  // gate is promised open for at most that wire time. Both are scaled down here to keep the
  // trace short: frames of up to FrameNs, change times at least ChangeLeadNs ahead of the start.
  localparam int unsigned FrameNs = 16;
  localparam int unsigned ChangeLeadNs = 48;

  // RESET
  logic [1:0] reset_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) reset_q <= {reset_q[0], 1'b1};
  assign rst_n = reset_q[1];

  // FREE LIST
  // Any list of up to 16 entries that satisfies the compiled form: contiguous offsets ending at
  // the cycle time, and close times that follow from the successor of each entry. The values are
  // registers without reset or initial value that hold themselves, so the solver picks them once.
  logic [NumClasses-1:0]                 rom_gates    [Entries];
  logic                                  rom_hold     [Entries];
  logic [NumClasses-1:0][CloseWidth-1:0] rom_close    [Entries];
  logic [          15:0]                 rom_end      [Entries];
  logic [           4:0]                 effective;
  logic [NumClasses-1:0]                 admin_states;
  logic [           7:0]                 change_after;
  logic [          15:0]                 start_time;

  always_ff @(posedge clk_i) begin
    rom_gates    <= rom_gates;
    rom_hold     <= rom_hold;
    rom_close    <= rom_close;
    rom_end      <= rom_end;
    effective    <= effective;
    admin_states <= admin_states;
    change_after <= change_after;
    start_time   <= start_time;
  end

  list_entry_t rom[Entries];

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      rom[i]              = '0;
      rom[i].gates        = rom_gates[i];
      rom[i].hold         = rom_hold[i];
      rom[i].hold_known   = 1'b1;
      rom[i].close        = rom_close[i];
      rom[i].start_offset = (i == 0) ? '0 : interval_t'(rom_end[i-1]);
      rom[i].end_offset   = interval_t'(rom_end[i]);
      rom[i].last         = 5'(i) == effective - 1'b1;
    end
  end

  function automatic logic [CloseWidth-1:0] close_after(int i, int c);
    int j;
    logic [16:0] sum;
    j   = (5'(i) == effective - 1'b1) ? 0 : i + 1;
    sum = 17'(rom_end[j]) - 17'(rom[j].start_offset) + 17'(rom_close[j][c]);
    if (!rom_gates[j][c]) return '0;
    return (sum > 17'(CloseMax)) ? CloseMax : sum[CloseWidth-1:0];
  endfunction

  always_comb begin
    `TUL_ASSUME(effective >= 5'd1 && effective <= 5'(Entries))
    for (int i = 0; i < Entries; i++) begin
      if (5'(i) < effective) begin
        `TUL_ASSUME(
            rom_end[i] >= ((i == 0) ? 16'd0 : rom_end[i-1]) + 16'(MinIntervalNs) || 5'(i) == effective - 1'b1)
        `TUL_ASSUME(rom_end[i] > ((i == 0) ? 16'd0 : rom_end[i-1]))
        for (int c = 0; c < Classes; c++) begin
          `TUL_ASSUME(rom_close[i][c] == close_after(i, c))
        end
      end
      if (i > 0 && 5'(i) < effective) begin
        `TUL_ASSUME(rom_end[i] > rom_end[i-1])
      end
    end
    `TUL_ASSUME(change_after >= 8'(ChangeLeadNs))
  end

  // LIST RAM, READ DATA ONE CYCLE AFTER THE REQUEST
  logic        ram_req;
  list_addr_t  ram_addr;
  list_entry_t ram_rdata_q;

  always_ff @(posedge clk_i) begin
    if (ram_req) ram_rdata_q <= rom[ram_addr[3:0]];
  end

  // TIME, ADVANCING 3 OR 4 NS PER CYCLE
  time_ns_t  time_q;
  interval_t delta_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      time_q  <= TimeWidth'(start_time);
      delta_q <= '0;
    end else begin
      time_q  <= time_q + (advance_four_i ? 64'd4 : 64'd3);
      delta_q <= advance_four_i ? 32'd4 : 32'd3;
    end
  end

  // CHANGE FROM NO LIST TO THE FREE LIST
  logic     near;
  logic     swap;
  logic     swapped_q;
  logic     swap_ok_q;
  logic     bank_q;
  time_ns_t change_time;

  assign change_time = TimeWidth'(start_time) + TimeWidth'(change_after);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      swapped_q <= 1'b0;
      swap_ok_q <= 1'b0;
      bank_q    <= 1'b0;
    end else begin
      if (near && !swapped_q) swap_ok_q <= 1'b1;
      if (swap) begin
        swapped_q <= 1'b1;
        swap_ok_q <= 1'b0;
        bank_q    <= !bank_q;
      end
    end
  end

  // EXECUTOR
  logic       [Classes-1:0] open;
  time_left_t               time_left[Classes];
  logic                     hold;
  time_left_t               longest_in[NumClasses];  // not watched
  /* verilator lint_off UNUSEDSIGNAL */
  time_left_t               longest_out[Classes];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < NumClasses; c++) longest_in[c] = TimeLeftMax;
  end

  tul_gate_executor #(
      .Classes(Classes)
  ) u_executor (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .time_valid_i    (rst_n),
      .time_i          (time_q),
      .delta_i         (delta_q),
      .step_i          (1'b0),
      .enabled_i       (1'b1),
      .admin_states_i  (admin_states),
      .oper_bank_i     (bank_q),
      .pend_valid_i    (!swapped_q),
      .pend_time_i     (change_time),
      .pend_cycle_i    (interval_t'(rom_end[effective-1'b1])),
      .pend_ext_i      ('0),
      .pend_base_i     (change_time),
      .pend_effective_i(ListLenWidth'(effective)),
      .pend_longest_i  (longest_in),
      .swap_ok_i       (swap_ok_q),
      .install_i       (swap),
      .near_o          (near),
      .swap_o          (swap),
      .req_o           (ram_req),
      .addr_o          (ram_addr),
      .rdata_i         (ram_rdata_q),
      .open_o          (open),
      .time_left_o     (time_left),
      .longest_o       (longest_out),
      .hold_o          (hold)
  );

  function automatic time_ns_t frame_span(time_left_t left);
    return (left > time_left_t'(FrameNs)) ? TimeWidth'(FrameNs) : TimeWidth'(left);
  endfunction

  // HELPER STATE
  // Instant described by the outputs, and per class the instant until which the gate was promised
  // to stay open. Tracking starts once the enable has reached the outputs, because the disabled
  // state reports every gate open.
  time_ns_t       out_time_q[Latency];
  time_ns_t       promise_q [Classes];
  logic     [2:0] settle_q;
  logic           tracking;

  assign tracking = settle_q == 3'd7;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!tracking) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    out_time_q[0] <= time_q;
    for (int i = 1; i < Latency; i++) out_time_q[i] <= out_time_q[i-1];
    if (!rst_n || !tracking) begin
      for (int c = 0; c < Classes; c++) promise_q[c] <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (open[c] && out_time_q[Latency-1] + frame_span(time_left[c]) > promise_q[c]) begin
          promise_q[c] <= out_time_q[Latency-1] + frame_span(time_left[c]);
        end
      end
    end
  end

  // GATE EXCLUSION
  always_ff @(posedge clk_i) begin
    if (rst_n && tracking) begin
      for (int c = 0; c < Classes; c++) begin
        if (out_time_q[Latency-1] < promise_q[c]) begin
          `TUL_PROVE(open[c])
        end
      end
    end
  end

  // The change must happen and the new list must move on within the depth for the proof to mean
  // something.
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      cover (swapped_q && promise_q[0] > out_time_q[Latency-1]);
      cover (swapped_q && u_executor.do_next);
    end
  end

  logic unused_hold;
  assign unused_hold = hold;

endmodule
