// Two-port RAM wrapper, one read and one write port, on fakeregfile macros or, when small, on flops.
module tul_ram_2p #(
    parameter  int unsigned Depth     = 128,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,  // for the assertions only
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  `include "tul_assert.svh"

  // MACRO SHAPE
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned InstancesMax = 16;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = 7;

  localparam bit UseFlops = (Depth * Width <= FlopBitsMax);

  // LANE PACKING
  // Words of at most half the macro width share a row, one lane per word, written through the
  // macro's bit mask, so no read-modify-write is needed. A read and a write can still meet in one
  // row on different lanes. The read word lies outside the write mask, so it is right whether the
  // macro returns the old or the new row.
  localparam bit Packed = !UseFlops && (2 * Width <= MacroWidth);
  localparam int unsigned Lanes = Packed ? MacroWidth / (2 ** $clog2(Width)) : 1;
  localparam int unsigned LaneWidth = MacroWidth / Lanes;
  localparam int unsigned LaneShift = $clog2(Lanes);  // 0 when unpacked
  localparam int unsigned LaneSelWidth = (Lanes > 1) ? LaneShift : 1;
  localparam int unsigned RowAddrWidth = AddrWidth - LaneShift;

  localparam int unsigned Rows = (Depth + Lanes - 1) / Lanes;
  localparam int unsigned DepthTiles = (Rows + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = WidthTiles * MacroWidth;
  localparam int unsigned BankWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  if (Depth < 2 || Width < 1) begin : g_bad_shape
    $fatal(1, "tul_ram_2p: Depth must be at least 2 and Width at least 1");
  end

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else if (DepthTiles * WidthTiles > InstancesMax) begin : g_too_large
    $fatal(1, "tul_ram_2p: array needs more macros than InstancesMax");

  end else begin : g_macros
    logic [RowAddrWidth-1:0] rd_row;
    logic [RowAddrWidth-1:0] wr_row;
    logic [MacroAddrWidth-1:0] rd_macro_addr;
    logic [MacroAddrWidth-1:0] wr_macro_addr;
    logic [BankWidth-1:0] rd_bank;
    logic [BankWidth-1:0] wr_bank;
    logic [BankWidth-1:0] rd_bank_q;  // bank of the last read
    logic [LaneSelWidth-1:0] rd_lane;
    logic [LaneSelWidth-1:0] wr_lane;
    logic [LaneSelWidth-1:0] rd_lane_q;  // lane of the last read
    logic [PadWidth-1:0] wr_data_pad;
    logic [PadWidth-1:0] wr_mask;
    logic [PadWidth-1:0] bank_rd_data[DepthTiles];
    logic [PadWidth-1:0] rd_data_pad;

    // ADDRESS SPLIT
    assign rd_row = RowAddrWidth'(rd_addr_i >> LaneShift);
    assign wr_row = RowAddrWidth'(wr_addr_i >> LaneShift);

    if (Lanes > 1) begin : g_lane_addr
      assign rd_lane = rd_addr_i[LaneShift-1:0];
      assign wr_lane = wr_addr_i[LaneShift-1:0];
    end else begin : g_no_lane_addr
      assign rd_lane = '0;
      assign wr_lane = '0;
    end

    if (RowAddrWidth > MacroAddrWidth) begin : g_banked
      assign rd_macro_addr = rd_row[MacroAddrWidth-1:0];
      assign wr_macro_addr = wr_row[MacroAddrWidth-1:0];
      assign rd_bank = BankWidth'(rd_row >> MacroAddrWidth);
      assign wr_bank = BankWidth'(wr_row >> MacroAddrWidth);
    end else begin : g_single
      assign rd_macro_addr = MacroAddrWidth'(rd_row);
      assign wr_macro_addr = MacroAddrWidth'(wr_row);
      assign rd_bank = '0;
      assign wr_bank = '0;
    end

    // WRITE DATA AND MASK
    if (Lanes > 1) begin : g_lane_write
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign wr_data_pad[lane*LaneWidth+:LaneWidth] = LaneWidth'(wr_data_i);
        assign wr_mask[lane*LaneWidth+:LaneWidth] =
            (wr_lane == LaneSelWidth'(lane)) ? LaneWidth'({Width{1'b1}}) : '0;
      end
    end else begin : g_whole_write
      assign wr_data_pad = PadWidth'(wr_data_i);
      assign wr_mask = '1;
    end

    // MACRO ARRAY
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      logic rd_select;
      logic wr_select;
      assign rd_select = rd_en_i && (rd_bank == BankWidth'(row));
      assign wr_select = wr_en_i && (wr_bank == BankWidth'(row));

      for (genvar col = 0; col < WidthTiles; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (rd_select),
            .wen_in   (wr_select),
            .raddr_in (rd_macro_addr),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data_pad[col*MacroWidth+:MacroWidth]),
            .wmask_in (wr_mask[col*MacroWidth+:MacroWidth]),
            .rdata_out(bank_rd_data[row][col*MacroWidth+:MacroWidth])
        );
      end
    end

    // READ RETURN
    // The bank and lane registers are not reset because they only steer data that is unknown
    // before the first read.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_bank_q <= rd_bank;
        rd_lane_q <= rd_lane;
      end
    end

    assign rd_data_pad = bank_rd_data[rd_bank_q];

    if (Lanes > 1) begin : g_lane_read
      logic [Width-1:0] lane_rd_data[Lanes];

      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign lane_rd_data[lane] = rd_data_pad[lane*LaneWidth+:Width];
      end

      assign rd_data_o = lane_rd_data[rd_lane_q];

      if (LaneWidth > Width) begin : g_lane_unused
        logic [Lanes*(LaneWidth-Width)-1:0] lane_spare;
        logic unused_lane_spare;
        for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
          assign lane_spare[lane*(LaneWidth-Width)+:LaneWidth-Width] =
              rd_data_pad[lane*LaneWidth+Width+:LaneWidth-Width];
        end
        assign unused_lane_spare = ^lane_spare;
      end

    end else begin : g_whole_read
      assign rd_data_o = rd_data_pad[Width-1:0];

      if (PadWidth > Width) begin : g_pad_unused
        logic unused_pad;
        assign unused_pad = ^rd_data_pad[PadWidth-1:Width];
      end

      logic unused_lane;
      assign unused_lane = ^{rd_lane_q, wr_lane};
    end
  end

  // ASSERTIONS
  `TUL_ASSERT(ReadKnown, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, rst_ni)
  `TUL_ASSERT(WriteKnown, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, rst_ni)
  `TUL_ASSERT(ReadInRange, rd_en_i |-> (32'(rd_addr_i) < Depth), clk_i, rst_ni)
  `TUL_ASSERT(WriteInRange, wr_en_i |-> (32'(wr_addr_i) < Depth), clk_i, rst_ni)
  `TUL_ASSERT_NEVER(ReadWriteSame, rd_en_i && wr_en_i && rd_addr_i == wr_addr_i, clk_i, rst_ni)

endmodule
