// Submission queue entries from pln_fetch to pln_decode, in fetch order per SQ.
interface pln_fetch_if;
  import pln_pkg::*;

  logic            ent_valid;
  logic            ent_ready;
  logic [QidW-1:0] ent_sqid;
  logic [CtxW-1:0] ent_ctx;  // context reserved for the entry
  logic            ent_deleting;  // its SQ is being deleted
  sqe_t            ent_sqe;

  modport fetch(
      output ent_valid,
      input ent_ready,
      output ent_sqid,
      output ent_ctx,
      output ent_deleting,
      output ent_sqe
  );

  modport decode(
      input ent_valid,
      output ent_ready,
      input ent_sqid,
      input ent_ctx,
      input ent_deleting,
      input ent_sqe
  );
endinterface
