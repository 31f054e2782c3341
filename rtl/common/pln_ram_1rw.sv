// Single-port RAM with a one-cycle read; arrays over 4,096 bits are built from SRAM macros.
module pln_ram_1rw #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;

  if (Depth * Width > FlopBits) begin : g_macro
    pln_ram_1rw_tiles #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flop
    // A write cycle reads nothing, so rdata holds the last word read.
    pln_ram_flop #(
        .Depth(Depth),
        .Width(Width)
    ) u_flop (
        .clk    (clk),
        .rd_en  (ce && !we),
        .rd_addr(addr),
        .rd_data(rdata),
        .wr_en  (ce && we),
        .wr_addr(addr),
        .wr_mask('1),
        .wr_data(wdata)
    );
  end

endmodule
