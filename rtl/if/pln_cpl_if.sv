// Completion requests to pln_cpl, one port per source unit.
interface pln_cpl_if;
  import pln_pkg::*;

  // decode: failed checks, hardware admin commands
  logic     dec_valid;
  logic     dec_ready;
  cpl_req_t dec_req;
  // ctx: I/O commands whose parts have all finished
  logic     ctx_valid;
  logic     ctx_ready;
  cpl_req_t ctx_req;
  // err: Abort and Asynchronous Event Request
  logic     err_valid;
  logic     err_ready;
  cpl_req_t err_req;
  // mbox: commands completed by firmware
  logic     mbx_valid;
  logic     mbx_ready;
  cpl_req_t mbx_req;

  modport cpl(
      input dec_valid,
      output dec_ready,
      input dec_req,
      input ctx_valid,
      output ctx_ready,
      input ctx_req,
      input err_valid,
      output err_ready,
      input err_req,
      input mbx_valid,
      output mbx_ready,
      input mbx_req
  );

  modport decode(output dec_valid, input dec_ready, output dec_req);

  modport ctx(output ctx_valid, input ctx_ready, output ctx_req);

  modport err(output err_valid, input err_ready, output err_req);

  modport mbox(output mbx_valid, input mbx_ready, output mbx_req);
endinterface
