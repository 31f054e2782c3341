// Doorbell and window rules of pln_bar.
module pln_bar_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        db_valid,
    input logic        db_ready,
    input logic [ 6:0] db_qid,
    input logic        db_cq,
    input logic [15:0] db_value,
    input logic        win_valid,
    input logic        win_ready,
    input logic        win_write,
    input logic [12:0] win_addr,
    input logic [31:0] win_wdata,
    input logic [ 3:0] win_wstrb
);

  default clocking cb @(posedge clk);
  endclocking

  // DOORBELLS AND WINDOW
  a_db_hold :
  assert property (disable iff (!rst_n) db_valid && !db_ready |=> db_valid && $stable(
      {db_qid, db_cq, db_value}
  ));
  a_win_hold :
  assert property (disable iff (!rst_n) win_valid && !win_ready |=> win_valid && $stable(
      {win_write, win_addr, win_wdata, win_wstrb}
  ));
  a_win_read_strobe :
  assert property (disable iff (!rst_n) win_valid && !win_write |-> win_wstrb == 4'h0);

endmodule

bind pln_bar pln_bar_chk u_pln_bar_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .db_valid (queue_if.db_valid),
    .db_ready (queue_if.db_ready),
    .db_qid   (queue_if.db_qid),
    .db_cq    (queue_if.db_cq),
    .db_value (queue_if.db_value),
    .win_valid(intr_if.win_valid),
    .win_ready(intr_if.win_ready),
    .win_write(intr_if.win_write),
    .win_addr (intr_if.win_addr),
    .win_wdata(intr_if.win_wdata),
    .win_wstrb(intr_if.win_wstrb)
);
