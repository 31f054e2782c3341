// Ring occupancy and segment rules of the PRP walker.
module pln_xfer_prp_chk
  import pln_pkg::*;
#(
    parameter int unsigned RingRows = 8,
    localparam int unsigned RowW = $clog2(RingRows)
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clr,
    input logic [  RowW:0] rows_used,
    input logic [  RowW:0] outstanding,
    input logic            lrsp_valid,
    input logic            seg_valid,    // a segment is queued
    input logic [    11:0] seg_off,
    input logic [LenW-1:0] seg_bytes
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_rows_bound :
  assert property (rows_used <= (RowW + 1)'(RingRows));
  a_beats_have_rows :
  assert property (outstanding <= rows_used);
  a_beat_expected :
  assert property (lrsp_valid |-> outstanding != '0);
  a_seg_in_page :
  assert property (seg_valid |-> (seg_bytes != '0) && ({1'b0, seg_off} + seg_bytes <= LenW'(4096)));

endmodule

bind pln_xfer_prp pln_xfer_prp_chk #(
    .RingRows(RingRows)
) u_pln_xfer_prp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clr        (clr),
    .rows_used  (rows_used),
    .outstanding(outstanding),
    .lrsp_valid (lrsp_valid),
    .seg_valid  (emit),
    .seg_off    (emit_addr[11:0]),
    .seg_bytes  (cut)
);
