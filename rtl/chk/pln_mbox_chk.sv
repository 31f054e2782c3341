// Forwarding, completion, transfer and reset rules of pln_mbox.
module pln_mbox_chk
  import pln_pkg::*;
#(
    parameter int unsigned NumCtx = 264,
    parameter int unsigned NumNs  = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_req,
    input logic                       run,
    input logic                       halt,
    input logic                       fwd_valid,
    input logic                       fwd_ready,
    input logic     [ CtxW-1:0]       fwd_ctx,
    input logic                       head_valid,
    input logic     [ CtxW-1:0]       head_ctx,
    input logic                       pop,
    input logic     [     31:0]       count,
    input logic                       done,
    input logic     [ CtxW-1:0]       done_ctx,
    input logic                       mbx_valid,
    input logic                       mbx_ready,
    input cpl_req_t                   mbx_req,
    input logic                       mb_valid,
    input logic                       mb_ready,
    input logic                       mb_write,
    input logic     [      9:0]       mb_addr,
    input logic     [     31:0]       mb_wdata,
    input logic                       mrd_valid,
    input logic                       mrd_ready,
    input logic     [ CtxW-1:0]       mrd_ctx,
    input logic                       xjob_valid,
    input logic                       xjob_ready,
    input logic     [ CtxW-1:0]       xjob_ctx,
    input logic                       xres_valid,
    input logic                       xfer_busy,
    input logic                       xfer_error,
    input logic                       fw_ev_valid,
    input logic                       fw_ev_ready,
    input logic     [     31:0]       fw_ev_dw0,
    input logic                       ns_wr,
    input logic     [     13:2]       ns_wr_addr,
    input logic     [     31:0]       ns_wr_data,
    input logic     [     31:0]       ns_wr_mask,
    input ns_fmt_t  [MaxNs-1:0]       ns_fmt,
    input logic     [NumNs-1:0][31:0] ns_fmt_reg,
    input logic     [NumNs-1:0][31:0] ns_zone_reg,
    input logic                       reg_wr,
    input logic     [ZaslW-1:0]       zasl
);

  default clocking cb @(posedge clk);
  endclocking

  // CONTEXT STATES
  // Each context is in at most one of: queued, held by firmware, completion
  // sent. The sets span every tag value, so any tag indexes them directly.
  localparam int unsigned Tags = 1 << CtxW;

  logic [Tags-1:0] queued;
  logic [Tags-1:0] held;
  logic [Tags-1:0] sent;
  logic            push;
  logic            mbx_take;
  logic            job_out;  // a job was taken and has not reported its end

  assign push     = fwd_valid && fwd_ready;
  assign mbx_take = mbx_valid && mbx_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      queued <= '0;
      held   <= '0;
      sent   <= '0;
    end else begin
      if (push) queued[fwd_ctx] <= 1'b1;
      if (pop) begin
        queued[head_ctx] <= 1'b0;
        held[head_ctx]   <= 1'b1;
      end
      if (done) begin
        held[done_ctx] <= 1'b0;
        sent[done_ctx] <= 1'b1;
      end
      if (mbx_take) sent[mbx_req.ctx] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) job_out <= 1'b0;
    else if (xjob_valid && xjob_ready) job_out <= 1'b1;
    else if (xres_valid) job_out <= 1'b0;
  end

  // FORWARD QUEUE
  a_push_new :
  assert property (disable iff (!rst_n || init_req)
      push |-> (32'(fwd_ctx) < NumCtx) && !queued[fwd_ctx] && !held[fwd_ctx] && !sent[fwd_ctx]);

  a_push_room :
  assert property (disable iff (!rst_n || init_req) push |-> count < NumCtx);

  a_pop_queued :
  assert property (disable iff (!rst_n || init_req) pop |-> head_valid && queued[head_ctx]);

  a_count_matches :
  assert property (disable iff (!rst_n || init_req) count == 32'($countones(queued)));

  a_head_queued :
  assert property (disable iff (!rst_n || init_req) head_valid |-> queued[head_ctx]);

  // COMPLETIONS
  a_done_held :
  assert property (disable iff (!rst_n || init_req) done |-> held[done_ctx]);

  a_cpl_once :
  assert property (disable iff (!rst_n || init_req) mbx_valid |-> sent[mbx_req.ctx]);

  a_mbx_stable :
  assert property (disable iff (!rst_n || init_req)
      mbx_valid && !mbx_ready |=> mbx_valid && $stable(
      mbx_req
  ));

  a_done_running :
  assert property (disable iff (!rst_n) done |-> run && !halt && !xfer_busy);

  // TRANSFERS
  a_job_held :
  assert property (disable iff (!rst_n) xjob_valid |-> held[xjob_ctx] && run && !halt);

  // A reset withdraws a job that pln_xfer has not taken.
  a_job_stable :
  assert property (disable iff (!rst_n) xjob_valid && !xjob_ready |=> (xjob_valid && $stable(
      xjob_ctx
  )) || halt);

  a_res_expected :
  assert property (disable iff (!rst_n || init_req) xres_valid |-> job_out);

  // A job that init_req meets ends there with ERROR, whatever result comes
  // in the same cycle.
  a_reset_ends_job :
  assert property (disable iff (!rst_n) init_req && xfer_busy |=> !xfer_busy && xfer_error);

  // PORTS
  a_mb_stable :
  assert property (disable iff (!rst_n) mb_valid && !mb_ready |=> mb_valid && $stable(
      {mb_write, mb_addr, mb_wdata}
  ));

  a_mrd_stable :
  assert property (disable iff (!rst_n) mrd_valid && !mrd_ready |=> mrd_valid && $stable(mrd_ctx));

  a_ev_stable :
  assert property (disable iff (!rst_n) fw_ev_valid && !fw_ev_ready |=> fw_ev_valid && $stable(
      fw_ev_dw0
  ));

  // NAMESPACE TABLE
  // A FMT write is merged under its byte enables and then taken or ignored as
  // a whole by the rules of the format fields.
  localparam logic [31:0] FmtBits = 32'h7F3F_7F03;

  logic        [31:0] fmt_merged;
  logic               fmt_write;
  int unsigned        fmt_ns;
  logic               fmt_check;
  logic               fmt_taken;
  int unsigned        fmt_ns_q;
  ns_fmt_t            fmt_before;
  logic        [31:0] word_before;
  logic        [31:0] fmt_after;

  function automatic logic fmt_legal(input logic [31:0] word);
    logic       lba4k;
    logic [6:0] ms;
    logic [1:0] pit;
    logic [1:0] pif;
    logic [6:0] sts;
    lba4k = word[1];
    ms    = word[14:8];
    pit   = word[18:17];
    pif   = word[21:20];
    sts   = word[30:24];
    return (ms == 0 || (ms inside {[8 : 64]} && ms % 4 == 0)) &&
        (pit == 0 || ms >= (pif == 2'b10 ? 16 : 8)) &&
        ((pif == 2'b00 && sts == 0) || (pif == 2'b10 && sts <= 48 && lba4k));
  endfunction

  // Only PIF 00b and 10b can be held, so pi64 gives PIF.
  function automatic logic [31:0] fmt_word(input ns_fmt_t f);
    logic [31:0] word;
    word        = '0;
    word[0]     = f.active;
    word[1]     = f.lba4k;
    word[14:8]  = f.ms;
    word[16]    = f.ext;
    word[18:17] = f.pit;
    word[19]    = f.pi_first;
    word[21:20] = {f.pi64, 1'b0};
    word[29:24] = f.sts;
    return word;
  endfunction

  assign fmt_ns = 32'(ns_wr_addr[7:4]);
  assign fmt_write = ns_wr && (ns_wr_addr[13:8] == 6'h01) && (ns_wr_addr[3:2] == 2'd2) &&
      (fmt_ns < NumNs);
  assign fmt_merged = ((ns_fmt_reg[fmt_ns] & ~ns_wr_mask) | (ns_wr_data & ns_wr_mask)) & FmtBits;

  always_ff @(posedge clk) begin
    if (!rst_n) fmt_check <= 1'b0;
    else fmt_check <= fmt_write;
    fmt_taken   <= fmt_legal(fmt_merged);
    fmt_ns_q    <= fmt_ns;
    fmt_before  <= ns_fmt[fmt_ns];
    word_before <= ns_fmt_reg[fmt_ns];
    fmt_after   <= fmt_merged;
  end

  a_fmt_ignored :
  assert property (disable iff (!rst_n)
      fmt_check && !fmt_taken |-> ns_fmt_reg[fmt_ns_q] == word_before && ns_fmt[fmt_ns_q] == fmt_before);

  a_fmt_taken :
  assert property (disable iff (!rst_n)
      fmt_check && fmt_taken |-> ns_fmt_reg[fmt_ns_q] == fmt_after &&
      ns_fmt[fmt_ns_q].nsze == fmt_before.nsze && ns_fmt[fmt_ns_q].lbstm == fmt_before.lbstm);

  for (genvar n = 0; n < NumNs; n++) begin : g_ns
    a_fmt_legal :
    assert property (disable iff (!rst_n) fmt_legal(
        ns_fmt_reg[n]
    ) && fmt_word(
        ns_fmt[n]
    ) == ns_fmt_reg[n]);
  end

  // ZONE REGISTERS
  // A ZONE write is merged like a FMT write and ignored whole when it sets
  // ZONED with ZSE outside 4 to 48. Decode sees ZSE 0 when ZONED is clear.
  localparam logic [31:0] ZoneBits = 32'h0000_3F01;

  logic        [31:0] zone_merged;
  logic               zone_write;
  logic               zone_check;
  logic               zone_taken;
  int unsigned        zone_ns_q;
  logic        [31:0] zone_before;
  logic        [31:0] zone_after;

  function automatic logic zone_legal(input logic [31:0] word);
    return !word[0] || (32'(word[13:8]) inside {[ZseMin : ZseMax]});
  endfunction

  assign zone_write = ns_wr && (ns_wr_addr[13:8] == 6'h01) && (ns_wr_addr[3:2] == 2'd3) &&
      (fmt_ns < NumNs);
  assign zone_merged = ((ns_zone_reg[fmt_ns] & ~ns_wr_mask) | (ns_wr_data & ns_wr_mask)) & ZoneBits;

  always_ff @(posedge clk) begin
    if (!rst_n) zone_check <= 1'b0;
    else zone_check <= zone_write;
    zone_taken  <= zone_legal(zone_merged);
    zone_ns_q   <= fmt_ns;
    zone_before <= ns_zone_reg[fmt_ns];
    zone_after  <= zone_merged;
  end

  a_zone_ignored :
  assert property (disable iff (!rst_n)
      zone_check && !zone_taken |-> ns_zone_reg[zone_ns_q] == zone_before);

  a_zone_taken :
  assert property (disable iff (!rst_n)
      zone_check && zone_taken |-> ns_zone_reg[zone_ns_q] == zone_after);

  a_zone_only_written :
  assert property (disable iff (!rst_n)
      !(ns_wr && (ns_wr_addr[13:8] == 6'h01) && (ns_wr_addr[3:2] == 2'd3)) |=> $stable(
      ns_zone_reg
  ));

  for (genvar n = 0; n < NumNs; n++) begin : g_zone
    logic [5:0] zse_seen;

    assign zse_seen = ns_zone_reg[n][0] ? ns_zone_reg[n][13:8] : 6'd0;

    a_zone_legal :
    assert property (disable iff (!rst_n) zone_legal(
        ns_zone_reg[n]
    ) && ((ns_zone_reg[n] & ~ZoneBits) == '0));

    a_zone_out :
    assert property (disable iff (!rst_n)
        ns_fmt[n].zoned == ns_zone_reg[n][0] && ns_fmt[n].zse == zse_seen);
  end

  for (genvar n = NumNs; n < MaxNs; n++) begin : g_unmapped
    a_unmapped :
    assert property (disable iff (!rst_n) ns_fmt[n] == '0);
  end

  // ZONE APPEND SIZE LIMIT
  // A write above 5 is ignored, and only a write changes ZASL, so a
  // controller reset keeps it.
  localparam logic [13:2] ZaslWord = 12'h008;

  logic             zasl_write;
  logic [ZaslW-1:0] zasl_merged;
  logic             zasl_check;
  logic [ZaslW-1:0] zasl_expect;

  assign zasl_write = reg_wr && (ns_wr_addr == ZaslWord);
  assign zasl_merged = (zasl & ~ns_wr_mask[ZaslW-1:0]) | (ns_wr_data[ZaslW-1:0] & ns_wr_mask[ZaslW-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) zasl_check <= 1'b0;
    else zasl_check <= zasl_write;
    zasl_expect <= (32'(zasl_merged) <= Mdts) ? zasl_merged : zasl;
  end

  a_zasl_legal :
  assert property (disable iff (!rst_n) 32'(zasl) <= Mdts);

  a_zasl_write :
  assert property (disable iff (!rst_n) zasl_check |-> zasl == zasl_expect);

  a_zasl_kept :
  assert property (disable iff (!rst_n) !zasl_write |=> $stable(zasl));

endmodule

bind pln_mbox pln_mbox_chk #(
    .NumCtx(NumCtx),
    .NumNs (NumNs)
) u_pln_mbox_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_req   (ctrl_if.init_req),
    .run        (ctrl_if.run),
    .halt       (ctrl_if.halt),
    .fwd_valid  (mbox_if.fwd_valid),
    .fwd_ready  (mbox_if.fwd_ready),
    .fwd_ctx    (mbox_if.fwd_ctx),
    .head_valid (head_valid),
    .head_ctx   (head_ctx),
    .pop        (pop),
    .count      (32'(fwd_count)),
    .done       (cpl_done),
    .done_ctx   (cpl_tag[CtxW-1:0]),
    .mbx_valid  (cpl_if.mbx_valid),
    .mbx_ready  (cpl_if.mbx_ready),
    .mbx_req    (cpl_if.mbx_req),
    .mb_valid   (stage_if.mb_valid),
    .mb_ready   (stage_if.mb_ready),
    .mb_write   (stage_if.mb_write),
    .mb_addr    (stage_if.mb_addr),
    .mb_wdata   (stage_if.mb_wdata),
    .mrd_valid  (ctx_if.mrd_valid),
    .mrd_ready  (ctx_if.mrd_ready),
    .mrd_ctx    (ctx_if.mrd_ctx),
    .xjob_valid (mbox_if.xjob_valid),
    .xjob_ready (mbox_if.xjob_ready),
    .xjob_ctx   (mbox_if.xjob_ctx),
    .xres_valid (mbox_if.xres_valid),
    .xfer_busy  (xfer_busy),
    .xfer_error (xfer_status[1]),
    .fw_ev_valid(err_if.fw_ev_valid),
    .fw_ev_ready(err_if.fw_ev_ready),
    .fw_ev_dw0  (err_if.fw_ev_dw0),
    .ns_wr      (wr_plain && wr_ns),
    .ns_wr_addr (wr_addr),
    .ns_wr_data (wr_data),
    .ns_wr_mask (wr_mask),
    .ns_fmt     (mbox_if.ns_fmt),
    .ns_fmt_reg (u_ns.fmt_reg),
    .ns_zone_reg(u_ns.zone_reg),
    .reg_wr     (wr_plain),
    .zasl       (zasl)
);
