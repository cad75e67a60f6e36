// APB4 slave of the register file: decode, refusal rules, list window and change strobes.
module tul_regfile_apb
  import tul_pkg::*;
  import tul_regfile_pkg::*;
#(
    parameter  int unsigned Classes           = NumClasses,
    localparam int unsigned CounterEntryWidth = $clog2(counter_entries(Classes))
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic        pready_o,
    output logic        pslverr_o,

    // ACCESS STATE
    output logic access_global_o,
    output logic access_class_o,
    output logic access_list_o,
    output logic [15:0] access_addr_o,
    output logic [31:0] access_wdata_o,  // list read data once a list read is done
    output logic [5:0] access_word_o,
    output class_t access_class_index_o,
    output logic [3:0] access_class_reg_o,
    output logic [CellCountWidth:0] access_reserved_total_o,
    output logic commit_global_o,
    output logic commit_class_o,

    // COUNTER READ
    output logic                         counter_read_o,
    output logic [CounterEntryWidth-1:0] counter_entry_o,

    // CELL RESERVATIONS
    input cell_count_t                    cells_reserved_i[Classes],
    input logic        [CellCountWidth:0] reserved_total_i,

    // GATE LIST WINDOW AND CHANGE
    output list_req_t list_req_o,
    input  list_rsp_t list_rsp_i,
    input  logic      list_locked_i,
    output logic      admin_write_o,
    output logic      config_change_o
);

  `include "tul_assert.svh"

  // VALUES
  localparam logic [31:0] NsecLimit = 32'd1_000_000_000;
  localparam int unsigned ModeLast = 4;
  localparam int unsigned MinFrameBytes = MinFabricBytes + FcsBytes;
  localparam int unsigned OrphanEntry = counter_entries(Classes) - 1;

  // APB PHASES
  logic setup;
  logic late_decode;
  logic decode;
  logic access_done;
  logic access_decoded_q;  // access state holds the decode of the transfer in progress
  logic pready_q;

  // An access phase with no decode behind it has its setup phase in reset. It is decoded in its
  // first access cycle, where pready_q is still low from reset, and answered one cycle later.
  assign setup = psel_i && !penable_i;
  assign late_decode = psel_i && penable_i && !access_decoded_q;
  assign decode = setup || late_decode;
  assign access_done = psel_i && penable_i && pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_decoded_q <= 1'b0;
    end else if (decode) begin
      access_decoded_q <= 1'b1;
    end else if (access_done) begin
      access_decoded_q <= 1'b0;
    end
  end

  // SETUP DECODE
  logic [5:0] setup_word;
  logic [3:0] setup_class_reg;
  logic [3:0] setup_class_slot;
  class_t setup_class;
  logic setup_aligned;
  logic setup_global;
  logic setup_class_block;
  logic setup_list;
  logic setup_lockable;
  logic setup_counter;
  logic setup_error;
  cell_count_t setup_old_reserved;
  logic [CellCountWidth+1:0] setup_reserved_total;

  assign setup_word = paddr_i[7:2];
  assign setup_class_reg = paddr_i[5:2];
  assign setup_class_slot = paddr_i[9:6] - 4'd4;
  assign setup_class = setup_class_slot[ClassWidth-1:0];
  assign setup_aligned = paddr_i[1:0] == 2'b00;
  assign setup_global = setup_aligned && paddr_i[15:8] == 8'h00
      && (setup_word <= WordOrphanWords
          || (setup_word >= WordGateCtrl && setup_word <= WordChangeErrors));
  assign setup_class_block = setup_aligned && paddr_i[15:10] == 6'b000000
      && paddr_i[9:8] != 2'b00 && 32'(setup_class_slot) < Classes
      && setup_class_reg <= ClassDropRemainder;
  assign setup_list = setup_aligned && paddr_i[15:14] == 2'b01;

  // Reserved total if this write were accepted
  always_comb begin
    setup_old_reserved = '0;
    for (int c = 0; c < Classes; c++) begin
      if (setup_class == class_t'(c)) begin
        setup_old_reserved = cells_reserved_i[c];
      end
    end
  end

  assign setup_reserved_total = (CellCountWidth + 2)'(reserved_total_i)
      - (CellCountWidth + 2)'(setup_old_reserved) + (CellCountWidth + 2)'(pwdata_i[9:0]);

  // Writes that the list lock refuses
  assign setup_lockable = pwrite_i && setup_global
      && ((setup_word == WordGateCtrl && pwdata_i[1])
          || (setup_word >= WordAdminGateStates && setup_word <= WordAdminBaseSecHi));

  // Counter words
  assign setup_counter = (setup_class_block && setup_class_reg >= ClassTxFrames)
      || (setup_global && setup_word == WordOrphanWords);

  always_comb begin
    if (setup_global) begin
      counter_entry_o = CounterEntryWidth'(OrphanEntry);
    end else begin
      counter_entry_o = CounterEntryWidth'(32'(setup_class_reg - ClassTxFrames) * Classes
                                           + 32'(setup_class));
    end
  end

  assign counter_read_o = decode && !pwrite_i && setup_counter;

  // Refusal rules
  always_comb begin
    setup_error = 1'b0;

    if (!setup_global && !setup_class_block && !setup_list) begin
      setup_error = 1'b1;
    end else if (pwrite_i) begin
      if (pstrb_i != 4'hF) begin
        setup_error = 1'b1;
      end

      if (setup_global) begin
        case (setup_word)
          WordCtrl, WordIrqStatus, WordIrqEnable, WordAddFragSize: ;
          WordMaxFrame: begin
            if (32'(pwdata_i[11:0]) < MinFrameBytes || 32'(pwdata_i[11:0]) > MaxFrameLimit) begin
              setup_error = 1'b1;
            end
          end
          WordCqfPair: begin
            if (pwdata_i[0] && pwdata_i[6:4] == pwdata_i[10:8]) begin
              setup_error = 1'b1;
            end
          end
          // The list lock is checked in the access phase only, because the release can fall
          // between setup and access.
          WordGateCtrl, WordAdminGateStates, WordAdminCycleExt: ;
          WordAdminBaseSecLo, WordAdminBaseSecHi: ;
          WordAdminListLen: begin
            if (pwdata_i[10:0] == '0 || 32'(pwdata_i[10:0]) > ListEntries) begin
              setup_error = 1'b1;
            end
          end
          WordAdminCycleTime: begin
            if (pwdata_i == '0) begin
              setup_error = 1'b1;
            end
          end
          WordAdminBaseNsec: begin
            if ({2'b00, pwdata_i[29:0]} >= NsecLimit) begin
              setup_error = 1'b1;
            end
          end
          default: setup_error = 1'b1;
        endcase
      end

      if (setup_class_block) begin
        case (setup_class_reg)
          ClassIdleSlope: ;
          ClassMode: begin
            if (32'(pwdata_i[2:0]) > ModeLast) begin
              setup_error = 1'b1;
            end
          end
          ClassCellLimits: begin
            if (pwdata_i[9:0] > pwdata_i[25:16] || 32'(pwdata_i[25:16]) > NumCells
                || 32'(setup_reserved_total) > NumCells) begin
              setup_error = 1'b1;
            end
          end
          default: setup_error = 1'b1;
        endcase
      end

      // Operational entries are read-only. The list lock is checked by the list port in the
      // first access cycle, as for the registers it covers.
      if (setup_list) begin
        if (paddr_i[13]) begin
          setup_error = 1'b1;
        end else if (!paddr_i[2] && pwdata_i[9:8] == 2'd3) begin
          setup_error = 1'b1;
        end else if (paddr_i[2] && pwdata_i < MinIntervalNs) begin
          setup_error = 1'b1;
        end
      end
    end
  end

  // ACCESS STATE
  logic                      access_write_q;
  logic   [            15:0] access_addr_q;
  logic   [            31:0] access_wdata_q;
  logic                      access_global_q;
  logic                      access_class_q;
  logic                      access_list_q;
  logic                      access_error_q;
  logic                      access_lockable_q;
  logic   [             5:0] access_word_q;
  class_t                    access_class_index_q;
  logic   [             3:0] access_class_reg_q;
  logic   [CellCountWidth:0] access_reserved_total_q;
  logic                      list_valid_q;
  logic                      list_read_done;

  // A list read returns its data in the write data register, which a read has no use for.
  assign list_read_done = list_valid_q && list_rsp_i.done && !access_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_write_q <= 1'b0;
      access_addr_q <= '0;
      access_wdata_q <= '0;
      access_global_q <= 1'b0;
      access_class_q <= 1'b0;
      access_list_q <= 1'b0;
      access_error_q <= 1'b0;
      access_lockable_q <= 1'b0;
      access_word_q <= '0;
      access_class_index_q <= '0;
      access_class_reg_q <= '0;
      access_reserved_total_q <= '0;
    end else if (decode) begin
      access_write_q <= pwrite_i;
      access_addr_q <= paddr_i;
      access_wdata_q <= pwdata_i;
      access_global_q <= setup_global;
      access_class_q <= setup_class_block;
      access_list_q <= setup_list;
      access_error_q <= setup_error;
      access_lockable_q <= setup_lockable;
      access_word_q <= setup_word;
      access_class_index_q <= setup_class;
      access_class_reg_q <= setup_class_reg;
      access_reserved_total_q <= setup_reserved_total[CellCountWidth:0];
    end else if (list_read_done) begin
      access_wdata_q <= list_rsp_i.rdata;
    end
  end

  // GATE LIST WINDOW
  // The request fields are the registered access state, which holds still until the access ends.
  logic list_pending_d;
  logic list_error_q;

  assign list_pending_d = (decode && setup_list && !setup_error)
      || (list_valid_q && !list_rsp_i.done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= 1'b0;
      pready_q <= 1'b0;
      list_error_q <= 1'b0;
    end else begin
      pready_q <= !list_pending_d;
      if (decode && setup_list && !setup_error) begin
        list_valid_q <= 1'b1;
      end else if (list_rsp_i.done) begin
        list_valid_q <= 1'b0;
      end
      if (list_valid_q && list_rsp_i.done) begin
        list_error_q <= list_rsp_i.error;
      end
    end
  end

  always_comb begin
    list_req_o.valid = list_valid_q;
    list_req_o.write = access_write_q;
    list_req_o.oper  = access_addr_q[13];
    list_req_o.index = access_addr_q[12:3];
    list_req_o.word  = access_addr_q[2];
    list_req_o.wdata = access_wdata_q;
  end

  // ACCESS COMPLETION
  logic refused;
  logic commit;

  // The lock can start between setup and access. A write that completes in the cycle the swap
  // begins must be refused, so the lock is checked again here.
  assign refused = access_done && (access_error_q || (access_list_q && list_error_q)
                                   || (access_lockable_q && list_locked_i));
  assign commit = access_done && access_write_q && !refused && !access_list_q;

  // LIST CHANGE STROBES
  // The change flow takes a lockable write in its access cycle, because the swap can begin in the
  // next cycle and would then drop it. The strobes come from the registered access state, which
  // marks the access cycle under the APB protocol, to keep the APB inputs off this path.
  logic access_final;
  logic change_write;

  assign access_final = access_decoded_q && pready_q;
  assign change_write = access_final && access_write_q && access_lockable_q && !access_error_q
                     && !list_locked_i;

  // OUTPUTS
  assign pready_o = pready_q;
  assign pslverr_o = refused;
  assign access_global_o = access_global_q;
  assign access_class_o = access_class_q;
  assign access_list_o = access_list_q;
  assign access_addr_o = access_addr_q;
  assign access_wdata_o = access_wdata_q;
  assign access_word_o = access_word_q;
  assign access_class_index_o = access_class_index_q;
  assign access_class_reg_o = access_class_reg_q;
  assign access_reserved_total_o = access_reserved_total_q;
  assign commit_global_o = commit && access_global_q;
  assign commit_class_o = commit && access_class_q;
  assign admin_write_o = change_write && access_word_q != WordGateCtrl;
  assign config_change_o = change_write && access_word_q == WordGateCtrl;

  logic unused_slot;
  assign unused_slot = ^setup_class_slot[3:ClassWidth];

  // ASSERTIONS
  `TUL_ASSERT(ApbSetupThenAccess, setup |=> (psel_i && penable_i && $stable(paddr_i) && $stable
                                  (pwrite_i)), clk_i, rst_ni)
  `TUL_ASSERT(ApbWriteDataStable, (setup && pwrite_i) |=> ($stable(pwdata_i) && $stable(pstrb_i)),
              clk_i, rst_ni)
  `TUL_ASSERT(ApbWaitHolds, (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable
                            (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i)), clk_i, rst_ni)
  `TUL_ASSERT(ListReqHeldUntilDone,
              (list_req_o.valid && !list_rsp_i.done) |=> (list_req_o.valid && $stable(list_req_o)),
              clk_i, rst_ni)
  `TUL_ASSERT(ListDoneOnlyWhenRequested, list_rsp_i.done |-> list_req_o.valid, clk_i, rst_ni)
  `TUL_ASSERT(ListOnlyForListAccess, list_req_o.valid |-> access_list_q, clk_i, rst_ni)
  `TUL_ASSERT(WaitOnlyForList,
              (psel_i && penable_i && !pready_o) |-> (list_req_o.valid || late_decode), clk_i,
              rst_ni)
  `TUL_ASSERT(LateDecodeWaits, late_decode |-> !pready_o, clk_i, rst_ni)
  `TUL_ASSERT(AccessFinalIsAccess, access_final |-> access_done, clk_i, rst_ni)
  `TUL_ASSERT(AccessDoneIsFinal, access_done |-> access_final, clk_i, rst_ni)
  `TUL_ASSERT(ChangeWriteCommits, change_write |-> commit_global_o, clk_i, rst_ni)
  `TUL_ASSERT(ConfigChangeIsPulse, config_change_o |=> !config_change_o, clk_i, rst_ni)

endmodule
