// Responses after the bridge acknowledged its flush after rst_n.
module pln_dma_flush_chk (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic flush_ack,
    input logic r_take,
    input logic b_take
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // From the acknowledgement to the first init no transaction is open, so any
  // response there is one the bridge should have dropped.
  logic window;  // from rst_n to the first init
  logic acked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window <= 1'b1;
      acked  <= 1'b0;
    end else begin
      if (init) window <= 1'b0;
      if (window && flush_ack) acked <= 1'b1;
    end
  end

  a_no_response_after_flush :
  assert property (window && (acked || flush_ack) |-> !r_take && !b_take);

endmodule

bind pln_top pln_dma_flush_chk u_pln_dma_flush_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init     (ctrl_if.init_req),
    .flush_ack(m_axi_flush_ack),
    .r_take   (m_axi_rvalid && m_axi_rready),
    .b_take   (m_axi_bvalid && m_axi_bready)
);
