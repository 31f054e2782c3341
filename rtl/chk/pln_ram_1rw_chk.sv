// Access rules of pln_ram_1rw.
module pln_ram_1rw_chk #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk,
    input logic             ce,
    input logic             we,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] wdata,
    input logic [Width-1:0] rdata
);

  // The wrapper sees no reset, so checks start once the first two edges have
  // loaded the synchronously reset control of the RAM's owner.
  bit [1:0] settle = '0;

  always @(posedge clk) settle <= {settle[0], 1'b1};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (settle != 2'b11); a_ce_known :
  assert property (!$isunknown(ce));
  a_addr_known :
  assert property (ce |-> !$isunknown({we, addr}));
  a_addr_range :
  assert property (ce |-> 32'(addr) < Depth);

endmodule

bind pln_ram_1rw pln_ram_1rw_chk #(
    .Depth(Depth),
    .Width(Width)
) u_pln_ram_1rw_chk (.*);
