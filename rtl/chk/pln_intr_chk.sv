// Message, window and event rules of pln_intr.
module pln_intr_chk
  import pln_pkg::*;
#(
    parameter int unsigned NumVec = 65,
    parameter int unsigned VW = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   fn_open,
    input logic [NumVec-1:0]      vmask,
    input logic [    VW-1:0]      send_vec,
    input logic                   awvalid,
    input logic                   awready,
    input logic [ AddrW-1:0]      awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [      31:0]      wdata,
    input logic                   idle,
    input logic                   win_valid,
    input logic                   win_ready,
    input logic                   win_write,
    input logic                   win_rvalid,
    input logic                   ev_valid,
    input logic [  VecW-1:0]      ev_vec,
    input logic                   take,
    input logic                   walk_active,
    input logic [NumVec-1:0]      agg_on,
    input logic [NumVec-1:0][7:0] agg_age
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // MESSAGE CHANNELS
  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable(awaddr));
  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable(wdata));
  a_aw_aligned :
  assert property (awvalid |-> awaddr[1:0] == 2'b00);
  a_start_deliverable :
  assert property ($rose(awvalid) |-> $past(fn_open) && !vmask[send_vec]);

  // WINDOW
  a_one_read :
  assert property (win_valid && win_ready && !win_write |=> !win_ready [* 2] ##1 win_ready);
  a_read_answered :
  assert property (win_valid && win_ready && !win_write |-> ##2 win_rvalid);
  a_no_walk_access :
  assert property (walk_active |-> !win_ready && !take);

  // EVENTS AND RESET
  a_ev_range :
  assert property (ev_valid |-> ev_vec < VecW'(NumVec));
  a_clear_idle :
  assert property (clear |-> idle);

  // AGGREGATION
  for (genvar v = 0; v < NumVec; v++) begin : g_agg
    a_age_from_zero :
    assert property ($rose(agg_on[v]) |-> agg_age[v] == '0);
  end

endmodule

bind pln_intr pln_intr_chk #(
    .NumVec(NumVec),
    .VW    (VW)
) u_pln_intr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .fn_open    (fn_open),
    .vmask      (vmask),
    .send_vec   (send_vec),
    .awvalid    (m_msix_awvalid),
    .awready    (m_msix_awready),
    .awaddr     (m_msix_awaddr),
    .wvalid     (m_msix_wvalid),
    .wready     (m_msix_wready),
    .wdata      (m_msix_wdata),
    .idle       (ctrl_if.intr_idle),
    .win_valid  (intr_if.win_valid),
    .win_ready  (intr_if.win_ready),
    .win_write  (intr_if.win_write),
    .win_rvalid (intr_if.win_rvalid),
    .ev_valid   (intr_if.ev_valid),
    .ev_vec     (intr_if.ev_vec),
    .take       (take),
    .walk_active(walk_active),
    .agg_on     (agg_on),
    .agg_age    (agg_age)
);
