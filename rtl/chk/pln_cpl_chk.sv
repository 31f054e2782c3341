// Handshake and bookkeeping rules of pln_cpl.
module pln_cpl_chk
  import pln_pkg::*;
#(
    parameter int unsigned NumQ   = 65,
    parameter int unsigned NumCtx = 264
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    run,
    input logic                    halt,
    input logic                    acc_valid,
    input logic [        CtxW-1:0] acc_ctx,
    input logic                    acc_failed,
    input logic                    acc_detail,
    input logic                    post_valid,
    input logic                    post_ready,
    input logic [        QidW-1:0] post_cqid,
    input logic [        QidW-1:0] post_sqid,
    input logic                    post_rsp_valid,
    input logic                    wait_out_valid,
    input logic                    wait_in_ready,
    input logic                    cqe_in_ready,
    input logic                    cwr_valid,
    input logic                    cwr_ready,
    input logic [       AddrW-1:0] cwr_addr,
    input logic                    cqe_valid,
    input logic                    cqe_pop,
    input cqe_t                    cwr_cqe,
    input logic                    write_in_ready,
    input logic                    write_valid,
    input logic                    cdone_valid,
    input logic                    done_in_ready,
    input logic                    rel_valid,
    input logic                    rel_ready,
    input logic [        CtxW-1:0] rel_ctx,
    input logic                    ev_valid,
    input logic                    ev_ready,
    input logic [        VecW-1:0] ev_vec,
    input logic                    retire,
    input logic                    pop_go,
    input logic [        NumQ-1:0] nonempty,
    input logic [        NumQ-1:0] cq_ready,
    input logic                    offer_valid,
    input logic [$clog2(NumQ)-1:0] offer_cq
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // HANDSHAKES
  a_post_stable :
  assert property (post_valid && !post_ready |=> post_valid && $stable(
      post_cqid
  ) && $stable(
      post_sqid
  ));
  a_cwr_stable :
  assert property (cwr_valid && !cwr_ready |=> halt || (cwr_valid && $stable(
      cwr_addr
  ) && $stable(
      cwr_cqe
  )));
  // A shown CQE write may be withdrawn only by halt. Neither end moves it
  // under halt, and the CQE is dropped rather than shown again.
  a_cwr_halt_flush :
  assert property (halt |-> !cwr_valid && !cwr_ready);
  a_cwr_halt_drop :
  assert property (halt && cqe_valid |-> cqe_pop);
  a_rel_stable :
  assert property (rel_valid && !rel_ready |=> rel_valid && $stable(rel_ctx));
  a_ev_stable :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(ev_vec));
  a_post_known :
  assert property (post_valid |-> !$isunknown({post_cqid, post_sqid}));

  // RESERVED ROOM
  a_post_room :
  assert property (post_valid && post_ready |-> wait_in_ready);
  a_rsp_expected :
  assert property (post_rsp_valid |-> wait_out_valid && cqe_in_ready);
  a_cwr_room :
  assert property (cwr_valid |-> write_in_ready);
  a_cdone_expected :
  assert property (cdone_valid |-> write_valid && done_in_ready);
  a_retire_order :
  assert property (retire |-> write_valid);

  // LISTS
  // The list RAMs hold only the contexts of the build, and the lists are read
  // through copies padded past the last CQ.
  a_ctx_bound :
  assert property (acc_valid |-> 32'(acc_ctx) < NumCtx);
  a_offer_bound :
  assert property (offer_valid |-> 32'(offer_cq) < NumQ);
  a_pop_nonempty :
  assert property (pop_go |-> nonempty[offer_cq] && offer_valid && run);
  a_ready_nonempty :
  assert property ((cq_ready & ~nonempty) == '0);

  // ERROR LOG DETAIL
  // DW0 may carry the error log's detail only where the CQE's DW0 would be 0.
  a_detail_failed :
  assert property (acc_valid && acc_detail |-> acc_failed);

endmodule

bind pln_cpl pln_cpl_chk #(
    .NumQ  (NumQ),
    .NumCtx(NumCtx)
) u_pln_cpl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .run           (ctrl_if.run),
    .halt          (ctrl_if.halt),
    .acc_valid     (acc_valid),
    .acc_ctx       (acc_req.ctx),
    .acc_failed    ({acc_req.status.sct, acc_req.status.sc} != '0),
    .acc_detail    (acc_req.dw0_detail),
    .post_valid    (post_valid),
    .post_ready    (queue_if.post_ready),
    .post_cqid     (queue_if.post_cqid),
    .post_sqid     (queue_if.post_sqid),
    .post_rsp_valid(queue_if.post_rsp_valid),
    .wait_out_valid(wait_out_valid),
    .wait_in_ready (wait_in_ready),
    .cqe_in_ready  (cqe_in_ready),
    .cwr_valid     (dma_if.cwr_valid),
    .cwr_ready     (dma_if.cwr_ready),
    .cwr_addr      (dma_if.cwr_addr),
    .cwr_cqe       (dma_if.cwr_cqe),
    .cqe_valid     (cqe_valid),
    .cqe_pop       (cqe_pop),
    .write_in_ready(write_in_ready),
    .write_valid   (write_valid),
    .cdone_valid   (dma_if.cdone_valid),
    .done_in_ready (done_in_ready),
    .rel_valid     (ctx_if.rel_valid),
    .rel_ready     (ctx_if.rel_ready),
    .rel_ctx       (ctx_if.rel_ctx),
    .ev_valid      (intr_if.ev_valid),
    .ev_ready      (intr_if.ev_ready),
    .ev_vec        (intr_if.ev_vec),
    .retire        (retire),
    .pop_go        (pop_go),
    .nonempty      (nonempty),
    .cq_ready      (cq_ready),
    .offer_valid   (offer_valid),
    .offer_cq      (offer_cq)
);
