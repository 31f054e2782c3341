// Access rules of pln_ram_1r1w.
module pln_ram_1r1w_chk #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk,
    input logic             rd_en,
    input logic [AddrW-1:0] rd_addr,
    input logic [Width-1:0] rd_data,
    input logic             wr_en,
    input logic [AddrW-1:0] wr_addr,
    input logic [Width-1:0] wr_mask,
    input logic [Width-1:0] wr_data
);

  // The wrapper sees no reset, so checks start once the first two edges have
  // loaded the synchronously reset control of the RAM's owner.
  bit [1:0] settle = '0;

  always @(posedge clk) settle <= {settle[0], 1'b1};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (settle != 2'b11); a_en_known :
  assert property (!$isunknown({rd_en, wr_en}));
  a_rd_addr_known :
  assert property (rd_en |-> !$isunknown(rd_addr) && 32'(rd_addr) < Depth);
  a_wr_addr_known :
  assert property (wr_en |-> !$isunknown(wr_addr) && 32'(wr_addr) < Depth);

endmodule

bind pln_ram_1r1w pln_ram_1r1w_chk #(
    .Depth(Depth),
    .Width(Width)
) u_pln_ram_1r1w_chk (.*);
