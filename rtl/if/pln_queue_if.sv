// Services of pln_queue: doorbells, SQ eligibility and fetch claims, CQ posts and queue administration.
interface pln_queue_if;
  import pln_pkg::*;

  // DOORBELLS (pln_bar)
  logic                          db_valid;
  logic                          db_ready;
  logic     [QidW-1:0]           db_qid;
  logic                          db_cq;  // 1: CQ head doorbell, 0: SQ tail doorbell
  logic     [    15:0]           db_value;

  // SQ STATE FOR ARBITRATION (pln_fetch)
  logic     [MaxQ-1:0]           sq_ready;  // entries to fetch, and its CQ has credit for one more
  logic     [MaxQ-1:0][     1:0] sq_prio;  // QPRIO of Create I/O SQ

  // FETCH CLAIM (pln_fetch)
  // A claim reserves up to claim_max entries of one SQ. The grant gives the
  // number taken, never past the queue's end or the CQ's credit, and the
  // host address of the first entry. Zero entries may be granted.
  logic                          claim_valid;
  logic                          claim_ready;
  logic     [QidW-1:0]           claim_sqid;
  logic     [     2:0]           claim_max;
  logic                          grant_valid;
  logic     [QidW-1:0]           grant_sqid;
  logic     [     2:0]           grant_n;
  logic     [    63:0]           grant_addr;
  logic                          grant_deleting;

  // FETCH RETURNED (pln_fetch): the SQ head moves past entries whose data is in
  logic                          fdone_valid;
  logic                          fdone_ready;
  logic     [QidW-1:0]           fdone_sqid;
  logic     [     2:0]           fdone_n;
  logic                          fdone_moved;  // the head has moved for the fdone taken last

  // CQ POST (pln_cpl)
  logic     [MaxQ-1:0][QidW-1:0] sq_cqid;  // CQ of each SQ
  logic     [MaxQ-1:0]           cq_room;  // a free CQ slot
  logic                          post_valid;
  logic                          post_ready;
  logic     [QidW-1:0]           post_cqid;
  logic     [QidW-1:0]           post_sqid;
  logic                          post_rsp_valid;
  logic     [    63:0]           post_rsp_addr;  // host address of the slot
  logic                          post_rsp_phase;
  logic     [    15:0]           post_rsp_sqhd;
  logic     [VecW-1:0]           post_rsp_iv;
  logic                          post_rsp_ien;

  // QUEUE ADMINISTRATION (pln_decode)
  logic                          qop_valid;
  logic                          qop_ready;
  qop_req_t                      qop;
  logic                          qop_done_valid;  // one per qop, in order
  status_t                       qop_done_status;

  modport queue(
      input db_valid,
      output db_ready,
      input db_qid,
      input db_cq,
      input db_value,
      output sq_ready,
      output sq_prio,
      input claim_valid,
      output claim_ready,
      input claim_sqid,
      input claim_max,
      output grant_valid,
      output grant_sqid,
      output grant_n,
      output grant_addr,
      output grant_deleting,
      input fdone_valid,
      output fdone_ready,
      input fdone_sqid,
      input fdone_n,
      output fdone_moved,
      output sq_cqid,
      output cq_room,
      input post_valid,
      output post_ready,
      input post_cqid,
      input post_sqid,
      output post_rsp_valid,
      output post_rsp_addr,
      output post_rsp_phase,
      output post_rsp_sqhd,
      output post_rsp_iv,
      output post_rsp_ien,
      input qop_valid,
      output qop_ready,
      input qop,
      output qop_done_valid,
      output qop_done_status
  );

  modport bar(output db_valid, input db_ready, output db_qid, output db_cq, output db_value);

  modport fetch(
      input sq_ready,
      input sq_prio,
      output claim_valid,
      input claim_ready,
      output claim_sqid,
      output claim_max,
      input grant_valid,
      input grant_sqid,
      input grant_n,
      input grant_addr,
      input grant_deleting,
      output fdone_valid,
      input fdone_ready,
      output fdone_sqid,
      output fdone_n,
      input fdone_moved
  );

  modport cpl(
      input sq_cqid,
      input cq_room,
      output post_valid,
      input post_ready,
      output post_cqid,
      output post_sqid,
      input post_rsp_valid,
      input post_rsp_addr,
      input post_rsp_phase,
      input post_rsp_sqhd,
      input post_rsp_iv,
      input post_rsp_ien
  );

  modport decode(
      output qop_valid,
      input qop_ready,
      output qop,
      input qop_done_valid,
      input qop_done_status
  );
endinterface
