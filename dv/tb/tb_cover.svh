// COVER POINTS
// Plain coverpoints and crosses only, because Verilator takes no more.

// I/O command against the format of its namespace
covergroup cg_io_command with function sample (
    int unsigned opcode, int unsigned lbads, int unsigned meta, int unsigned pit
);
  option.per_instance = 1;
  cp_opcode: coverpoint opcode {
    bins flush = {8'h00};
    bins write = {8'h01};
    bins read = {8'h02};
    bins compare = {8'h05};
    bins write_zeroes = {8'h08};
    bins unknown = {[8'h09 : 8'hFF], 8'h03, 8'h04, 8'h06, 8'h07};
  }
  cp_lbads: coverpoint lbads {bins b512 = {512}; bins b4096 = {4096};}
  cp_meta: coverpoint meta {bins none = {0}; bins extended = {1}; bins separate = {2};}
  cp_pit: coverpoint pit {bins off = {0}; bins type1 = {1}; bins type2 = {2}; bins type3 = {3};}
  x_opcode_lbads_meta: cross cp_opcode, cp_lbads, cp_meta;
  x_opcode_pit: cross cp_opcode, cp_pit;
endgroup

covergroup cg_admin_command with function sample (int unsigned opcode);
  option.per_instance = 1;
  cp_opcode: coverpoint opcode {
    bins delete_sq = {8'h00};
    bins create_sq = {8'h01};
    bins get_log = {8'h02};
    bins delete_cq = {8'h04};
    bins create_cq = {8'h05};
    bins identify = {8'h06};
    bins abort = {8'h08};
    bins set_features = {8'h09};
    bins get_features = {8'h0A};
    bins async_event = {8'h0C};
    bins other = {8'h03, 8'h07, 8'h0B, [8'h0D : 8'hFF]};
  }
endgroup

// PRP layout of a data transfer
localparam int unsigned PrpFirstOnly = 0;
localparam int unsigned PrpTwoPages = 1;
localparam int unsigned PrpList = 2;
localparam int unsigned PrpChained = 3;

covergroup cg_prp with function sample (int unsigned layout, int unsigned opcode, bit offset);
  option.per_instance = 1;
  cp_layout: coverpoint layout {
    bins first_only = {PrpFirstOnly};
    bins two_pages = {PrpTwoPages};
    bins list = {PrpList};
    bins chained = {PrpChained};
  }
  cp_opcode: coverpoint opcode {bins write = {8'h01}; bins read = {8'h02}; bins compare = {8'h05};}
  cp_offset: coverpoint offset {bins aligned = {0}; bins dword = {1};}
  x_layout_opcode_offset: cross cp_layout, cp_opcode, cp_offset;
endgroup

// Completion status without DNR and M, on the admin or an I/O queue. The
// queue, feature, Abort and AER statuses and Command Sequence Error come only
// from admin commands, and the LBA, PRP offset, SGL, PI and media statuses and
// Aborted due to SQ Deletion only from I/O commands. Each queue samples its
// own statuses, because Verilator takes no ignore bins in a cross.
covergroup cg_status with function sample (int unsigned status, bit io);
  option.per_instance = 1;
  cp_admin: coverpoint status iff (!io) {
    bins success = {'h000};
    bins invalid_opcode = {'h001};
    bins invalid_field = {'h002};
    bins data_transfer = {'h004};
    bins abort_requested = {'h007};
    bins invalid_namespace = {'h00B};
    bins sequence_error = {'h00C};
    bins cq_invalid = {'h100};
    bins invalid_qid = {'h101};
    bins invalid_qsize = {'h102};
    bins abort_limit = {'h103};
    bins aer_limit = {'h105};
    bins invalid_vector = {'h108};
    bins invalid_qdelete = {'h10C};
    bins not_saveable = {'h10D};
  }
  cp_io: coverpoint status iff (io) {
    bins success = {'h000};
    bins invalid_opcode = {'h001};
    bins invalid_field = {'h002};
    bins data_transfer = {'h004};
    bins abort_requested = {'h007};
    bins aborted_sq_deleted = {'h008};
    bins invalid_namespace = {'h00B};
    bins sgl_segment_invalid = {'h00D};
    bins data_sgl_length = {'h00F};
    bins meta_sgl_length = {'h010};
    bins sgl_type_invalid = {'h011};
    bins prp_offset = {'h013};
    bins lba_range = {'h080};
    bins invalid_pi = {'h181};
    bins write_fault = {'h280};
    bins unrecovered_read = {'h281};
    bins guard = {'h282};
    bins application_tag = {'h283};
    bins reference_tag = {'h284};
    bins compare_failure = {'h285};
    bins storage_tag = {'h288};
  }
endgroup

// A queue pointer that wraps, by queue kind and size
covergroup cg_wrap with function sample (bit cq, bit io, int unsigned entries);
  option.per_instance = 1;
  cp_kind: coverpoint cq {bins sq = {0}; bins cq = {1};}
  cp_queue: coverpoint io {bins admin = {0}; bins io = {1};}
  cp_entries: coverpoint entries {
    bins few = {[2 : 4]};
    bins some = {[5 : 64]};
    bins many = {[65 : 4096]};
  }
  x_kind_queue_entries: cross cp_kind, cp_queue, cp_entries;
endgroup

// Mask state of the vector when a CQE write of a CQ with interrupts completes
covergroup cg_msix_event with function sample (bit vector_mask, bit function_mask, bit enable);
  option.per_instance = 1;
  cp_vector_mask: coverpoint vector_mask;
  cp_function_mask: coverpoint function_mask;
  cp_enable: coverpoint enable;
  x_masks: cross cp_vector_mask, cp_function_mask;
endgroup

// A vector unmasked with or without events that came while it was masked
covergroup cg_msix_unmask with function sample (bit events);
  option.per_instance = 1;
  cp_events: coverpoint events;
endgroup

// PROTECTION INFORMATION
// A Read, Write or Compare on a namespace with PI, by what the block does
// with the PI of each block. The format is the one the host had given the
// namespace when it submitted the command.
localparam int unsigned PiInsert = 0;
localparam int unsigned PiStrip = 1;
localparam int unsigned PiOverwrite = 2;
localparam int unsigned PiCheckPass = 3;
localparam int unsigned PiPlainPass = 4;

// Sampled on success only, so the action ran over every block.
covergroup cg_pi_mode with function sample (
    int unsigned pif, int unsigned pit, bit first, int unsigned mode
);
  option.per_instance = 1;
  cp_guard: coverpoint pif {bins guard16 = {0}; bins guard64 = {2};}
  cp_type: coverpoint pit {bins type1 = {1}; bins type2 = {2}; bins type3 = {3};}
  cp_place: coverpoint first {bins last = {0}; bins first = {1};}
  cp_mode: coverpoint mode {
    bins insert = {PiInsert};
    bins strip = {PiStrip};
    bins overwrite = {PiOverwrite};
    bins check_pass = {PiCheckPass};
    bins plain_pass = {PiPlainPass};
  }
  x_guard_type_place_mode: cross cp_guard, cp_type, cp_place, cp_mode;
endgroup

// Storage tag size of a 64-bit guard command that moved its data, and the
// PRCHK values that come with STC where the format has a storage tag.
covergroup cg_pi64_tags with function sample (int unsigned sts, bit stc, int unsigned prchk);
  option.per_instance = 1;
  cp_sts: coverpoint sts {
    bins none = {0};
    bins short_tag = {[1 : 31]};
    bins long_tag = {[32 : 47]};
    bins no_reference = {48};
  }
  cp_stc_prchk: coverpoint prchk iff (stc && sts != 0) {
    bins prchk0 = {0};
    bins prchk1 = {1};
    bins prchk2 = {2};
    bins prchk3 = {3};
    bins prchk4 = {4};
    bins prchk5 = {5};
    bins prchk6 = {6};
    bins prchk7 = {7};
  }
endgroup

// Check errors by guard format. The 16-bit guard has no storage tag.
covergroup cg_pi_error with function sample (int unsigned pif, int unsigned status);
  option.per_instance = 1;
  cp_guard16: coverpoint status iff (pif == 0) {
    bins guard = {'h282};
    bins application_tag = {'h283};
    bins reference_tag = {'h284};
  }
  cp_guard64: coverpoint status iff (pif == 2) {
    bins guard = {'h282};
    bins application_tag = {'h283};
    bins reference_tag = {'h284};
    bins storage_tag = {'h288};
  }
endgroup

// DATASET MANAGEMENT
// Every completion of a Dataset Management command with PSDT 00b, 01b or 10b.
covergroup cg_dsm with function sample (bit ad, int unsigned nr, bit sgl, int unsigned status);
  option.per_instance = 1;
  cp_ad: coverpoint ad {bins clear = {0}; bins set = {1};}
  cp_nr: coverpoint nr {bins one = {0}; bins some = {[1 : 254]}; bins all = {255};}
  cp_psdt: coverpoint sgl {bins prp = {0}; bins sgl = {1};}
  cp_outcome: coverpoint status {
    bins success = {'h000};
    bins lba_range = {'h080};
    bins data_transfer = {'h004};
    bins sgl_error = {'h00D, 'h00F, 'h011};
    bins aborted = {'h007, 'h008};
  }
endgroup

cg_io_command    cover_io = new();
cg_admin_command cover_admin = new();
cg_prp           cover_prp = new();
cg_status        cover_status = new();
cg_wrap          cover_wrap = new();
cg_msix_event    cover_msix = new();
cg_msix_unmask   cover_unmask = new();
cg_pi_mode       cover_pi_mode = new();
cg_pi64_tags     cover_pi64_tags = new();
cg_pi_error      cover_pi_error = new();
cg_dsm           cover_dsm = new();

// what the completion of an I/O command is sampled against, by command key
typedef struct {
  int unsigned opcode;
  bit          has_pi;
  int unsigned pif;
  int unsigned pit;
  bit          first;
  int unsigned sts;
  int unsigned mode;
  bit          stc;
  int unsigned prchk;
  bit          ad;
  int unsigned nr;
  bit          sgl;
} cover_cmd_t;

cover_cmd_t      cover_cmds[int unsigned];

int unsigned     masked_events[NumVec];

function automatic void cover_submit(int unsigned sqid, sqe_t sqe);
  int unsigned opcode;
  int unsigned nsid;
  opcode = sqe[0] & 'hFF;
  nsid   = sqe[1];
  if (sqid == 0) begin
    cover_admin.sample(opcode);
    return;
  end
  cover_note(cmd_key(sqid, sqe[0] >> 16), sqe);
  if (nsid < 1 || nsid > NumNs) return;
  cover_io.sample(opcode, ns_data_bytes(nsid), ns_ms[nsid-1] == 0 ? 0 : (ns_ext[nsid-1] ? 1 : 2),
                  ns_pit[nsid-1]);
endfunction

function automatic void cover_note(int unsigned key, sqe_t sqe);
  cover_cmd_t  note;
  int unsigned nsid;
  int unsigned n;
  bit          pract;
  // a command that a reset dropped may have left its CID behind
  cover_cmds.delete(key);
  note = '{default: 0};
  note.opcode = sqe[0] & 'hFF;
  nsid = sqe[1];
  if (note.opcode == pln_pkg::OPC_NVM_DSM) begin
    if (sqe[0][15:14] == 2'b11) return;
    note.ad = sqe[11][pln_pkg::DsmAdBit];
    note.nr = sqe[10] & 'hFF;
    note.sgl = sqe[0][15:14] != 0;
    cover_cmds[key] = note;
    return;
  end
  if (nsid < 1 || nsid > NumNs) return;
  if (note.opcode != pln_pkg::OPC_NVM_READ && note.opcode != pln_pkg::OPC_NVM_WRITE &&
      note.opcode != pln_pkg::OPC_NVM_COMPARE && note.opcode != pln_pkg::OPC_NVM_WRITE_ZEROES)
    return;
  n = nsid - 1;
  note.has_pi = ns_pit[n] != 0;
  note.pif = ns_pif[n];
  note.pit = ns_pit[n];
  note.first = ns_pi_first[n];
  note.sts = ns_sts[n];
  note.stc = sqe[12][24];
  note.prchk = sqe[12][28:26];
  pract = sqe[12][29];

  // the actions of the End-to-end protection table
  if (pract && ns_ms[n] == ns_pi_bytes(nsid))
    note.mode = (note.opcode == pln_pkg::OPC_NVM_READ) ? PiStrip : PiInsert;
  else if (pract && note.opcode != pln_pkg::OPC_NVM_READ) note.mode = PiOverwrite;
  else note.mode = (note.prchk != 0) ? PiCheckPass : PiPlainPass;
  cover_cmds[key] = note;
endfunction

// A completion of a command that cover_note kept. Data moved when the status
// is success or one of the media and check errors (SCT 2h).
function automatic void cover_complete(int unsigned key, int unsigned status);
  cover_cmd_t note;
  bit         moved;
  if (!cover_cmds.exists(key)) return;
  note = cover_cmds[key];
  cover_cmds.delete(key);
  if (note.opcode == pln_pkg::OPC_NVM_DSM) begin
    cover_dsm.sample(note.ad, note.nr, note.sgl, status);
    return;
  end
  if (!note.has_pi) return;
  moved = status == 'h000 || status[10:8] == 3'h2;
  cover_pi_error.sample(note.pif, status);
  if (note.opcode == pln_pkg::OPC_NVM_WRITE_ZEROES) return;
  if (status == 'h000) cover_pi_mode.sample(note.pif, note.pit, note.first, note.mode);
  if (moved && note.pif == 2)
    cover_pi64_tags.sample(note.sts, note.stc && note.mode != PiInsert &&
                           note.mode != PiOverwrite, note.prchk);
endfunction

function automatic void cover_layout(int unsigned opcode, longint unsigned prp1);
  int unsigned layout;
  if (last_list_pages.size() > 1) layout = PrpChained;
  else if (last_list_pages.size() == 1) layout = PrpList;
  else if (last_data_pages.size() == 2) layout = PrpTwoPages;
  else layout = PrpFirstOnly;
  cover_prp.sample(layout, opcode, prp1[11:0] != 0);
endfunction

// Each good CQE write response of a CQ with interrupts is an MSI-X event.
always @(posedge clk) begin
  if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bid[IdW-1-:2] == 2'd3 &&
      m_axi_bresp == pln_pkg::AXI_RESP_OKAY) begin
    int unsigned cqid;
    int unsigned vector;
    cqid = m_axi_bid[IdW-3:0];
    if (cqid < NumQ && cq_ien[cqid]) begin
      vector = cq_vector[cqid];
      cover_msix.sample(u_msix.table_mask[vector], cfg_msix_fmask, cfg_msix_en);
      if (u_msix.table_mask[vector] || cfg_msix_fmask) masked_events[vector]++;
    end
  end
end

function automatic void cover_unmask_vector(int unsigned vector);
  cover_unmask.sample(masked_events[vector] != 0);
  masked_events[vector] = 0;
endfunction

function automatic void cover_report();
  $display("cover: io_command %0.1f%%", cover_io.get_inst_coverage());
  $display("cover: admin_command %0.1f%%", cover_admin.get_inst_coverage());
  $display("cover: prp %0.1f%%", cover_prp.get_inst_coverage());
  $display("cover: status %0.1f%%", cover_status.get_inst_coverage());
  $display("cover: wrap %0.1f%%", cover_wrap.get_inst_coverage());
  $display("cover: msix_event %0.1f%%", cover_msix.get_inst_coverage());
  $display("cover: msix_unmask %0.1f%%", cover_unmask.get_inst_coverage());
  $display("cover: sgl %0.1f%%", cover_sgl_cg.get_inst_coverage());
  $display("cover: pi_mode %0.1f%%", cover_pi_mode.get_inst_coverage());
  $display("cover: pi64_tags %0.1f%%", cover_pi64_tags.get_inst_coverage());
  $display("cover: pi_error %0.1f%%", cover_pi_error.get_inst_coverage());
  $display("cover: dsm %0.1f%%", cover_dsm.get_inst_coverage());
endfunction
