// One-read, one-write RAM tiled from the ASAP7 register file macro that wastes the fewest bits.
module pln_ram_1r1w_tiles #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 128,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_mask,
    input  logic [Width-1:0] wr_data
);

  // MACRO CHOICE
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindDepth[NumKinds] = '{128, 64, 32};
  localparam int unsigned KindWidth[NumKinds] = '{64, 64, 46};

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
  logic [TileAddrW-1:0] tile_rd_addr;
  logic [TileAddrW-1:0] tile_wr_addr;
  logic [     RowW-1:0] rd_row;
  logic [     RowW-1:0] wr_row;
  logic [ PadWidth-1:0] pad_wr_data;
  logic [ PadWidth-1:0] pad_wr_mask;
  logic [ PadWidth-1:0] row_rd_data  [RowSlots];

  assign tile_rd_addr = TileAddrW'(rd_addr);
  assign tile_wr_addr = TileAddrW'(wr_addr);
  if (Rows > 1) begin : g_rows
    assign rd_row = RowW'(rd_addr >> TileAddrW);
    assign wr_row = RowW'(wr_addr >> TileAddrW);
  end else begin : g_one_row
    assign rd_row = '0;
    assign wr_row = '0;
  end
  assign pad_wr_data = PadWidth'(wr_data);
  assign pad_wr_mask = PadWidth'(wr_mask);

  // A row count that is not a power of two is padded to a power of two. A
  // padded row copies the row whose index keeps only the bits set in Rows - 1,
  // so the select levels it adds choose between equal rows and drop out.
  if (Rows > 1) begin : g_read_rows
    logic [RowW-1:0] read_row;

    always_ff @(posedge clk) begin
      if (rd_en) read_row <= rd_row;
    end

    for (genvar r = Rows; r < RowSlots; r++) begin : g_pad
      assign row_rd_data[r] = row_rd_data[r&(Rows-1)];
    end

    assign rd_data = Width'(row_rd_data[read_row]);
  end else begin : g_read_one
    assign rd_data = Width'(row_rd_data[0]);
  end

  // TILES
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic tile_rd_en;
    logic tile_wr_en;

    assign tile_rd_en = rd_en && (rd_row == RowW'(r));
    assign tile_wr_en = wr_en && (wr_row == RowW'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [TileWidth-1:0] tile_wr_data;
      logic [TileWidth-1:0] tile_wr_mask;
      logic [TileWidth-1:0] tile_rd_data;

      assign tile_wr_data = pad_wr_data[c*TileWidth+:TileWidth];
      assign tile_wr_mask = pad_wr_mask[c*TileWidth+:TileWidth];
      assign row_rd_data[r][c*TileWidth+:TileWidth] = tile_rd_data;

      if (Kind == 0) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (tile_rd_en),
            .raddr_in (tile_rd_addr),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (tile_wr_en),
            .waddr_in (tile_wr_addr),
            .wmask_in (tile_wr_mask),
            .wdata_in (tile_wr_data)
        );
      end else if (Kind == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (tile_rd_en),
            .raddr_in (tile_rd_addr),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (tile_wr_en),
            .waddr_in (tile_wr_addr),
            .wmask_in (tile_wr_mask),
            .wdata_in (tile_wr_data)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (tile_rd_en),
            .raddr_in (tile_rd_addr),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (tile_wr_en),
            .waddr_in (tile_wr_addr),
            .wmask_in (tile_wr_mask),
            .wdata_in (tile_wr_data)
        );
      end
    end
  end

endmodule
