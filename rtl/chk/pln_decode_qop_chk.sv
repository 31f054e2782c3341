// Ordering rules of pln_decode_qop.
module pln_decode_qop_chk #(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic push,
    input logic push_ready,
    input logic done_valid
);

  localparam int unsigned CntW = $clog2(Depth + 1);

  logic [CntW-1:0] waiting;  // pushed and without a result

  always_ff @(posedge clk) begin
    if (!rst_n || clr) waiting <= '0;
    else waiting <= waiting + CntW'(push && push_ready) - CntW'(done_valid);
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_push_room :
  assert property (push |-> push_ready);
  a_done_pending :
  assert property (done_valid |-> waiting != '0);

endmodule

bind pln_decode_qop pln_decode_qop_chk #(.Depth(Depth)) u_pln_decode_qop_chk (.*);
