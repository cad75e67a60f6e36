// Shares the list RAM port between the executor, the APB list window and the compiler.
module tul_gate_ram_arb
  import tul_pkg::*;
  import tul_gate_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BANKS
    input logic oper_bank_i,   // physical bank of the operational list
    input logic list_locked_i,

    // APB WINDOW
    input  list_req_t list_req_i,
    output list_rsp_t list_rsp_o,
    output logic      admin_write_o, // accepted admin write, cancels a pending change

    // EXECUTOR, READ ONLY, TOP PRIORITY
    input logic       exec_req_i,
    input list_addr_t exec_addr_i,

    // COMPILER AND COPY-BACK
    input  logic        comp_req_i,
    input  logic        comp_we_i,
    input  list_addr_t  comp_addr_i,
    input  list_entry_t comp_wdata_i,
    output logic        comp_gnt_o,

    // READ DATA, VALID THE CYCLE AFTER A GRANTED READ
    output list_entry_t rdata_o
);

  `include "tul_assert.svh"

  typedef enum logic [2:0] {
    WinIdle,
    WinRead,
    WinData,
    WinWrite,
    WinDone,
    WinRest
  } win_state_e;

  // WINDOW
  win_state_e  win_state_q;
  win_state_e  win_state_d;
  list_rsp_t   rsp_q;
  list_rsp_t   rsp_d;
  list_entry_t merge_q;
  list_entry_t merge_d;
  list_addr_t  win_addr;
  logic        win_req;
  logic        win_we;
  logic        win_gnt;
  logic        bad_write;
  logic        admin_write;

  assign win_addr = {list_req_i.oper ? oper_bank_i : !oper_bank_i, list_req_i.index};
  assign bad_write = list_req_i.oper || list_locked_i
                  || (list_req_i.word && list_req_i.wdata < MinIntervalNs)
                  || (!list_req_i.word && list_req_i.wdata[9:8] == 2'd3);

  always_comb begin
    win_state_d = win_state_q;
    rsp_d       = '0;
    merge_d     = merge_q;
    win_req     = 1'b0;
    win_we      = 1'b0;
    admin_write = 1'b0;

    unique case (win_state_q)
      WinIdle: begin
        if (list_req_i.valid) begin
          if (list_req_i.write && bad_write) begin
            rsp_d.done  = 1'b1;
            rsp_d.error = 1'b1;
            win_state_d = WinRest;
          end else begin
            admin_write = list_req_i.write;
            win_state_d = WinRead;
          end
        end
      end

      WinRead: begin
        win_req = 1'b1;
        if (win_gnt) begin
          win_state_d = WinData;
        end
      end

      WinData: begin
        merge_d = rdata_o;
        if (list_req_i.write) begin
          if (list_req_i.word) begin
            merge_d.interval = list_req_i.wdata;
          end else begin
            merge_d.gates = list_req_i.wdata[NumClasses-1:0];
            merge_d.op    = gate_op_e'(list_req_i.wdata[9:8]);
          end
          win_state_d = WinWrite;
        end else begin
          rsp_d.done  = 1'b1;
          rsp_d.rdata = list_req_i.word ? rdata_o.interval : {22'd0, rdata_o.op, rdata_o.gates};
          win_state_d = WinRest;
        end
      end

      WinWrite: begin
        win_req = 1'b1;
        win_we  = 1'b1;
        if (win_gnt) begin
          win_state_d = WinDone;
        end
      end

      WinDone: begin
        rsp_d.done  = 1'b1;
        win_state_d = WinRest;
      end

      // The request is still valid in the cycle the response is seen, so it is not sampled.
      WinRest: begin
        win_state_d = WinIdle;
      end

      default: begin
        win_state_d = WinIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WinIdle;
      rsp_q       <= '0;
      merge_q     <= '0;
    end else begin
      win_state_q <= win_state_d;
      rsp_q       <= rsp_d;
      merge_q     <= merge_d;
    end
  end

  assign list_rsp_o    = rsp_q;
  assign admin_write_o = admin_write;

  // PORT ARBITER
  logic        ram_req;
  logic        ram_we;
  list_addr_t  ram_addr;
  list_entry_t ram_wdata;

  logic        copy_first;

  // The copy-back runs only while the list is locked and goes ahead of window reads then, so that
  // it always ends before the lock is released.
  assign copy_first = list_locked_i && comp_req_i;
  assign win_gnt    = win_req && !exec_req_i && !copy_first;
  assign comp_gnt_o = comp_req_i && !exec_req_i && (!win_req || copy_first);

  always_comb begin
    ram_req   = exec_req_i || win_req || comp_req_i;
    ram_we    = 1'b0;
    ram_addr  = exec_addr_i;
    ram_wdata = comp_wdata_i;
    if (!exec_req_i) begin
      if (win_req && !copy_first) begin
        ram_we    = win_we;
        ram_addr  = win_addr;
        ram_wdata = merge_q;
      end else begin
        ram_we   = comp_we_i;
        ram_addr = comp_addr_i;
      end
    end
  end

  // LIST RAM
  logic [ListWidth-1:0] ram_rdata;

  tul_ram_sp #(
      .Depth(ListDepth),
      .Width(ListWidth)
  ) u_list_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign rdata_o = list_entry_t'(ram_rdata);

  // ASSERTIONS
  `TUL_ASSERT_NEVER(one_grant, win_gnt && comp_gnt_o, clk_i, rst_ni)
  `TUL_ASSERT(window_held,
              (win_state_q inside {WinRead, WinData, WinWrite, WinDone}) |-> list_req_i.valid,
              clk_i, rst_ni)
  `TUL_ASSERT(rsp_one_cycle, rsp_q.done |=> !rsp_q.done, clk_i, rst_ni)

endmodule
