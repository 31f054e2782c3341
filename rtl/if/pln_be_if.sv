// Services of pln_be: descriptors, credits, write data and the abort and flush handshakes.
interface pln_be_if;
  import pln_pkg::*;

  // COMMAND DESCRIPTORS (pln_decode)
  logic                 cmd_valid;
  logic                 cmd_ready;
  be_desc_t             cmd;

  // CANCEL (pln_xfer), only after the command's descriptor
  logic                 cancel_valid;
  logic                 cancel_ready;
  logic     [ CtxW-1:0] cancel_tag;

  // CREDITS (pln_xfer), one read block each
  logic                 credit_valid;
  logic                 credit_ready;
  logic     [ CtxW-1:0] credit_tag;

  // WRITE DATA (block pipe)
  logic                 wr_valid;
  logic                 wr_ready;
  logic     [ CtxW-1:0] wr_tag;
  logic     [DataW-1:0] wr_data;
  logic                 wr_last;
  logic                 wr_err;  // with wr_last: the block failed and must not be written

  // SHUTDOWN AND RESET (pln_ctrl)
  logic                 flush_req;  // pulse: send a flush-all descriptor
  logic                 flush_done;  // pulse: its status returned
  logic                 abort_req;  // level: quiesce the backend
  logic                 abort_ack;  // level: the backend dropped all commands

  modport be(
      input cmd_valid,
      output cmd_ready,
      input cmd,
      input cancel_valid,
      output cancel_ready,
      input cancel_tag,
      input credit_valid,
      output credit_ready,
      input credit_tag,
      input wr_valid,
      output wr_ready,
      input wr_tag,
      input wr_data,
      input wr_last,
      input wr_err,
      input flush_req,
      output flush_done,
      input abort_req,
      output abort_ack
  );

  modport decode(output cmd_valid, input cmd_ready, output cmd);

  modport xfer(
      output cancel_valid,
      input cancel_ready,
      output cancel_tag,
      output credit_valid,
      input credit_ready,
      output credit_tag
  );

  modport pi(
      output wr_valid,
      input wr_ready,
      output wr_tag,
      output wr_data,
      output wr_last,
      output wr_err
  );

  modport ctrl(output flush_req, input flush_done, output abort_req, input abort_ack);
endinterface
