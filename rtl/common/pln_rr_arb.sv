// Round-robin arbiter; the pointer moves past the winner when the grant is taken.
module pln_rr_arb #(
    parameter  int unsigned Num  = 4,
    localparam int unsigned IdxW = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [ Num-1:0] req,
    input  logic            take,      // the granted request is served this cycle
    output logic [ Num-1:0] gnt,       // one hot, combinational
    output logic [IdxW-1:0] gnt_idx,
    output logic            gnt_valid
);

  logic [Num-1:0] mask;
  logic [Num-1:0] masked_req;
  logic [Num-1:0] masked_gnt;
  logic [Num-1:0] plain_gnt;

  assign masked_req = req & mask;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt  = req & (~req + 1'b1);
  assign gnt        = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign gnt_valid  = (req != '0);

  always_comb begin
    gnt_idx = '0;
    for (int unsigned i = 0; i < Num; i++) begin
      if (gnt[i]) gnt_idx = IdxW'(i);
    end
  end

  // Requests above the last winner go first on the next round.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (take && gnt_valid) begin
      mask <= ~((gnt << 1) - 1'b1);
    end
  end

endmodule
