// Host memory requests to pln_dma and their returns.
interface pln_dma_if;
  import pln_pkg::*;

  // SQ FETCH READS (pln_fetch)
  // Entries are 64-byte aligned, so returns are delivered as they sit in host
  // memory. Returns of one tag come in order; tags interleave beat by beat.
  logic             frd_valid;
  logic             frd_ready;
  logic [AddrW-1:0] frd_addr;
  logic [ LenW-1:0] frd_bytes;
  logic [ QidW-1:0] frd_sqid;
  logic [      1:0] frd_tag;
  logic             frsp_valid;
  logic             frsp_ready;
  logic [      1:0] frsp_tag;
  logic [DataW-1:0] frsp_data;
  logic             frsp_last;  // last beat of the request
  logic             frsp_err;  // SLVERR or DECERR on this beat

  // DATA AND LIST READS (pln_xfer)
  // Data reads go to staging through pln_stage, realigned so that each block
  // starts at byte lane 0 of a new beat and is packed in stream order.
  // List reads return raw beats, address aligned, to pln_xfer.
  logic             xrd_valid;
  logic             xrd_ready;
  logic             xrd_list;  // 1: list read, ID index is the channel
  logic [AddrW-1:0] xrd_addr;  // any byte for data, 16-byte aligned for lists
  logic [ LenW-1:0] xrd_bytes;  // no 4 KiB crossing
  logic [ CtxW-1:0] xrd_ctx;  // ID index of data reads
  logic [ChanW-1:0] xrd_chan;
  logic             xrd_blk_last;  // data: the request ends a block
  logic             lrsp_valid;
  logic             lrsp_ready;
  logic [ChanW-1:0] lrsp_chan;
  logic [DataW-1:0] lrsp_data;
  logic             lrsp_last;
  logic             lrsp_err;

  // DATA WRITES (pln_xfer issues, the block pipe supplies the bytes)
  // Each request takes its bytes from the head of the pipe's host stream. The
  // stream restarts at byte lane 0 after a request with blk_last.
  logic             xwr_valid;
  logic             xwr_ready;
  logic [AddrW-1:0] xwr_addr;  // any byte
  logic [ LenW-1:0] xwr_bytes;  // no 4 KiB crossing
  logic [ CtxW-1:0] xwr_ctx;
  logic [ChanW-1:0] xwr_chan;
  logic             xwr_blk_last;
  logic             xwr_drop;  // the bytes are taken from the stream and not written
  logic             hw_valid;  // host stream from the block pipe
  logic             hw_ready;
  logic [DataW-1:0] hw_data;
  logic             hw_last;  // last beat of a block
  logic             wdone_valid;  // one per xwr request, after all its write responses
  logic [ChanW-1:0] wdone_chan;
  logic             wdone_err;

  // CQE WRITES (pln_cpl), one aligned 16-byte beat each
  logic             cwr_valid;
  logic             cwr_ready;
  logic [AddrW-1:0] cwr_addr;
  logic [ QidW-1:0] cwr_cqid;
  cqe_t             cwr_cqe;
  logic             cdone_valid;  // one per CQE write, in request order
  logic             cdone_err;

  modport dma(
      input frd_valid,
      output frd_ready,
      input frd_addr,
      input frd_bytes,
      input frd_sqid,
      input frd_tag,
      output frsp_valid,
      input frsp_ready,
      output frsp_tag,
      output frsp_data,
      output frsp_last,
      output frsp_err,
      input xrd_valid,
      output xrd_ready,
      input xrd_list,
      input xrd_addr,
      input xrd_bytes,
      input xrd_ctx,
      input xrd_chan,
      input xrd_blk_last,
      output lrsp_valid,
      input lrsp_ready,
      output lrsp_chan,
      output lrsp_data,
      output lrsp_last,
      output lrsp_err,
      input xwr_valid,
      output xwr_ready,
      input xwr_addr,
      input xwr_bytes,
      input xwr_ctx,
      input xwr_chan,
      input xwr_blk_last,
      input xwr_drop,
      input hw_valid,
      output hw_ready,
      input hw_data,
      input hw_last,
      output wdone_valid,
      output wdone_chan,
      output wdone_err,
      input cwr_valid,
      output cwr_ready,
      input cwr_addr,
      input cwr_cqid,
      input cwr_cqe,
      output cdone_valid,
      output cdone_err
  );

  modport fetch(
      output frd_valid,
      input frd_ready,
      output frd_addr,
      output frd_bytes,
      output frd_sqid,
      output frd_tag,
      input frsp_valid,
      output frsp_ready,
      input frsp_tag,
      input frsp_data,
      input frsp_last,
      input frsp_err
  );

  modport xfer(
      output xrd_valid,
      input xrd_ready,
      output xrd_list,
      output xrd_addr,
      output xrd_bytes,
      output xrd_ctx,
      output xrd_chan,
      output xrd_blk_last,
      input lrsp_valid,
      output lrsp_ready,
      input lrsp_chan,
      input lrsp_data,
      input lrsp_last,
      input lrsp_err,
      output xwr_valid,
      input xwr_ready,
      output xwr_addr,
      output xwr_bytes,
      output xwr_ctx,
      output xwr_chan,
      output xwr_blk_last,
      output xwr_drop,
      input wdone_valid,
      input wdone_chan,
      input wdone_err
  );

  modport pi(output hw_valid, input hw_ready, output hw_data, output hw_last);

  modport cpl(
      output cwr_valid,
      input cwr_ready,
      output cwr_addr,
      output cwr_cqid,
      output cwr_cqe,
      input cdone_valid,
      input cdone_err
  );
endinterface
