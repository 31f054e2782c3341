// Page ownership, free list and block ordering rules of pln_stage.
module pln_stage_chk
  import pln_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             filling,
    input logic             free_push,
    input logic             free_in_ready,
    input logic             link_fire,
    input logic [PageW-1:0] link_page,
    input logic             rd_free,
    input logic [PageW-1:0] rd_free_page,
    input logic             dw_fire,
    input logic [PageW-1:0] dw_page,
    input logic             bw_fire,
    input logic [PageW-1:0] bw_page,
    input logic             rd_q,
    input logic             out_in_ready,
    input logic             dw_blk_take,
    input logic             bw_blk_take,
    input logic [ChanW-1:0] dw_blk_chan,
    input logic [ChanW-1:0] bw_blk_chan,
    input logic             rq_fire,
    input logic [ChanW-1:0] rq_fire_chan
);

  localparam int unsigned DataPages = NumPages - MboxPages;

  logic        [DataPages-1:0] reserved;
  int unsigned                 written  [NumChan];
  int unsigned                 requested[NumChan];

  // MODEL
  always_ff @(posedge clk) begin
    if (!rst_n || filling) begin
      reserved <= '0;
      for (int c = 0; c < NumChan; c++) begin
        written[c]   <= 0;
        requested[c] <= 0;
      end
    end else begin
      if (rd_free) reserved[rd_free_page] <= 1'b0;
      if (link_fire) reserved[link_page] <= 1'b1;
      if (dw_blk_take) written[dw_blk_chan] <= written[dw_blk_chan] + 1;
      else if (bw_blk_take) written[bw_blk_chan] <= written[bw_blk_chan] + 1;
      if (rq_fire) requested[rq_fire_chan] <= requested[rq_fire_chan] + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_free_no_overflow :
  assert property (free_push |-> free_in_ready);
  a_out_no_overflow :
  assert property (rd_q |-> out_in_ready);
  a_link_free_page :
  assert property (link_fire |-> !reserved[link_page]);
  a_free_own_page :
  assert property (rd_free |-> reserved[rd_free_page]);
  a_dw_reserved :
  assert property (dw_fire |-> reserved[dw_page]);
  a_bw_reserved :
  assert property (bw_fire |-> reserved[bw_page]);
  a_read_written :
  assert property (rq_fire |-> written[rq_fire_chan] > requested[rq_fire_chan]);

endmodule

bind pln_stage pln_stage_chk u_pln_stage_chk (.*);
