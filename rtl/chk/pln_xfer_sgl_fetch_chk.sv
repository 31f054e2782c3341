// Ring occupancy rules of the SGL descriptor prefetch.
module pln_xfer_sgl_fetch_chk #(
    parameter  int unsigned RingRows = 8,
    localparam int unsigned RowW     = $clog2(RingRows)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic [      RowW:0] rows_used,
    input logic [      RowW:0] outstanding,
    input logic [RingRows-1:0] q_full,
    input logic [    RowW-1:0] wr_row,
    input logic [    RowW-1:0] rd_row,
    input logic                ring_wr,
    input logic                ring_rd_gnt,
    input logic                lrsp_valid,
    input logic                md_beat
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_rows_bound :
  assert property (rows_used <= (RowW + 1)'(RingRows));
  a_beat_expected :
  assert property (lrsp_valid |-> outstanding != '0);
  a_row_free_on_write :
  assert property (ring_wr |-> !q_full[wr_row]);
  a_row_full_on_read :
  assert property (ring_rd_gnt |-> q_full[rd_row]);
  a_beat_has_place :
  assert property (lrsp_valid |-> ring_wr || md_beat);

endmodule

bind pln_xfer_sgl_fetch pln_xfer_sgl_fetch_chk #(
    .RingRows(RingRows)
) u_pln_xfer_sgl_fetch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clr        (clr),
    .rows_used  (rows_used),
    .outstanding(outstanding),
    .q_full     (q_full),
    .wr_row     (wr_row),
    .rd_row     (rd_row),
    .ring_wr    (ring_wr),
    .ring_rd_gnt(ring_rd_gnt),
    .lrsp_valid (lrsp_valid),
    .md_beat    (md_beat)
);
