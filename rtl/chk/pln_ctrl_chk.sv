// Sequencing rules of pln_ctrl.
module pln_ctrl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       init_req,
    input logic       run,
    input logic       fetch_en,
    input logic       halt,
    input logic       shutdown,
    input logic       adm_load,
    input logic       abort_req,
    input logic       flush_req,
    input logic [3:0] csts,
    input logic       m_axi_flush_req,
    input logic       m_msix_flush_req
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_init_pulse :
  assert property (init_req |=> !init_req);
  a_adm_pulse :
  assert property (adm_load |=> !adm_load);
  a_flush_pulse :
  assert property (flush_req |=> !flush_req);
  a_fetch_needs_run :
  assert property (fetch_en |-> run && !halt);
  a_run_needs_rdy :
  assert property (run |-> csts[0]);
  a_run_not_halted :
  assert property (run && !csts[1] |-> !halt);
  a_init_halted :
  assert property (init_req |-> halt && !run);
  a_adm_with_run :
  assert property (adm_load |-> run);
  a_abort_halted :
  assert property (abort_req |-> halt);
  a_shutdown_stops_fetch :
  assert property (shutdown |-> !fetch_en);
  a_shutdown_held :
  assert property (shutdown && !halt |=> shutdown);
  a_fatal_stops_fetch :
  assert property (csts[1] |-> !fetch_en);
  a_shst_onehot :
  assert property (!(csts[3] && csts[2]));
  a_peer_flush_first :
  assert property ((m_axi_flush_req || m_msix_flush_req) |-> !run);

endmodule

bind pln_ctrl pln_ctrl_chk u_pln_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_req        (ctrl_if.init_req),
    .run             (ctrl_if.run),
    .fetch_en        (ctrl_if.fetch_en),
    .halt            (ctrl_if.halt),
    .shutdown        (ctrl_if.shutdown),
    .adm_load        (ctrl_if.adm_load),
    .abort_req       (be_if.abort_req),
    .flush_req       (be_if.flush_req),
    .csts            (bar_if.csts),
    .m_axi_flush_req (m_axi_flush_req),
    .m_msix_flush_req(m_msix_flush_req)
);
