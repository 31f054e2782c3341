// Segment and failure rules of the SGL walker.
module pln_xfer_sgl_chk
  import pln_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            clr,
    input logic            emit,
    input logic [    11:0] seg_off,
    input logic [LenW-1:0] seg_bytes,
    input logic            g_active,
    input logic            g_meta,
    input logic            g_fill,
    input logic            m_ready,
    input logic            failed,
    input logic            list_fail,
    input logic            d_valid,
    input logic            d_small,
    input logic [LenW-1:0] d_lo,
    input logic            dec,
    input logic            u_step
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr);

  // SEGMENTS
  a_seg_in_page :
  assert property (emit |-> (seg_bytes != '0) && ({1'b0, seg_off} + seg_bytes <= LenW'(4096)));
  a_seg_while_active :
  assert property (emit |-> g_active);
  a_meta_after_check :
  assert property (emit && g_meta && !g_fill |-> m_ready);
  a_decode_apart_from_step :
  assert property (!(dec && u_step));
  a_desc_not_empty :
  assert property (d_valid |-> !d_small || (d_lo != '0));

  // FAILURE
  a_fill_after_fail :
  assert property (g_fill |-> failed);
  a_fail_once :
  assert property (list_fail |=> !list_fail && failed);

endmodule

bind pln_xfer_sgl pln_xfer_sgl_chk u_pln_xfer_sgl_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clr      (clr),
    .emit     (emit),
    .seg_off  (seg_data[LenW+12:LenW+1]),
    .seg_bytes(seg_data[LenW:1]),
    .g_active (g_active),
    .g_meta   (g_meta),
    .g_fill   (g_fill),
    .m_ready  (m_ready),
    .failed   (failed),
    .list_fail(list_fail),
    .d_valid  (d_valid),
    .d_small  (d_small),
    .d_lo     (d_lo),
    .dec      (dec),
    .u_step   (u_step)
);
