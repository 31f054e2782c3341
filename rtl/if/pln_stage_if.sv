// Services of pln_stage: page reservation, the per-channel block streams and the mailbox window.
interface pln_stage_if;
  import pln_pkg::*;

  // PAGE RESERVATION (pln_xfer)
  // The handshake is the grant: rsv_ready rises only when every page of the
  // block is free. pln_xfer presents requests in the order they arose.
  logic                 rsv_valid;
  logic                 rsv_ready;
  logic [    ChanW-1:0] rsv_chan;
  logic [BlkPagesW-1:0] rsv_pages;

  // BLOCK WRITES FROM HOST READS (pln_dma)
  logic                 dw_valid;
  logic                 dw_ready;
  logic [    ChanW-1:0] dw_chan;
  logic [    DataW-1:0] dw_data;
  logic                 dw_last;  // last beat of a block
  logic                 dw_err;  // a read of the block failed, at least on its last beat

  // BLOCK WRITES FROM THE BACKEND (pln_be)
  logic                 bw_valid;
  logic                 bw_ready;
  logic [    ChanW-1:0] bw_chan;
  logic [    DataW-1:0] bw_data;
  logic                 bw_last;

  // BLOCK IN STAGING (to pln_xfer), one pulse per block whose last beat is written
  logic                 blk_valid;
  logic [    ChanW-1:0] blk_chan;
  logic                 blk_err;  // a beat of the block had dw_err

  // BLOCK READS (block pipe)
  // A request reads the next block of the channel. Its pages return to the
  // free list as they are read.
  logic                 rd_req_valid;
  logic                 rd_req_ready;
  logic [    ChanW-1:0] rd_req_chan;
  logic [          8:0] rd_req_beats;  // up to 17 x 16 beats
  logic                 rd_req_discard;  // free the block's pages without reading them
  logic                 rd_valid;
  logic                 rd_ready;
  logic [    DataW-1:0] rd_data;
  logic                 rd_last;

  // MAILBOX TRANSFER (pln_xfer)
  // While mbx_active is high, the blocks of channel mbx_chan are written to
  // and read from the mailbox region, from its first beat on.
  logic                 mbx_active;
  logic [    ChanW-1:0] mbx_chan;
  logic                 mbx_start;  // pulse: the region cursors return to beat 0

  // MAILBOX WINDOW (pln_mbox), one 32-bit word of the mailbox region
  logic                 mb_valid;
  logic                 mb_ready;
  logic                 mb_write;
  logic [          9:0] mb_addr;  // word index in 4 KiB
  logic [         31:0] mb_wdata;
  logic                 mb_rvalid;
  logic [         31:0] mb_rdata;

  modport stage(
      input rsv_valid,
      output rsv_ready,
      input rsv_chan,
      input rsv_pages,
      input dw_valid,
      output dw_ready,
      input dw_chan,
      input dw_data,
      input dw_last,
      input dw_err,
      input bw_valid,
      output bw_ready,
      input bw_chan,
      input bw_data,
      input bw_last,
      output blk_valid,
      output blk_chan,
      output blk_err,
      input rd_req_valid,
      output rd_req_ready,
      input rd_req_chan,
      input rd_req_beats,
      input rd_req_discard,
      output rd_valid,
      input rd_ready,
      output rd_data,
      output rd_last,
      input mbx_active,
      input mbx_chan,
      input mbx_start,
      input mb_valid,
      output mb_ready,
      input mb_write,
      input mb_addr,
      input mb_wdata,
      output mb_rvalid,
      output mb_rdata
  );

  modport xfer(
      output rsv_valid,
      input rsv_ready,
      output rsv_chan,
      output rsv_pages,
      input blk_valid,
      input blk_chan,
      input blk_err,
      output mbx_active,
      output mbx_chan,
      output mbx_start
  );

  modport dma(
      output dw_valid,
      input dw_ready,
      output dw_chan,
      output dw_data,
      output dw_last,
      output dw_err
  );

  modport be(output bw_valid, input bw_ready, output bw_chan, output bw_data, output bw_last);

  modport pi(
      output rd_req_valid,
      input rd_req_ready,
      output rd_req_chan,
      output rd_req_beats,
      output rd_req_discard,
      input rd_valid,
      output rd_ready,
      input rd_data,
      input rd_last
  );

  modport mbox(
      output mb_valid,
      input mb_ready,
      output mb_write,
      output mb_addr,
      output mb_wdata,
      input mb_rvalid,
      input mb_rdata
  );
endinterface
