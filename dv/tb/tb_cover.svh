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

cg_io_command    cover_io = new();
cg_admin_command cover_admin = new();
cg_prp           cover_prp = new();
cg_status        cover_status = new();
cg_wrap          cover_wrap = new();
cg_msix_event    cover_msix = new();
cg_msix_unmask   cover_unmask = new();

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
  if (nsid < 1 || nsid > NumNs) return;
  cover_io.sample(opcode, ns_data_bytes(nsid), ns_ms[nsid-1] == 0 ? 0 : (ns_ext[nsid-1] ? 1 : 2),
                  ns_pit[nsid-1]);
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
endfunction
