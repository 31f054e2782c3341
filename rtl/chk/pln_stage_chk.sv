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
    input logic             free_at_cursor,   // the freed page is under its channel's write cursor
    input logic             act_discard,
    input logic             dw_fire,
    input logic [ChanW-1:0] dw_chan,
    input logic             dw_last,
    input logic             dw_err,
    input logic [PageW-1:0] dw_page,
    input logic             bw_fire,
    input logic [PageW-1:0] bw_page,
    input logic             rd_q,
    input logic             out_in_ready,
    input logic             dw_blk_take,
    input logic             bw_blk_take,
    input logic [ChanW-1:0] dw_blk_chan,
    input logic [ChanW-1:0] bw_blk_chan,
    input logic             dw_blk_failed,
    input logic             blk_valid,
    input logic             blk_err,
    input logic             rq_fire,
    input logic [ChanW-1:0] rq_fire_chan,
    input logic             rq_fire_discard,
    input logic             init_req,
    input logic             dw_region,
    input logic             rq_fire_region,
    input logic             act_region,
    input logic             mbx_start
);

  localparam int unsigned DataPages = NumPages - MboxPages;
  localparam int unsigned HistDepth = 8;  // host read blocks of a channel in flight
  localparam int unsigned HistW = $clog2(HistDepth);

  logic [DataPages-1:0] reserved;
  int unsigned written[NumChan];
  int unsigned requested[NumChan];
  logic [NumChan-1:0] err_open;
  logic [HistDepth-1:0] err_hist[NumChan];  // error bit per host read block
  logic [HistW-1:0] dw_in_blocks[NumChan];
  logic [HistW-1:0] dw_out_blocks[NumChan];
  logic dw_err_model;
  logic dw_out_err;
  logic region_open;  // a mailbox transfer started since the last init
  logic [NumChan-1:0] region_blk;  // a region block is on its way to its block event

  assign dw_err_model = dw_err || err_open[dw_chan];
  assign dw_out_err   = err_hist[dw_blk_chan][dw_out_blocks[dw_blk_chan]];

  // MODEL
  always_ff @(posedge clk) begin
    if (!rst_n || filling) begin
      reserved <= '0;
      err_open <= '0;
      region_open <= 1'b0;
      region_blk <= '0;
      for (int c = 0; c < NumChan; c++) begin
        written[c]       <= 0;
        requested[c]     <= 0;
        err_hist[c]      <= '0;
        dw_in_blocks[c]  <= '0;
        dw_out_blocks[c] <= '0;
      end
    end else begin
      if (init_req) region_open <= 1'b0;
      else if (mbx_start) region_open <= 1'b1;
      if (rd_free) reserved[rd_free_page] <= 1'b0;
      if (link_fire) reserved[link_page] <= 1'b1;
      // A region block is not a staged block of its channel.
      if (dw_fire && dw_last && dw_region) region_blk[dw_chan] <= 1'b1;
      if (dw_blk_take && region_blk[dw_blk_chan]) region_blk[dw_blk_chan] <= 1'b0;
      else if (dw_blk_take) written[dw_blk_chan] <= written[dw_blk_chan] + 1;
      else if (bw_blk_take) written[bw_blk_chan] <= written[bw_blk_chan] + 1;
      if (rq_fire && !rq_fire_discard && !rq_fire_region)
        requested[rq_fire_chan] <= requested[rq_fire_chan] + 1;
      if (dw_fire) err_open[dw_chan] <= dw_err_model && !dw_last;
      if (dw_fire && dw_last) begin
        err_hist[dw_chan][dw_in_blocks[dw_chan]] <= dw_err_model;
        dw_in_blocks[dw_chan] <= dw_in_blocks[dw_chan] + 1'b1;
      end
      if (dw_blk_take) dw_out_blocks[dw_blk_chan] <= dw_out_blocks[dw_blk_chan] + 1'b1;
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
  assert property (dw_fire && !dw_region |-> reserved[dw_page]);
  a_bw_reserved :
  assert property (bw_fire |-> reserved[bw_page]);
  a_read_written :
  assert property (rq_fire && !rq_fire_discard && !rq_fire_region |->
                   written[rq_fire_chan] > requested[rq_fire_chan]);

  // MAILBOX REGION
  // Transfer beats land only in the region and only for a transfer started
  // since the last soft reset, and region reads never free a page.
  a_region_page :
  assert property (dw_fire && dw_region |-> dw_page >= PageW'(DataPages));
  a_region_current :
  assert property (dw_fire && dw_region |-> region_open);
  a_region_kept :
  assert property (rd_free |-> !act_region);

  // DISCARDED BLOCKS
  // A discard comes only after every written block of the channel was read,
  // and the reader frees the page under a write cursor only while it discards.
  a_discard_unwritten :
  assert property (rq_fire && rq_fire_discard |-> written[rq_fire_chan] == requested[rq_fire_chan]);
  a_free_cursor :
  assert property (rd_free |-> free_at_cursor == act_discard);

  // HOST READ ERRORS
  // Every block reports exactly the error of its own beats, in block order.
  a_blk_err_own_block :
  assert property (dw_blk_take |-> dw_blk_failed == dw_out_err);
  a_blk_err_pulse :
  assert property (blk_err |-> blk_valid);
  a_blk_err_host_read :
  assert property (bw_blk_take |=> !blk_err);
  a_err_hist_room :
  assert property (dw_fire && dw_last |->
                   HistW'(dw_in_blocks[dw_chan] - dw_out_blocks[dw_chan]) != HistW'(HistDepth - 1));

endmodule

bind pln_stage pln_stage_chk u_pln_stage_chk (
    .*,
    .dw_chan  (stage_if.dw_chan),
    .dw_last  (stage_if.dw_last),
    .dw_err   (stage_if.dw_err),
    .blk_valid(stage_if.blk_valid),
    .blk_err  (stage_if.blk_err),
    .free_at_cursor(cur_ok[rd_free_chan] && (cur_page[rd_free_chan] == rd_free_page)),
    .rq_fire_discard(stage_if.rd_req_discard),
    .init_req (ctrl_if.init_req),
    .rq_fire_region(stage_if.mbx_active && (stage_if.rd_req_chan == stage_if.mbx_chan)),
    .mbx_start(stage_if.mbx_start)
);
