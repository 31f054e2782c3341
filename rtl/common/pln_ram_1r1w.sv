// One-read, one-write RAM with a one-cycle read and a bit write mask; large arrays use register file macros.
// A read of the address written in the same cycle returns the old word.
module pln_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned FlopBits = 4096,  // largest array built from flops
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

  if (Depth * Width > FlopBits) begin : g_macro
    pln_ram_1r1w_tiles #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_mask(wr_mask),
        .wr_data(wr_data)
    );
  end else begin : g_flop
    pln_ram_flop #(
        .Depth(Depth),
        .Width(Width)
    ) u_flop (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_mask(wr_mask),
        .wr_data(wr_data)
    );
  end

endmodule
