// Ring, segment and failure rules of the SGL walker.
module pln_xfer_sgl_chk
  import pln_pkg::*;
#(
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
    input logic                emit,
    input logic [        11:0] seg_off,
    input logic [    LenW-1:0] seg_bytes,
    input logic                g_active,
    input logic                g_meta,
    input logic                g_fill,
    input logic                m_ready,
    input logic                failed,
    input logic                list_fail,
    input logic                d_valid,
    input logic                d_small,
    input logic [    LenW-1:0] d_lo
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr);

  // RING
  a_rows_bound :
  assert property (rows_used <= (RowW + 1)'(RingRows));
  a_beat_expected :
  assert property (lrsp_valid |-> outstanding != '0);
  a_row_free_on_write :
  assert property (ring_wr |-> !q_full[wr_row]);
  a_row_full_on_read :
  assert property (ring_rd_gnt |-> q_full[rd_row]);

  // SEGMENTS
  a_seg_in_page :
  assert property (emit |-> (seg_bytes != '0) && ({1'b0, seg_off} + seg_bytes <= LenW'(4096)));
  a_seg_while_active :
  assert property (emit |-> g_active);
  a_meta_after_check :
  assert property (emit && g_meta && !g_fill |-> m_ready);
  a_desc_not_empty :
  assert property (d_valid |-> !d_small || (d_lo != '0));

  // FAILURE
  a_fill_after_fail :
  assert property (g_fill |-> failed);
  a_fail_once :
  assert property (list_fail |=> !list_fail && failed);

endmodule

bind pln_xfer_sgl pln_xfer_sgl_chk #(
    .RingRows(RingRows)
) u_pln_xfer_sgl_chk (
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
    .emit       (emit),
    .seg_off    (seg_data[LenW+12:LenW+1]),
    .seg_bytes  (seg_data[LenW:1]),
    .g_active   (g_active),
    .g_meta     (g_meta),
    .g_fill     (g_fill),
    .m_ready    (m_ready),
    .failed     (failed),
    .list_fail  (list_fail),
    .d_valid    (d_valid),
    .d_small    (d_small),
    .d_lo       (d_lo)
);
