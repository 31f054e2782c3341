// Fails when a control output of the block is unknown once rst_n has been sampled low.
module tb_xcheck (
    input logic clk,
    input logic rst_n,

    // BAR0
    input logic s_bar_awready,
    input logic s_bar_wready,
    input logic s_bar_bvalid,
    input logic s_bar_arready,
    input logic s_bar_rvalid,

    // HOST MEMORY
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_wlast,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axi_flush_req,

    // MSI-X MESSAGES
    input logic m_msix_awvalid,
    input logic m_msix_wvalid,
    input logic m_msix_bready,
    input logic m_msix_flush_req,

    // BACKEND
    input logic be_desc_valid,
    input logic be_wr_valid,
    input logic be_wr_last,
    input logic be_wr_err,
    input logic be_credit_valid,
    input logic be_rd_ready,
    input logic be_status_ready,
    input logic be_alloc_ready,
    input logic be_abort_req,

    // FIRMWARE MAILBOX
    input logic s_fw_awready,
    input logic s_fw_wready,
    input logic s_fw_bvalid,
    input logic s_fw_arready,
    input logic s_fw_rvalid,
    input logic fw_irq
);

  // Each input but clk and rst_n is the signal of exactly one check below, and
  // every output of pln_top that is not an input here is listed in
  // dv/gls/data_outputs.list. dv/gls/check_outputs.sh fails the run otherwise.
  `define XCHECK_KNOWN(signal) \
  if ($isunknown(signal)) begin \
    unknown = 1; \
    if (unknown_cycles < 4) $error("tb_xcheck: %s is %b at %0t", `"signal`", signal, $time); \
  end

  // Qualifiers of a beat count only while its valid is asserted, like the data.
  `define XCHECK_KNOWN_WITH(valid, signal) \
  if (valid === 1'b1 && $isunknown(signal)) begin \
    unknown = 1; \
    if (unknown_cycles < 4) \
      $error("tb_xcheck: %s is %b with %s at %0t", `"signal`", signal, `"valid`", $time); \
  end

  // CHECK
  // The reset is synchronous, so the outputs are judged from the edge after
  // the first one that samples rst_n low.
  bit reset_sampled = 0;
  int unsigned checked_cycles = 0;
  int unsigned unknown_cycles = 0;

  always @(posedge clk) begin
    bit unknown;
    unknown = 0;
    if (reset_sampled) begin
      checked_cycles++;

      `XCHECK_KNOWN(s_bar_awready)
      `XCHECK_KNOWN(s_bar_wready)
      `XCHECK_KNOWN(s_bar_bvalid)
      `XCHECK_KNOWN(s_bar_arready)
      `XCHECK_KNOWN(s_bar_rvalid)

      `XCHECK_KNOWN(m_axi_awvalid)
      `XCHECK_KNOWN(m_axi_wvalid)
      `XCHECK_KNOWN_WITH(m_axi_wvalid, m_axi_wlast)
      `XCHECK_KNOWN(m_axi_bready)
      `XCHECK_KNOWN(m_axi_arvalid)
      `XCHECK_KNOWN(m_axi_rready)
      `XCHECK_KNOWN(m_axi_flush_req)

      `XCHECK_KNOWN(m_msix_awvalid)
      `XCHECK_KNOWN(m_msix_wvalid)
      `XCHECK_KNOWN(m_msix_bready)
      `XCHECK_KNOWN(m_msix_flush_req)

      `XCHECK_KNOWN(be_desc_valid)
      `XCHECK_KNOWN(be_wr_valid)
      `XCHECK_KNOWN_WITH(be_wr_valid, be_wr_last)
      `XCHECK_KNOWN_WITH(be_wr_valid, be_wr_err)
      `XCHECK_KNOWN(be_credit_valid)
      `XCHECK_KNOWN(be_rd_ready)
      `XCHECK_KNOWN(be_status_ready)
      `XCHECK_KNOWN(be_alloc_ready)
      `XCHECK_KNOWN(be_abort_req)

      `XCHECK_KNOWN(s_fw_awready)
      `XCHECK_KNOWN(s_fw_wready)
      `XCHECK_KNOWN(s_fw_bvalid)
      `XCHECK_KNOWN(s_fw_arready)
      `XCHECK_KNOWN(s_fw_rvalid)
      `XCHECK_KNOWN(fw_irq)

      if (unknown) unknown_cycles++;
    end
    if (rst_n === 1'b0) reset_sampled = 1;
  end

  final begin
    if (!reset_sampled) $error("tb_xcheck: rst_n was never sampled low");
    $display("tb_xcheck: %0d cycles checked, %0d with an unknown control output", checked_cycles,
             unknown_cycles);
    if (unknown_cycles != 0) $error("tb_xcheck: a control output was unknown after reset");
  end

  `undef XCHECK_KNOWN
  `undef XCHECK_KNOWN_WITH

endmodule

bind tb tb_xcheck u_xcheck (.*);
