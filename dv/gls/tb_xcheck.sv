// Fails when a control output of the block is unknown once rst_n has been sampled low.
module tb_xcheck (
    input logic clk,
    input logic rst_n,
    input logic s_bar_awready,
    input logic s_bar_wready,
    input logic s_bar_bvalid,
    input logic s_bar_arready,
    input logic s_bar_rvalid,
    input logic s_fw_awready,
    input logic s_fw_wready,
    input logic s_fw_bvalid,
    input logic s_fw_arready,
    input logic s_fw_rvalid,
    input logic fw_irq,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_wlast,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axi_flush_req,
    input logic m_msix_awvalid,
    input logic m_msix_wvalid,
    input logic m_msix_bready,
    input logic m_msix_flush_req,
    input logic be_desc_valid,
    input logic be_wr_valid,
    input logic be_wr_last,
    input logic be_wr_err,
    input logic be_credit_valid,
    input logic be_rd_ready,
    input logic be_status_ready,
    input logic be_abort_req
);

  localparam int unsigned NumControl = 27;

  // CONTROL OUTPUTS
  logic [NumControl-1:0] control;
  assign control = {
    s_bar_awready,
    s_bar_wready,
    s_bar_bvalid,
    s_bar_arready,
    s_bar_rvalid,
    s_fw_awready,
    s_fw_wready,
    s_fw_bvalid,
    s_fw_arready,
    s_fw_rvalid,
    fw_irq,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_flush_req,
    m_msix_awvalid,
    m_msix_wvalid,
    m_msix_bready,
    m_msix_flush_req,
    be_desc_valid,
    be_wr_valid,
    be_credit_valid,
    be_rd_ready,
    be_status_ready,
    be_abort_req
  };

  string names[NumControl] = '{
      "s_bar_awready",
      "s_bar_wready",
      "s_bar_bvalid",
      "s_bar_arready",
      "s_bar_rvalid",
      "s_fw_awready",
      "s_fw_wready",
      "s_fw_bvalid",
      "s_fw_arready",
      "s_fw_rvalid",
      "fw_irq",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "m_axi_flush_req",
      "m_msix_awvalid",
      "m_msix_wvalid",
      "m_msix_bready",
      "m_msix_flush_req",
      "be_desc_valid",
      "be_wr_valid",
      "be_credit_valid",
      "be_rd_ready",
      "be_status_ready",
      "be_abort_req"
  };

  // CHECK
  // The reset is synchronous, so the outputs are judged from the edge after
  // the first one that samples rst_n low.
  bit reset_sampled = 0;
  int unsigned checked_cycles = 0;
  int unsigned unknown_cycles = 0;

  always @(posedge clk) begin
    bit unknown;
    if (reset_sampled) begin
      checked_cycles++;
      unknown = $isunknown(control);
      if (unknown && unknown_cycles < 4) begin
        for (int i = 0; i < NumControl; i++) begin
          if ($isunknown(control[NumControl-1-i])) begin
            $error("tb_xcheck: %s is %b at %0t", names[i], control[NumControl-1-i], $time);
          end
        end
      end

      // Qualifiers of a beat count only while its valid is asserted, like the data.
      if (m_axi_wvalid === 1'b1 && $isunknown(m_axi_wlast)) begin
        unknown = 1;
        $error("tb_xcheck: m_axi_wlast is %b with m_axi_wvalid at %0t", m_axi_wlast, $time);
      end
      if (be_wr_valid === 1'b1 && $isunknown({be_wr_last, be_wr_err})) begin
        unknown = 1;
        $error("tb_xcheck: be_wr_last and be_wr_err are %b with be_wr_valid at %0t", {
               be_wr_last, be_wr_err}, $time);
      end
      if (unknown) unknown_cycles++;
    end
    if (rst_n === 1'b0) reset_sampled = 1;
  end

  final begin
    if (!reset_sampled) $error("tb_xcheck: rst_n was never sampled low");
    $display("tb_xcheck: %0d cycles checked, %0d with an unknown control output", checked_cycles,
             unknown_cycles);
  end

endmodule

bind tb tb_xcheck u_xcheck (.*);
