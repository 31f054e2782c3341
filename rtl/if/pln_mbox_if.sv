// Services of pln_mbox: the namespace table and forwarded commands.
interface pln_mbox_if;
  import pln_pkg::*;

  // NAMESPACE TABLE, index is NSID minus one
  ns_fmt_t [MaxNs-1:0] ns_fmt;

  // FORWARDED COMMANDS (pln_decode)
  logic                fwd_valid;
  logic                fwd_ready;
  logic    [ CtxW-1:0] fwd_ctx;
  logic    [ QidW-1:0] fwd_sqid;
  logic    [     15:0] fwd_cid;

  modport mbox(
      output ns_fmt,
      input fwd_valid,
      output fwd_ready,
      input fwd_ctx,
      input fwd_sqid,
      input fwd_cid
  );

  modport decode(
      input ns_fmt,
      output fwd_valid,
      input fwd_ready,
      output fwd_ctx,
      output fwd_sqid,
      output fwd_cid
  );

  modport xfer(input ns_fmt);
endinterface
