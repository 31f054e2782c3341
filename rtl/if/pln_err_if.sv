// Services of pln_err: Abort and AER commands, armed abort entries, error events and the error log.
interface pln_err_if;
  import pln_pkg::*;

  localparam int unsigned AbortEntries = 4;

  // COMMANDS (pln_decode): Abort and Asynchronous Event Request
  logic cmd_valid;
  logic cmd_ready;
  logic cmd_aer;  // 1: AER, 0: Abort
  logic [CtxW-1:0] cmd_ctx;
  logic [15:0] cmd_cid;
  logic [31:0] cmd_cdw10;

  // ARMED ABORTS, compared at decode and at the channel wait queue's exit
  logic [AbortEntries-1:0] arm_valid;
  logic [AbortEntries-1:0][QidW-1:0] arm_sqid;
  logic [AbortEntries-1:0][15:0] arm_cid;
  logic dec_hit_valid;  // pln_decode aborted a target
  logic [1:0] dec_hit_idx;
  logic xfer_hit_valid;  // pln_xfer aborted a target
  logic [1:0] xfer_hit_idx;
  logic dec_pass_valid;  // an entry of an I/O SQ passed decode
  logic [QidW-1:0] dec_pass_sqid;
  logic dec_pass_wait;  // and joins the channel wait queue
  logic xfer_pop;  // a command left the channel wait queue

  // QUEUE STATE (pln_queue)
  logic [MaxQ-1:0] sq_live;  // created and not being deleted
  logic sqdb_valid;  // an accepted SQ tail doorbell
  logic [QidW-1:0] sqdb_qid;
  logic [QIdxW-1:0] sqdb_added;  // entries it added
  logic [2:0] aer_out;  // outstanding AERs, left out of the admin CQ credit

  // ERROR EVENTS
  logic dberr_valid;  // pln_queue: invalid doorbell
  logic dberr_value;  // 1: invalid value, 0: invalid register
  logic dberr_cq;  // 1: CQ head doorbell
  logic [QidW-1:0] dberr_qid;
  logic log_valid;  // pln_cpl: a command completed with an error
  logic [CtxW-1:0] log_ctx;
  logic [QidW-1:0] log_sqid;
  logic [15:0] log_cid;
  status_t log_status;
  logic log_phase;  // phase tag of its CQ slot
  err_loc_e log_loc;
  logic [BlkW-1:0] log_blk;  // first failing block

  // COMMAND ENTRY READ (pln_ctx), served in the cycle it is asked for
  logic ent_rd_valid;
  logic [CtxW-1:0] ent_rd_ctx;
  sqe_t ent_rd_sqe;  // the cycle after

  // FIRMWARE (pln_mbox)
  logic fw_ev_valid;  // inject an asynchronous event
  logic fw_ev_ready;
  logic [31:0] fw_ev_dw0;
  logic fw_unmask_valid;  // a log page was read: unmask its event type
  logic [2:0] fw_unmask_type;
  logic fw_log_rd_valid;  // read one dword of the error log
  logic [7:0] fw_log_rd_addr;
  logic fw_log_rvalid;
  logic [31:0] fw_log_rdata;
  logic [31:0] log_count;  // Error Count of the newest entry

  modport err(
      input cmd_valid,
      output cmd_ready,
      input cmd_aer,
      input cmd_ctx,
      input cmd_cid,
      input cmd_cdw10,
      output arm_valid,
      output arm_sqid,
      output arm_cid,
      input dec_hit_valid,
      input dec_hit_idx,
      input xfer_hit_valid,
      input xfer_hit_idx,
      input dec_pass_valid,
      input dec_pass_sqid,
      input dec_pass_wait,
      input xfer_pop,
      input sq_live,
      input sqdb_valid,
      input sqdb_qid,
      input sqdb_added,
      output aer_out,
      input dberr_valid,
      input dberr_value,
      input dberr_cq,
      input dberr_qid,
      input log_valid,
      input log_ctx,
      input log_sqid,
      input log_cid,
      input log_status,
      input log_phase,
      input log_loc,
      input log_blk,
      output ent_rd_valid,
      output ent_rd_ctx,
      input ent_rd_sqe,
      input fw_ev_valid,
      output fw_ev_ready,
      input fw_ev_dw0,
      input fw_unmask_valid,
      input fw_unmask_type,
      input fw_log_rd_valid,
      input fw_log_rd_addr,
      output fw_log_rvalid,
      output fw_log_rdata,
      output log_count
  );

  modport decode(
      output cmd_valid,
      input cmd_ready,
      output cmd_aer,
      output cmd_ctx,
      output cmd_cid,
      output cmd_cdw10,
      input arm_valid,
      input arm_sqid,
      input arm_cid,
      output dec_hit_valid,
      output dec_hit_idx,
      output dec_pass_valid,
      output dec_pass_sqid,
      output dec_pass_wait
  );

  modport xfer(
      input arm_valid,
      input arm_sqid,
      input arm_cid,
      output xfer_hit_valid,
      output xfer_hit_idx,
      output xfer_pop
  );

  modport queue(
      output sq_live,
      output sqdb_valid,
      output sqdb_qid,
      output sqdb_added,
      input aer_out,
      output dberr_valid,
      output dberr_value,
      output dberr_cq,
      output dberr_qid
  );

  modport ctx(input aer_out, input ent_rd_valid, input ent_rd_ctx, output ent_rd_sqe);

  modport cpl(
      output log_valid,
      output log_ctx,
      output log_sqid,
      output log_cid,
      output log_status,
      output log_phase,
      output log_loc,
      output log_blk
  );

  modport mbox(
      output fw_ev_valid,
      input fw_ev_ready,
      output fw_ev_dw0,
      output fw_unmask_valid,
      output fw_unmask_type,
      output fw_log_rd_valid,
      output fw_log_rd_addr,
      input fw_log_rvalid,
      input fw_log_rdata,
      input log_count
  );
endinterface
