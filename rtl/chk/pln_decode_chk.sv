// Output handshake and ordering rules of pln_decode.
module pln_decode_chk
  import pln_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic                ent_wr_valid,
    input logic                ent_wr_ready,
    input logic     [CtxW-1:0] ent_wr_ctx,
    input sqe_t                ent_wr_sqe,
    input logic     [QidW-1:0] ent_sqid,
    input logic                arm_valid,
    input logic                arm_ready,
    input ctx_ev_t             arm,
    input logic                io_push,
    input logic                be_in_ready,
    input logic                xf_in_ready,
    input logic                xf_push,
    input logic                be_valid,
    input logic                be_ready,
    input be_desc_t            be_cmd,
    input logic                xfer_valid,
    input logic                xfer_ready,
    input logic                qop_valid,
    input logic                qop_ready,
    input qop_req_t            qop,
    input logic                fwd_valid,
    input logic                fwd_ready,
    input logic                ivc_valid,
    input logic                ivc_ready,
    input logic                dec_valid,
    input logic                dec_ready,
    input cpl_req_t            dec_req
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_ent_wr_stable :
  assert property (ent_wr_valid && !ent_wr_ready |=> ent_wr_valid);
  a_arm_stable :
  assert property (arm_valid && !arm_ready |=> arm_valid && $stable(arm));
  a_arm_kind :
  assert property (arm_valid |-> arm.kind == CTX_EV_ARM);
  a_be_room :
  assert property (io_push |-> be_in_ready);
  a_xfer_room :
  assert property (xf_push |-> xf_in_ready);
  a_be_stable :
  assert property (be_valid && !be_ready |=> be_valid && $stable(be_cmd));
  a_xfer_stable :
  assert property (xfer_valid && !xfer_ready |=> xfer_valid);
  a_qop_stable :
  assert property (qop_valid && !qop_ready |=> qop_valid && $stable(qop));
  a_fwd_stable :
  assert property (fwd_valid && !fwd_ready |=> fwd_valid);
  a_ivc_stable :
  assert property (ivc_valid && !ivc_ready |=> ivc_valid);
  a_dec_stable :
  assert property (dec_valid && !dec_ready |=> dec_valid && $stable(dec_req));
  a_dec_known :
  assert property (dec_valid |-> !$isunknown(dec_req));

  // DESCRIPTOR FIELDS
  a_desc_pif :
  assert property (be_valid |-> be_cmd.pif inside {PifGuard16, PifGuard64});
  a_desc_guard16 :
  assert property (be_valid && be_cmd.pif != PifGuard64 |->
      be_cmd.sts == '0 && be_cmd.tags.srtag[SrTagW-1:32] == '0);
  a_desc_sts :
  assert property (be_valid && be_cmd.pif == PifGuard64 |-> 32'(be_cmd.sts) <= MaxSts);
  a_desc_flush :
  assert property (be_valid && be_cmd.op == BE_OP_FLUSH |->
      be_cmd.pif == PifGuard16 && be_cmd.sts == '0 && be_cmd.tags == '0);

  // DATASET MANAGEMENT
  // Each context is marked at its entry write, which comes before any arm
  // of the command it holds.
  localparam int unsigned NumCtx = 1 << CtxW;

  logic                  ent_dsm;
  logic     [NumCtx-1:0] dsm_keep;  // AD clear, completes in decode
  logic     [NumCtx-1:0] dsm_dealloc;  // AD set
  be_desc_t              dealloc_desc;

  assign ent_dsm = (ent_sqid != '0) && (ent_wr_sqe.opc == OPC_NVM_DSM);

  always_ff @(posedge clk) begin
    if (ent_wr_valid && ent_wr_ready) begin
      dsm_keep[ent_wr_ctx]    <= ent_dsm && !ent_wr_sqe.cdw11[DsmAdBit];
      dsm_dealloc[ent_wr_ctx] <= ent_dsm && ent_wr_sqe.cdw11[DsmAdBit];
    end
  end

  always_comb begin
    dealloc_desc                 = '0;
    dealloc_desc.op              = be_cmd.op;
    dealloc_desc.tag             = be_cmd.tag;
    dealloc_desc.ns              = be_cmd.ns;
    dealloc_desc.nlb[DsmNrW-1:0] = be_cmd.nlb[DsmNrW-1:0];
  end

  a_desc_dealloc :
  assert property (be_valid && be_cmd.op == BE_OP_DEALLOCATE |-> be_cmd == dealloc_desc);
  a_dealloc_op :
  assert property (be_valid |-> (be_cmd.op == BE_OP_DEALLOCATE) == dsm_dealloc[be_cmd.tag]);
  a_dsm_keep :
  assert property (io_push |-> !dsm_keep[arm.ctx]);

endmodule

bind pln_decode pln_decode_chk u_pln_decode_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clr         (clr),
    .ent_wr_valid(ctx_if.ent_wr_valid),
    .ent_wr_ready(ctx_if.ent_wr_ready),
    .ent_wr_ctx  (ctx_if.ent_wr_ctx),
    .ent_wr_sqe  (ctx_if.ent_wr_sqe),
    .ent_sqid    (s1_sqid),
    .arm_valid   (ctx_if.arm_valid),
    .arm_ready   (ctx_if.arm_ready),
    .arm         (ctx_if.arm),
    .io_push     (io_push),
    .be_in_ready (be_in_ready),
    .xf_in_ready (xf_in_ready),
    .xf_push     (io_push && s4_cmd.data),
    .be_valid    (be_if.cmd_valid),
    .be_ready    (be_if.cmd_ready),
    .be_cmd      (be_if.cmd),
    .xfer_valid  (xfer_if.cmd_valid),
    .xfer_ready  (xfer_if.cmd_ready),
    .qop_valid   (queue_if.qop_valid),
    .qop_ready   (queue_if.qop_ready),
    .qop         (queue_if.qop),
    .fwd_valid   (mbox_if.fwd_valid),
    .fwd_ready   (mbox_if.fwd_ready),
    .ivc_valid   (intr_if.ivc_valid),
    .ivc_ready   (intr_if.ivc_ready),
    .dec_valid   (cpl_if.dec_valid),
    .dec_ready   (cpl_if.dec_ready),
    .dec_req     (cpl_if.dec_req)
);
