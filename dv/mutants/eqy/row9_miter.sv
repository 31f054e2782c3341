// Gold and mutated SQ arbiter side by side for the proof of mutant row 9.
module row9_miter
  import pln_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clr,
    input logic [MaxQ-1:0]      sq_ready,
    input logic [MaxQ-1:0][1:0] sq_prio,
    input logic                 adm_ok,
    input logic                 io_ok,
    input logic                 wrr_en,
    input logic [     7:0]      arb_hpw,
    input logic [     7:0]      arb_mpw,
    input logic [     7:0]      arb_lpw,
    input logic                 take
);

  // OUTPUTS AND STATE OF BOTH COPIES
  logic            gold_pick_valid;
  logic [QidW-1:0] gold_pick_sqid;
  logic            gold_sel_wrr_q;
  logic            gold_sel_reload_q;
  logic [     1:0] gold_sel_cls_q;
  logic            gold_adm_q2;
  logic [     5:0] gold_grp_idx_q;
  logic [     1:0] gold_grp_any_q;
  logic [     5:0] gold_grp_hi_idx_q;
  logic [     1:0] gold_grp_hi_any_q;
  logic [     3:0] gold_last_slot;
  logic [    26:0] gold_credit;
  logic            gold_adm_q;
  logic [     3:0] gold_cls_any_q;
  logic [    31:0] gold_prio_q;
  logic [    15:0] gold_req_q;
  logic            gate_pick_valid;
  logic [QidW-1:0] gate_pick_sqid;
  logic            gate_sel_wrr_q;
  logic            gate_sel_reload_q;
  logic [     1:0] gate_sel_cls_q;
  logic            gate_adm_q2;
  logic [     5:0] gate_grp_idx_q;
  logic [     1:0] gate_grp_any_q;
  logic [     5:0] gate_grp_hi_idx_q;
  logic [     1:0] gate_grp_hi_any_q;
  logic [     3:0] gate_last_slot;
  logic [    26:0] gate_credit;
  logic            gate_adm_q;
  logic [     3:0] gate_cls_any_q;
  logic [    31:0] gate_prio_q;
  logic [    15:0] gate_req_q;

  gold_arb u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (clr),
      .sq_ready    (sq_ready),
      .sq_prio     (sq_prio),
      .adm_ok      (adm_ok),
      .io_ok       (io_ok),
      .wrr_en      (wrr_en),
      .arb_hpw     (arb_hpw),
      .arb_mpw     (arb_mpw),
      .arb_lpw     (arb_lpw),
      .pick_valid  (gold_pick_valid),
      .pick_sqid   (gold_pick_sqid),
      .take        (take),
      .sel_wrr_q   (gold_sel_wrr_q),
      .sel_reload_q(gold_sel_reload_q),
      .sel_cls_q   (gold_sel_cls_q),
      .adm_q2      (gold_adm_q2),
      .grp_idx_q   (gold_grp_idx_q),
      .grp_any_q   (gold_grp_any_q),
      .grp_hi_idx_q(gold_grp_hi_idx_q),
      .grp_hi_any_q(gold_grp_hi_any_q),
      .last_slot   (gold_last_slot),
      .credit      (gold_credit),
      .adm_q       (gold_adm_q),
      .cls_any_q   (gold_cls_any_q),
      .prio_q      (gold_prio_q),
      .req_q       (gold_req_q)
  );

  gate_arb u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (clr),
      .sq_ready    (sq_ready),
      .sq_prio     (sq_prio),
      .adm_ok      (adm_ok),
      .io_ok       (io_ok),
      .wrr_en      (wrr_en),
      .arb_hpw     (arb_hpw),
      .arb_mpw     (arb_mpw),
      .arb_lpw     (arb_lpw),
      .pick_valid  (gate_pick_valid),
      .pick_sqid   (gate_pick_sqid),
      .take        (take),
      .sel_wrr_q   (gate_sel_wrr_q),
      .sel_reload_q(gate_sel_reload_q),
      .sel_cls_q   (gate_sel_cls_q),
      .adm_q2      (gate_adm_q2),
      .grp_idx_q   (gate_grp_idx_q),
      .grp_any_q   (gate_grp_any_q),
      .grp_hi_idx_q(gate_grp_hi_idx_q),
      .grp_hi_any_q(gate_grp_hi_any_q),
      .last_slot   (gate_last_slot),
      .credit      (gate_credit),
      .adm_q       (gate_adm_q),
      .cls_any_q   (gate_cls_any_q),
      .prio_q      (gate_prio_q),
      .req_q       (gate_req_q)
  );

  // Both copies start in reset, as the chip does.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // PORTS
  // pln_fetch reads pick_sqid only while pick_valid is high.
  always_comb begin
    if (started) begin
      assert (gold_pick_valid == gate_pick_valid);
      assert (!gold_pick_valid || (gold_pick_sqid == gate_pick_sqid));
    end
  end

  // STATE
  // Every register matches where it is read. grp_hi_any_q may differ only in
  // the cycle after a reset or clear, when no group has a request and the
  // admin SQ is not offered. The index registers are not reset and count only
  // behind their valid bits.
  always_comb begin
    if (started) begin
      assert (gold_sel_wrr_q == gate_sel_wrr_q);
      assert (gold_sel_reload_q == gate_sel_reload_q);
      assert (!gold_sel_wrr_q || (gold_sel_cls_q == gate_sel_cls_q));
      assert (gold_adm_q2 == gate_adm_q2);
      assert (gold_grp_any_q == gate_grp_any_q);
      for (int g = 0; g < 2; g++) begin
        if (gold_grp_any_q[g]) assert (gold_grp_idx_q[g*3+:3] == gate_grp_idx_q[g*3+:3]);
        if (gold_grp_hi_any_q[g]) assert (gold_grp_hi_idx_q[g*3+:3] == gate_grp_hi_idx_q[g*3+:3]);
      end
      assert (gold_last_slot == gate_last_slot);
      assert (gold_credit == gate_credit);
      assert (gold_adm_q == gate_adm_q);
      assert (gold_cls_any_q == gate_cls_any_q);
      assert (gold_prio_q == gate_prio_q);
      assert (gold_req_q == gate_req_q);
      assert ((gold_grp_hi_any_q == gate_grp_hi_any_q) || (gold_grp_any_q == '0 && !gold_adm_q2));
    end
  end

endmodule
