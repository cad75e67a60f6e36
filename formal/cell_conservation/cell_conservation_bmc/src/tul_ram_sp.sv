// Single-port RAM wrapper that maps an array onto fakeram7 macros or, when small, onto flops.
module tul_ram_sp #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  `include "tul_assert.svh"

  // MACRO CATALOGUE
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned InstancesMax = 32;
  localparam int unsigned Kinds = 4;

  // Each instance is charged 4,096 bits of periphery, so a few large macros win over many small ones.
  localparam int unsigned InstanceCost = 4096;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 2048;
      2: return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 39;
      2: return 32;
      default: return 21;
    endcase
  endfunction

  function automatic int unsigned macro_addr_width(int unsigned kind);
    case (kind)
      0: return 8;
      1: return 11;
      2: return 8;
      default: return 6;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned kind);
    return ((Depth + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((Width + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    int unsigned best_cost;
    best = 0;
    best_cost = 0;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      int unsigned cost;
      cost = tiles(kind) * (macro_depth(kind) * macro_width(kind) + InstanceCost);
      if (kind == 0 || cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit UseFlops = (Depth * Width <= FlopBitsMax);
  localparam int unsigned Kind = best_kind();
  localparam int unsigned MacroDepth = macro_depth(Kind);
  localparam int unsigned MacroWidth = macro_width(Kind);
  localparam int unsigned MacroAddrWidth = macro_addr_width(Kind);
  localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = WidthTiles * MacroWidth;
  localparam int unsigned BankWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  if (Depth < 2 || Width < 1) begin : g_bad_shape
    $fatal(1, "tul_ram_sp: Depth must be at least 2 and Width at least 1");
  end

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else if (DepthTiles * WidthTiles > InstancesMax) begin : g_too_large
    $fatal(1, "tul_ram_sp: array needs more macros than InstancesMax");

  end else begin : g_macros
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [BankWidth-1:0] bank;
    logic [BankWidth-1:0] bank_q;  // bank of the last read
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] bank_rdata[DepthTiles];
    logic [PadWidth-1:0] rdata_pad;

    // ADDRESS SPLIT
    if (AddrWidth > MacroAddrWidth) begin : g_banked
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign bank = BankWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_single
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign bank = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    // MACRO ARRAY
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      logic select;
      assign select = req_i && (bank == BankWidth'(row));

      for (genvar col = 0; col < WidthTiles; col++) begin : g_col
        logic [MacroWidth-1:0] rd;
        logic [MacroWidth-1:0] wd;

        assign wd = wdata_pad[col*MacroWidth+:MacroWidth];
        assign bank_rdata[row][col*MacroWidth+:MacroWidth] = rd;

        if (Kind == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == 1) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

    // READ RETURN
    // The bank register is not reset because it only steers data that is unknown before the first read.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        bank_q <= bank;
      end
    end

    assign rdata_pad = bank_rdata[bank_q];
    assign rdata_o   = rdata_pad[Width-1:0];

    if (PadWidth > Width) begin : g_pad_unused
      logic unused_pad;
      assign unused_pad = ^rdata_pad[PadWidth-1:Width];
    end
  end

  // ASSERTIONS
  `TUL_ASSERT(AccessKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `TUL_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
