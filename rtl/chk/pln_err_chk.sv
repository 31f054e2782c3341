// Entry, completion and handshake rules of pln_err.
module pln_err_chk
  import pln_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clr,
    input logic                 cmd_valid,
    input logic                 cmd_ready,
    input logic                 cmd_aer,
    input logic     [ CtxW-1:0] cmd_ctx,
    input logic     [      3:0] arm_valid,
    input logic                 arm_now,
    input logic     [      3:0] free,
    input logic                 dec_hit_valid,
    input logic     [      1:0] dec_hit_idx,
    input logic                 xfer_hit_valid,
    input logic     [      1:0] xfer_hit_idx,
    input logic                 pass_q,
    input logic     [QIdxW-1:0] pass_held,
    input logic     [      2:0] aer_count,
    input logic                 out_valid,
    input logic                 out_ready,
    input cpl_req_t             out_req,
    input logic                 log_write,
    input logic                 log_valid,
    input logic                 log_slot_ok
);

  localparam int unsigned NumCtx = 1 << CtxW;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr);

  // ENTRIES
  a_arm_room :
  assert property (arm_now |-> free != '0);
  a_armed_bound :
  assert property ($countones(arm_valid) <= 4);
  a_aer_bound :
  assert property (aer_count <= 3'd4);
  a_dec_hit_armed :
  assert property (dec_hit_valid |-> arm_valid[dec_hit_idx]);
  a_xfer_hit_armed :
  assert property (xfer_hit_valid |-> arm_valid[xfer_hit_idx]);
  a_one_hit :
  assert property (!(dec_hit_valid && xfer_hit_valid && (dec_hit_idx == xfer_hit_idx)));
  a_held_counted :
  assert property (pass_q |-> pass_held != '0);

  // HANDSHAKES
  a_cmd_stable :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd_ctx) && $stable(cmd_aer));
  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_req));
  a_out_known :
  assert property (out_valid |-> !$isunknown(out_req));
  a_out_admin :
  assert property (out_valid |-> out_req.sqid == '0);

  // ONE COMPLETION PER COMMAND
  // A context taken by the unit is owned until its completion is accepted,
  // and it is never taken or completed twice.
  logic [NumCtx-1:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      owned <= '0;
    end else begin
      if (cmd_valid && cmd_ready) owned[cmd_ctx] <= 1'b1;
      if (out_valid && out_ready) owned[out_req.ctx] <= 1'b0;
    end
  end

  a_take_once :
  assert property (cmd_valid && cmd_ready |-> !owned[cmd_ctx]);
  a_complete_owned :
  assert property (out_valid && out_ready |-> owned[out_req.ctx]);

  // LOG ROW
  // The row register must follow the count, the count minus 1 modulo 16.
  a_log_slot :
  assert property (log_write |-> log_slot_ok);

  // NO LOG WRITE IN RESET
  // The registers are cleared one edge after rst_n falls.
  a_log_quiet_reset :
  assert property (@(posedge clk) disable iff (1'b0) (!rst_n ##1 !rst_n) |-> !log_write &&
      !log_valid);

endmodule

bind pln_err pln_err_chk u_pln_err_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clr           (clr),
    .cmd_valid     (err_if.cmd_valid),
    .cmd_ready     (err_if.cmd_ready),
    .cmd_aer       (err_if.cmd_aer),
    .cmd_ctx       (err_if.cmd_ctx),
    .arm_valid     (err_if.arm_valid),
    .arm_now       (arm_now),
    .free          (free),
    .dec_hit_valid (err_if.dec_hit_valid),
    .dec_hit_idx   (err_if.dec_hit_idx),
    .xfer_hit_valid(err_if.xfer_hit_valid),
    .xfer_hit_idx  (err_if.xfer_hit_idx),
    .pass_q        (pass_q),
    .pass_held     (row_at(rung, pass_sqid) - row_at(taken, pass_sqid)),
    .aer_count     (aer_count),
    .out_valid     (cpl_if.err_valid),
    .out_ready     (cpl_if.err_ready),
    .out_req       (cpl_if.err_req),
    .log_write     (u_log.wr_en),
    .log_valid     (err_if.log_valid),
    .log_slot_ok   (u_log.wr_slot == u_log.count_next[3:0] - 4'd1)
);
