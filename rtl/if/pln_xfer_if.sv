// I/O command dispatch to pln_xfer and the binding of contexts to DMA channels.
interface pln_xfer_if;
  import pln_pkg::*;

  // DISPATCH (pln_decode), in decode order
  logic                         cmd_valid;
  logic                         cmd_ready;
  logic [   CtxW-1:0]           cmd_ctx;

  // CHANNEL BINDING, for steering backend read data to a channel
  logic [NumChan-1:0]           chan_busy;
  logic [NumChan-1:0][CtxW-1:0] chan_ctx;

  modport xfer(input cmd_valid, output cmd_ready, input cmd_ctx, output chan_busy, output chan_ctx);

  modport decode(output cmd_valid, input cmd_ready, output cmd_ctx);

  modport be(input chan_busy, input chan_ctx);
endinterface
