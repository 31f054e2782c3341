// Single-port RAM tiled from the ASAP7 macro that wastes the fewest bits.
module pln_ram_1rw_tiles #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 128,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // MACRO CHOICE
  localparam int unsigned NumKinds = 6;
  localparam int unsigned KindDepth[NumKinds] = '{256, 64, 256, 128, 256, 2048};
  localparam int unsigned KindWidth[NumKinds] = '{256, 256, 128, 64, 32, 39};

  // The argument is an elaboration-time index, so its upper bits are unused.
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned tiles(input int unsigned kind);
    return ((Depth + KindDepth[kind] - 1) / KindDepth[kind]) *
        ((Width + KindWidth[kind] - 1) / KindWidth[kind]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (tiles(
              kind
          ) * KindDepth[kind] * KindWidth[kind] < tiles(
              best
          ) * KindDepth[best] * KindWidth[best]) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = best_kind();
  localparam int unsigned TileDepth = KindDepth[Kind];
  localparam int unsigned TileWidth = KindWidth[Kind];
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = (Rows > 1) ? 1 << RowW : 1;
  localparam int unsigned PadWidth = Cols * TileWidth;

  // TILE SELECT
  logic [TileAddrW-1:0] tile_addr;
  logic [     RowW-1:0] row;
  logic [ PadWidth-1:0] pad_wdata;
  logic [ PadWidth-1:0] row_rdata [RowSlots];

  assign tile_addr = TileAddrW'(addr);
  if (Rows > 1) begin : g_rows
    assign row = RowW'(addr >> TileAddrW);
  end else begin : g_one_row
    assign row = '0;
  end
  assign pad_wdata = PadWidth'(wdata);

  // A row count that is not a power of two is padded to a power of two. A
  // padded row copies the row whose index keeps only the bits set in Rows - 1,
  // so the select levels it adds choose between equal rows and drop out.
  if (Rows > 1) begin : g_read_rows
    logic [RowW-1:0] read_row;

    always_ff @(posedge clk) begin
      if (ce && !we) read_row <= row;
    end

    for (genvar r = Rows; r < RowSlots; r++) begin : g_pad
      assign row_rdata[r] = row_rdata[r&(Rows-1)];
    end

    assign rdata = Width'(row_rdata[read_row]);
  end else begin : g_read_one
    assign rdata = Width'(row_rdata[0]);
  end

  // TILES
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic tile_ce;

    assign tile_ce = ce && (row == RowW'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [TileWidth-1:0] tile_wdata;
      logic [TileWidth-1:0] tile_rdata;

      assign tile_wdata = pad_wdata[c*TileWidth+:TileWidth];
      assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

      if (Kind == 0) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
        );
      end else if (Kind == 1) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
        );
      end else if (Kind == 2) begin : g_256x128
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
        );
      end else if (Kind == 3) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
        );
      end else if (Kind == 4) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
        );
      end
    end
  end

endmodule
