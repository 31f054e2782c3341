// Claim, fetch read and entry handshake rules of pln_fetch.
module pln_fetch_chk
  import pln_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic             halt,
    input logic             claim_valid,
    input logic             claim_ready,
    input logic [ QidW-1:0] claim_sqid,
    input logic [      2:0] claim_max,
    input logic             grant_valid,
    input logic [      2:0] grant_n,
    input logic             claim_idle,
    input logic             gq_in_ready,
    input logic             order_in_ready,
    input logic             issue_fire,
    input logic             io_pop,
    input logic             io_avail,
    input logic             adm_pop,
    input logic             adm_avail,
    input logic             frd_valid,
    input logic             frd_ready,
    input logic [AddrW-1:0] frd_addr,
    input logic [ LenW-1:0] frd_bytes,
    input logic [      1:0] frd_tag,
    input logic             frsp_valid,
    input logic [      1:0] frsp_tag,
    input logic [      3:0] tag_busy,
    input logic             head_valid,
    input logic [      1:0] head_tag,
    input logic             ent_valid,
    input logic             ent_ready,
    input logic [ QidW-1:0] ent_sqid,
    input logic [ CtxW-1:0] ent_ctx,
    input sqe_t             ent_sqe,
    input logic             fdone_valid,
    input logic             fdone_ready,
    input logic [ QidW-1:0] fdone_sqid,
    input logic             fdone_moved,
    input logic [      3:0] tag_moved,
    input logic             send
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_claim_stable :
  assert property (claim_valid && !claim_ready |=> claim_valid && $stable(
      claim_sqid
  ) && $stable(
      claim_max
  ));
  a_claim_max :
  assert property (claim_valid |-> claim_max inside {[3'd1 : 3'(MaxBatch)]});
  a_grant_expected :
  assert property (grant_valid |-> !claim_idle);
  a_grant_room :
  assert property (grant_valid |-> gq_in_ready);
  a_order_room :
  assert property (issue_fire |-> order_in_ready);
  a_io_pop_avail :
  assert property (io_pop |-> io_avail);
  a_adm_pop_avail :
  assert property (adm_pop |-> adm_avail);
  // pln_dma takes no request under halt, so a read not yet taken is withdrawn.
  a_frd_stable :
  assert property (frd_valid && !frd_ready |=> halt || (frd_valid && $stable(
      frd_addr
  ) && $stable(
      frd_bytes
  ) && $stable(
      frd_tag
  )));
  a_frd_halt :
  assert property (halt |-> !frd_valid);
  a_frd_free_tag :
  assert property (frd_valid |-> !tag_busy[frd_tag]);
  a_frsp_busy_tag :
  assert property (frsp_valid |-> tag_busy[frsp_tag]);
  a_head_busy_tag :
  assert property (head_valid |-> tag_busy[head_tag]);
  a_ent_stable :
  assert property (ent_valid && !ent_ready |=> ent_valid && $stable(
      ent_sqid
  ) && $stable(
      ent_ctx
  ) && $stable(
      ent_sqe
  ));
  a_ent_known :
  assert property (ent_valid |-> !$isunknown(ent_sqe));
  a_claim_halt :
  assert property (halt && claim_idle |=> !claim_valid);
  a_ent_halt :
  assert property (halt && !ent_valid |=> !ent_valid);
  a_fdone_stable :
  assert property (fdone_valid && !fdone_ready |=> fdone_valid && $stable(fdone_sqid));

  // HEAD BEFORE DECODE
  // pln_fetch keeps one tag for the fdone in pln_queue, so exactly one head
  // update may be pulsed for each fdone taken.
  logic fd_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) fd_wait <= 1'b0;
    else if (fdone_valid && fdone_ready) fd_wait <= 1'b1;
    else if (fdone_moved) fd_wait <= 1'b0;
  end

  a_moved_taken :
  assert property (fdone_moved |-> fd_wait);
  a_one_taken :
  assert property (fdone_valid && fdone_ready |-> !fd_wait);
  a_send_after_move :
  assert property (send && !halt |-> tag_moved[head_tag]);

  c_grant_zero :
  cover property (grant_valid && grant_n == 3'd0);

endmodule

bind pln_fetch pln_fetch_chk u_pln_fetch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clr           (clr),
    .halt          (halt),
    .claim_valid   (queue_if.claim_valid),
    .claim_ready   (queue_if.claim_ready),
    .claim_sqid    (queue_if.claim_sqid),
    .claim_max     (queue_if.claim_max),
    .grant_valid   (queue_if.grant_valid),
    .grant_n       (queue_if.grant_n),
    .claim_idle    (claim_state == CLAIM_IDLE),
    .gq_in_ready   (gq_in_ready),
    .order_in_ready(order_in_ready),
    .issue_fire    (issue_fire),
    .io_pop        (ctx_if.io_pop),
    .io_avail      (ctx_if.io_avail),
    .adm_pop       (ctx_if.adm_pop),
    .adm_avail     (ctx_if.adm_avail),
    .frd_valid     (dma_if.frd_valid),
    .frd_ready     (dma_if.frd_ready),
    .frd_addr      (dma_if.frd_addr),
    .frd_bytes     (dma_if.frd_bytes),
    .frd_tag       (dma_if.frd_tag),
    .frsp_valid    (dma_if.frsp_valid),
    .frsp_tag      (dma_if.frsp_tag),
    .tag_busy      (tag_busy),
    .head_valid    (head_valid),
    .head_tag      (head_tag),
    .ent_valid     (fetch_if.ent_valid),
    .ent_ready     (fetch_if.ent_ready),
    .ent_sqid      (fetch_if.ent_sqid),
    .ent_ctx       (fetch_if.ent_ctx),
    .ent_sqe       (fetch_if.ent_sqe),
    .fdone_valid   (queue_if.fdone_valid),
    .fdone_ready   (queue_if.fdone_ready),
    .fdone_sqid    (queue_if.fdone_sqid),
    .fdone_moved   (queue_if.fdone_moved),
    .tag_moved     (tag_moved),
    .send          (send)
);
