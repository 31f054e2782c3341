// Host memory AXI4 master: reads for fetch, data and lists, writes for data and CQEs.
module pln_dma
  import pln_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PCIE CONFIGURATION
    input logic [2:0] cfg_mps,
    input logic [2:0] cfg_mrrs,

    // HOST MEMORY, AXI4 MASTER
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,
    output logic [AxiIdW-1:0] m_axi_awid,
    output logic [ AddrW-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    output logic [ DataW-1:0] m_axi_wdata,
    output logic [ StrbW-1:0] m_axi_wstrb,
    output logic              m_axi_wlast,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,
    input  logic [AxiIdW-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    output logic [AxiIdW-1:0] m_axi_arid,
    output logic [ AddrW-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,
    input  logic [AxiIdW-1:0] m_axi_rid,
    input  logic [ DataW-1:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,

    // UNIT INTERFACES
    pln_ctrl_if.dma  ctrl_if,
    pln_dma_if.dma   dma_if,
    pln_stage_if.dma stage_if
);

  localparam logic [2:0] AxSize16 = 3'd4;
  localparam logic [1:0] AxBurstIncr = 2'b01;

  logic init;
  logic halt;

  assign init = ctrl_if.init_req;
  assign halt = ctrl_if.halt;

  // The stream restarts on the request's blk_last, and hw_last is only
  // checked by assertion. Reads and writes do not depend on run.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ctrl_if.run ^ dma_if.hw_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_axi_arsize = AxSize16;
  assign m_axi_arburst = AxBurstIncr;
  assign m_axi_awsize = AxSize16;
  assign m_axi_awburst = AxBurstIncr;

  // READ ISSUE
  logic              alloc_valid;
  logic              alloc_ready;
  logic [AxiIdW-1:0] alloc_id;
  logic [ ChanW-1:0] alloc_sub;
  logic [       3:0] alloc_lo;
  logic [       3:0] alloc_hi;
  logic              alloc_req_last;
  logic              alloc_blk_last;
  logic              alloc_cancel;
  logic              rd_issue_idle;

  pln_dma_rd_issue u_rd_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .init          (init),
      .halt          (halt),
      .cfg_mrrs      (cfg_mrrs),
      .frd_valid     (dma_if.frd_valid),
      .frd_ready     (dma_if.frd_ready),
      .frd_addr      (dma_if.frd_addr),
      .frd_bytes     (dma_if.frd_bytes),
      .frd_sqid      (dma_if.frd_sqid),
      .frd_tag       (dma_if.frd_tag),
      .xrd_valid     (dma_if.xrd_valid),
      .xrd_ready     (dma_if.xrd_ready),
      .xrd_list      (dma_if.xrd_list),
      .xrd_addr      (dma_if.xrd_addr),
      .xrd_bytes     (dma_if.xrd_bytes),
      .xrd_ctx       (dma_if.xrd_ctx),
      .xrd_chan      (dma_if.xrd_chan),
      .xrd_blk_last  (dma_if.xrd_blk_last),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_id      (alloc_id),
      .alloc_sub     (alloc_sub),
      .alloc_lo      (alloc_lo),
      .alloc_hi      (alloc_hi),
      .alloc_req_last(alloc_req_last),
      .alloc_blk_last(alloc_blk_last),
      .alloc_cancel  (alloc_cancel),
      .ar_valid      (m_axi_arvalid),
      .ar_ready      (m_axi_arready),
      .ar_id         (m_axi_arid),
      .ar_addr       (m_axi_araddr),
      .ar_len        (m_axi_arlen),
      .idle          (rd_issue_idle)
  );

  // READ TRACKER
  logic             dv_valid;
  logic             dv_ready;
  logic [ChanW-1:0] dv_chan;
  logic [DataW-1:0] dv_data;
  logic [      3:0] dv_lo;
  logic [      4:0] dv_bytes;
  logic             dv_req_end;
  logic             dv_blk_end;
  logic             dv_err;
  logic             rd_track_idle;
  logic             r_ready;
  logic             b_ready;
  logic             live;

  pln_dma_rd_track u_rd_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .init          (init),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_id      (alloc_id),
      .alloc_sub     (alloc_sub),
      .alloc_lo      (alloc_lo),
      .alloc_hi      (alloc_hi),
      .alloc_req_last(alloc_req_last),
      .alloc_blk_last(alloc_blk_last),
      .alloc_cancel  (alloc_cancel),
      .r_valid       (m_axi_rvalid && live),
      .r_ready       (r_ready),
      .r_id          (m_axi_rid),
      .r_data        (m_axi_rdata),
      .r_resp        (m_axi_rresp),
      .r_last        (m_axi_rlast),
      .frsp_valid    (dma_if.frsp_valid),
      .frsp_ready    (dma_if.frsp_ready),
      .frsp_tag      (dma_if.frsp_tag),
      .frsp_data     (dma_if.frsp_data),
      .frsp_last     (dma_if.frsp_last),
      .frsp_err      (dma_if.frsp_err),
      .lrsp_valid    (dma_if.lrsp_valid),
      .lrsp_ready    (dma_if.lrsp_ready),
      .lrsp_chan     (dma_if.lrsp_chan),
      .lrsp_data     (dma_if.lrsp_data),
      .lrsp_last     (dma_if.lrsp_last),
      .lrsp_err      (dma_if.lrsp_err),
      .dv_valid      (dv_valid),
      .dv_ready      (dv_ready),
      .dv_chan       (dv_chan),
      .dv_data       (dv_data),
      .dv_lo         (dv_lo),
      .dv_bytes      (dv_bytes),
      .dv_req_end    (dv_req_end),
      .dv_blk_end    (dv_blk_end),
      .dv_err        (dv_err),
      .idle          (rd_track_idle)
  );

  // READ REALIGNMENT
  logic rd_align_idle;

  pln_dma_rd_align u_rd_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .ret_valid  (dv_valid),
      .ret_ready  (dv_ready),
      .ret_chan   (dv_chan),
      .ret_data   (dv_data),
      .ret_lo     (dv_lo),
      .ret_bytes  (dv_bytes),
      .ret_req_end(dv_req_end),
      .ret_blk_end(dv_blk_end),
      .ret_err    (dv_err),
      .dw_valid   (stage_if.dw_valid),
      .dw_ready   (stage_if.dw_ready),
      .dw_chan    (stage_if.dw_chan),
      .dw_data    (stage_if.dw_data),
      .dw_last    (stage_if.dw_last),
      .dw_err     (stage_if.dw_err),
      .idle       (rd_align_idle)
  );

  // WRITES
  logic [NumChan-1:0] chan_space;
  logic               cqe_space;
  logic               acc_valid;
  logic [  ChanW-1:0] acc_chan;
  logic [   CtxW-1:0] acc_ctx;
  logic               push_valid;
  logic [  ChanW-1:0] push_chan;
  logic [        5:0] push_bursts;
  logic               cqe_acc_valid;
  logic [   QidW-1:0] cqe_acc_cqid;
  logic               cqe_cancel;
  logic               wr_idle;
  logic               b_idle;

  pln_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (init),
      .halt         (halt),
      .cfg_mps      (cfg_mps),
      .xwr_valid    (dma_if.xwr_valid),
      .xwr_ready    (dma_if.xwr_ready),
      .xwr_addr     (dma_if.xwr_addr),
      .xwr_bytes    (dma_if.xwr_bytes),
      .xwr_ctx      (dma_if.xwr_ctx),
      .xwr_chan     (dma_if.xwr_chan),
      .xwr_blk_last (dma_if.xwr_blk_last),
      .xwr_drop     (dma_if.xwr_drop),
      .hw_valid     (dma_if.hw_valid),
      .hw_ready     (dma_if.hw_ready),
      .hw_data      (dma_if.hw_data),
      .cwr_valid    (dma_if.cwr_valid),
      .cwr_ready    (dma_if.cwr_ready),
      .cwr_addr     (dma_if.cwr_addr),
      .cwr_cqid     (dma_if.cwr_cqid),
      .cwr_cqe      (dma_if.cwr_cqe),
      .chan_space   (chan_space),
      .cqe_space    (cqe_space),
      .acc_valid    (acc_valid),
      .acc_chan     (acc_chan),
      .acc_ctx      (acc_ctx),
      .push_valid   (push_valid),
      .push_chan    (push_chan),
      .push_bursts  (push_bursts),
      .cqe_acc_valid(cqe_acc_valid),
      .cqe_acc_cqid (cqe_acc_cqid),
      .cqe_cancel   (cqe_cancel),
      .aw_valid     (m_axi_awvalid),
      .aw_ready     (m_axi_awready),
      .aw_id        (m_axi_awid),
      .aw_addr      (m_axi_awaddr),
      .aw_len       (m_axi_awlen),
      .w_valid      (m_axi_wvalid),
      .w_ready      (m_axi_wready),
      .w_data       (m_axi_wdata),
      .w_strb       (m_axi_wstrb),
      .w_last       (m_axi_wlast),
      .idle         (wr_idle)
  );

  // WRITE RESPONSES
  pln_dma_b u_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (init),
      .acc_valid    (acc_valid),
      .acc_chan     (acc_chan),
      .acc_ctx      (acc_ctx),
      .push_valid   (push_valid),
      .push_chan    (push_chan),
      .push_bursts  (push_bursts),
      .chan_space   (chan_space),
      .cqe_acc_valid(cqe_acc_valid),
      .cqe_acc_cqid (cqe_acc_cqid),
      .cqe_cancel   (cqe_cancel),
      .cqe_space    (cqe_space),
      .aw_done      (m_axi_awvalid && m_axi_awready),
      .b_valid      (m_axi_bvalid && live),
      .b_ready      (b_ready),
      .b_id         (m_axi_bid),
      .b_resp       (m_axi_bresp),
      .wdone_valid  (dma_if.wdone_valid),
      .wdone_chan   (dma_if.wdone_chan),
      .wdone_err    (dma_if.wdone_err),
      .cdone_valid  (dma_if.cdone_valid),
      .cdone_err    (dma_if.cdone_err),
      .idle         (b_idle)
  );

  // RESPONSE READY
  // No ready while in reset or in its release cycle, as the port rules require.
  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign m_axi_rready = r_ready && live;
  assign m_axi_bready = b_ready && live;

  // IDLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_if.dma_idle <= 1'b1;
    end else begin
      ctrl_if.dma_idle <= rd_issue_idle && rd_track_idle && rd_align_idle && wr_idle && b_idle;
    end
  end

endmodule
