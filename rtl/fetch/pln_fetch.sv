// SQ fetch: arbitration, entry claims, context reservation, fetch reads and the entry buffer.
module pln_fetch
  import pln_pkg::*;
#(
    parameter int unsigned NumIoq = 64
) (
    input logic               clk,
    input logic               rst_n,
          pln_ctrl_if.fetch   ctrl_if,
          pln_queue_if.fetch  queue_if,
          pln_decode_if.fetch decode_if,
          pln_ctx_if.fetch    ctx_if,
          pln_dma_if.fetch    dma_if,
          pln_fetch_if.fetch  fetch_if
);

  localparam int unsigned NumTags = 4;
  localparam int unsigned TagW = 2;
  localparam int unsigned EntW = 2;  // entry within a fetch
  localparam int unsigned BeatW = 2;  // beat within an entry
  localparam int unsigned RxCntW = EntW + BeatW + 1;
  localparam int unsigned BufDepth = NumTags * MaxBatch;
  localparam int unsigned BeatsPerEnt = SqeBits / DataW;
  localparam logic [2:0] AmsWrrUrgent = 3'b001;

  typedef enum logic [1:0] {
    CLAIM_IDLE,
    CLAIM_REQ,
    CLAIM_WAIT
  } claim_state_e;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_POP,
    ISSUE_REQ
  } issue_state_e;

  typedef struct packed {
    logic [QidW-1:0] sqid;
    logic [2:0]      n;
    logic [63:0]     addr;
    logic            deleting;
  } grant_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [QidW-1:0] sqid;
    logic [2:0]      n;
  } fdone_t;

  logic clr;
  logic halt;

  assign clr  = ctrl_if.init_req;
  assign halt = ctrl_if.halt;

  // POOL ROOM
  // Contexts granted but not yet popped are held back from the next claim.
  logic [   3:0] res_io;
  logic [   3:0] res_adm;
  logic [CtxW:0] io_room;
  logic [   4:0] adm_room;
  logic [   2:0] burst_max;
  logic          io_ok_q;
  logic          adm_ok_q;

  assign io_room  = ctx_if.io_free - (CtxW + 1)'(res_io);
  assign adm_room = 5'(ctx_if.adm_free) - 5'(res_adm);

  always_comb begin
    case (decode_if.arb_burst)
      3'd0: burst_max = 3'd1;
      3'd1: burst_max = 3'd2;
      default: burst_max = 3'd4;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      io_ok_q  <= 1'b0;
      adm_ok_q <= 1'b0;
    end else begin
      io_ok_q  <= (io_room != '0);
      adm_ok_q <= (adm_room != '0);
    end
  end

  // ARBITER
  logic            pick_valid;
  logic [QidW-1:0] pick_sqid;
  logic            pick_take;

  pln_fetch_arb #(
      .NumIoq(NumIoq)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clr),
      .sq_ready  (queue_if.sq_ready),
      .sq_prio   (queue_if.sq_prio),
      .adm_ok    (adm_ok_q),
      .io_ok     (io_ok_q),
      .wrr_en    (ctrl_if.ams == AmsWrrUrgent),
      .arb_hpw   (decode_if.arb_hpw),
      .arb_mpw   (decode_if.arb_mpw),
      .arb_lpw   (decode_if.arb_lpw),
      .pick_valid(pick_valid),
      .pick_sqid (pick_sqid),
      .take      (pick_take)
  );

  // CLAIM
  // One claim is outstanding at a time. After its grant the arbiter pipeline
  // is given two cycles to see the SQ state and pointer the grant left behind.
  claim_state_e            claim_state;
  logic         [     1:0] settle;
  logic         [QidW-1:0] claim_sqid;
  logic         [     2:0] claim_max;
  logic         [  CtxW:0] pick_room;
  logic         [     2:0] pick_max;
  logic                    grant_push;
  // One claim is outstanding, so a grant always finds room. The bound checker
  // asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    gq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     1:0] gq_count;
  logic                    gq_valid;
  logic                    gq_pop;
  grant_t                  gq_in;
  grant_t                  gq_head;

  assign pick_room = (pick_sqid == '0) ? (CtxW + 1)'(adm_room) : io_room;

  always_comb begin
    pick_max = burst_max;
    if (pick_room < (CtxW + 1)'(pick_max)) pick_max = 3'(pick_room);
  end

  assign pick_take = (claim_state == CLAIM_IDLE) && ctrl_if.fetch_en && !halt &&
      (settle == '0) && pick_valid && (pick_max != '0) && (gq_count < 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      claim_state <= CLAIM_IDLE;
      settle      <= '0;
      claim_sqid  <= '0;
      claim_max   <= '0;
    end else begin
      if (settle != '0) settle <= settle - 1'b1;
      case (claim_state)
        CLAIM_IDLE: begin
          if (pick_take) begin
            claim_state <= CLAIM_REQ;
            claim_sqid  <= pick_sqid;
            claim_max   <= pick_max;
          end
        end
        CLAIM_REQ: begin
          if (queue_if.claim_ready) begin
            if (queue_if.grant_valid) begin
              claim_state <= CLAIM_IDLE;
              settle      <= 2'd2;
            end else begin
              claim_state <= CLAIM_WAIT;
            end
          end
        end
        default: begin
          if (queue_if.grant_valid) begin
            claim_state <= CLAIM_IDLE;
            settle      <= 2'd2;
          end
        end
      endcase
    end
  end

  assign queue_if.claim_valid = (claim_state == CLAIM_REQ);
  assign queue_if.claim_sqid  = claim_sqid;
  assign queue_if.claim_max   = claim_max;

  // GRANT QUEUE
  assign grant_push           = queue_if.grant_valid;
  assign gq_in.sqid           = queue_if.grant_sqid;
  assign gq_in.n              = queue_if.grant_n;
  assign gq_in.addr           = queue_if.grant_addr;
  assign gq_in.deleting       = queue_if.grant_deleting;

  pln_fifo #(
      .Width($bits(grant_t)),
      .Depth(2)
  ) u_grant_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .in_valid (grant_push),
      .in_ready (gq_in_ready),
      .in_data  (gq_in),
      .out_valid(gq_valid),
      .out_ready(gq_pop),
      .out_data (gq_head),
      .count    (gq_count)
  );

  // ISSUE
  // Under halt the grants are dropped and a read not yet taken is withdrawn,
  // because pln_dma takes no new request. The contexts already popped are
  // returned by init_req.
  issue_state_e                                       issue_state;
  logic         [   TagW-1:0]                         issue_tag;
  logic         [   EntW-1:0]                         pop_idx;
  logic                                               head_adm;
  logic                                               ctx_avail;
  logic         [   CtxW-1:0]                         ctx_head;
  logic                                               ctx_pop;
  logic         [NumTags-1:0]                         tag_busy;
  logic         [NumTags-1:0][    QidW-1:0]           tag_sqid;
  logic         [NumTags-1:0][         2:0]           tag_n;
  logic         [NumTags-1:0]                         tag_deleting;
  logic         [NumTags-1:0]                         tag_err;
  logic         [NumTags-1:0]                         tag_rx_done;
  logic         [NumTags-1:0]                         tag_moved;  // SQ head past the batch
  logic         [NumTags-1:0][  RxCntW-1:0]           tag_beats;
  logic         [NumTags-1:0][         2:0]           tag_sent;
  logic         [NumTags-1:0][MaxBatch-1:0][CtxW-1:0] tag_ctx;
  logic                                               tag_free_any;
  logic         [   TagW-1:0]                         tag_free_idx;
  logic                                               issue_fire;

  always_comb begin
    tag_free_any = 1'b0;
    tag_free_idx = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (!tag_busy[t]) begin
        tag_free_any = 1'b1;
        tag_free_idx = TagW'(t);
      end
    end
  end

  assign head_adm = (gq_head.sqid == '0);
  assign ctx_avail = head_adm ? ctx_if.adm_avail : ctx_if.io_avail;
  assign ctx_head = head_adm ? ctx_if.adm_ctx : ctx_if.io_ctx;
  assign ctx_pop = (issue_state == ISSUE_POP) && ctx_avail && !halt;

  assign ctx_if.adm_pop = ctx_pop && head_adm;
  assign ctx_if.io_pop = ctx_pop && !head_adm;

  assign issue_fire = dma_if.frd_valid && dma_if.frd_ready;
  assign gq_pop = gq_valid &&
      (halt || ((issue_state == ISSUE_IDLE) && (gq_head.n == '0)) || issue_fire);

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      issue_state <= ISSUE_IDLE;
      issue_tag   <= '0;
      pop_idx     <= '0;
    end else begin
      case (issue_state)
        ISSUE_IDLE: begin
          if (gq_valid && (gq_head.n != '0) && tag_free_any && !halt) begin
            issue_state <= ISSUE_POP;
            issue_tag   <= tag_free_idx;
            pop_idx     <= '0;
          end
        end
        ISSUE_POP: begin
          if (halt) begin
            issue_state <= ISSUE_IDLE;
          end else if (ctx_avail) begin
            pop_idx <= pop_idx + 1'b1;
            if (3'(pop_idx) + 3'd1 == gq_head.n) issue_state <= ISSUE_REQ;
          end
        end
        default: begin
          if (dma_if.frd_ready || halt) issue_state <= ISSUE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_pop) tag_ctx[issue_tag][pop_idx] <= ctx_head;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      res_io  <= '0;
      res_adm <= '0;
    end else begin
      res_io <= res_io + ((grant_push && (gq_in.sqid != '0)) ? 4'(gq_in.n) : 4'd0) -
          4'(ctx_if.io_pop);
      res_adm <= res_adm + ((grant_push && (gq_in.sqid == '0)) ? 4'(gq_in.n) : 4'd0) -
          4'(ctx_if.adm_pop);
    end
  end

  assign dma_if.frd_valid = (issue_state == ISSUE_REQ) && !halt;
  assign dma_if.frd_addr  = gq_head.addr;
  assign dma_if.frd_bytes = LenW'({gq_head.n, 6'b0});
  assign dma_if.frd_sqid  = gq_head.sqid;
  assign dma_if.frd_tag   = issue_tag;

  // RETURNS
  // Returns are always taken under halt and the SQ head is left alone, since
  // init_req clears the queue state.
  logic              rx_fire;
  logic   [TagW-1:0] rx_tag;
  logic              fd_in_ready;
  logic              fd_valid;
  fdone_t            fd_in;
  fdone_t            fd_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [     2:0] fd_count;  // checker only
  /* verilator lint_on UNUSEDSIGNAL */
  logic              cfs_pulse;

  assign rx_tag = dma_if.frsp_tag;
  assign dma_if.frsp_ready = fd_in_ready || halt;
  assign rx_fire = dma_if.frsp_valid && dma_if.frsp_ready;
  assign fd_in.tag = rx_tag;
  assign fd_in.sqid = tag_sqid[rx_tag];
  assign fd_in.n = tag_n[rx_tag];

  pln_fifo #(
      .Width($bits(fdone_t)),
      .Depth(NumTags)
  ) u_fdone_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .in_valid (rx_fire && dma_if.frsp_last && !halt),
      .in_ready (fd_in_ready),
      .in_data  (fd_in),
      .out_valid(fd_valid),
      .out_ready(queue_if.fdone_ready),
      .out_data (fd_head),
      .count    (fd_count)
  );

  assign queue_if.fdone_valid = fd_valid;
  assign queue_if.fdone_sqid  = fd_head.sqid;
  assign queue_if.fdone_n     = fd_head.n;

  // HEAD MOVED
  // pln_queue takes one fdone at a time and pulses fdone_moved when it is
  // granted, so one register holds the tag in between. A batch's entries
  // wait for that pulse, so that the CQE of a command that decode completes
  // at once still reports a head past its own entry.
  logic [TagW-1:0] fd_wait_tag;

  always_ff @(posedge clk) begin
    if (fd_valid && queue_if.fdone_ready) fd_wait_tag <= fd_head.tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) cfs_pulse <= 1'b0;
    else cfs_pulse <= rx_fire && dma_if.frsp_err;
  end

  assign ctrl_if.cfs_fetch = cfs_pulse;

  // ENTRY BUFFER
  localparam int unsigned BufAddrW = $clog2(BufDepth);

  logic                buf_wr_en;
  logic [BufAddrW-1:0] buf_wr_addr;
  logic [ SqeBits-1:0] buf_wr_mask;
  logic [ SqeBits-1:0] buf_wr_data;
  logic                buf_rd_en;
  logic [BufAddrW-1:0] buf_rd_addr;
  logic [ SqeBits-1:0] buf_rd_data;
  logic [   BeatW-1:0] rx_lane;

  assign rx_lane     = tag_beats[rx_tag][BeatW-1:0];
  assign buf_wr_en   = rx_fire;
  assign buf_wr_addr = {rx_tag, tag_beats[rx_tag][BeatW+:EntW]};
  assign buf_wr_data = {BeatsPerEnt{dma_if.frsp_data}};

  always_comb begin
    buf_wr_mask = '0;
    buf_wr_mask[rx_lane*DataW+:DataW] = '1;
  end

  pln_ram_1r1w #(
      .Depth(BufDepth),
      .Width(SqeBits)
  ) u_buf_ram (
      .clk    (clk),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_mask(buf_wr_mask),
      .wr_data(buf_wr_data)
  );

  // DELIVERY ORDER
  // Fetches are handed to decode in issue order, so entries of one SQ never
  // pass each other even when their fetches return out of order.
  logic            order_valid;
  logic [TagW-1:0] order_tag;
  logic            order_load;
  // A fetch is issued only with a free tag, so the order queue never fills.
  // The bound checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     2:0] order_count;
  logic            order_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  pln_fifo #(
      .Width(TagW),
      .Depth(NumTags)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .in_valid (issue_fire),
      .in_ready (order_in_ready),
      .in_data  (issue_tag),
      .out_valid(order_valid),
      .out_ready(order_load),
      .out_data (order_tag),
      .count    (order_count)
  );

  // HEAD REGISTER
  // The head is refilled only once it is empty, which keeps the send decision
  // off the FIFO pointers at the cost of one cycle between fetches.
  logic            head_valid;
  logic [TagW-1:0] head_tag;
  logic            head_done;

  assign order_load = !head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      head_valid <= 1'b0;
      head_tag   <= '0;
    end else if (!head_valid) begin
      head_valid <= order_valid;
      head_tag   <= order_tag;
    end else if (head_done) begin
      head_valid <= 1'b0;
    end
  end

  // PER-TAG DECISION
  logic [NumTags-1:0] tag_ready;  // next entry fully received
  logic [NumTags-1:0] tag_last;
  logic [NumTags-1:0] tag_drop;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      tag_ready[t] = !tag_err[t] && (tag_moved[t] || halt) &&
          (tag_beats[t] >= RxCntW'({tag_sent[t][EntW-1:0], BeatW'(0)} + BeatsPerEnt));
      tag_last[t] = (3'(tag_sent[t][EntW-1:0]) + 3'd1 == tag_n[t]);
      tag_drop[t] = tag_err[t] && tag_rx_done[t];
    end
  end

  // SEND
  logic [EntW-1:0] send_idx;
  logic            send_ready;
  logic            send_last;
  logic            send;
  logic            drop;
  logic            out_valid;
  logic [QidW-1:0] out_sqid;
  logic [CtxW-1:0] out_ctx;
  logic            out_deleting;

  assign send_idx = tag_sent[head_tag][EntW-1:0];
  assign send_ready = head_valid && tag_ready[head_tag];
  assign send_last = tag_last[head_tag];
  assign send = send_ready && (!out_valid || fetch_if.ent_ready);
  assign drop = head_valid && tag_drop[head_tag];
  assign head_done = (send && send_last) || drop;
  assign buf_rd_en = send;
  assign buf_rd_addr = {head_tag, send_idx};

  // Under halt entries still leave the buffer in order, but they are dropped
  // instead of presented, which keeps halt off the tag release path.
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      out_valid <= 1'b0;
    end else if (send && !halt) begin
      out_valid <= 1'b1;
    end else if (fetch_if.ent_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out_sqid     <= tag_sqid[head_tag];
      out_ctx      <= tag_ctx[head_tag][send_idx];
      out_deleting <= tag_deleting[head_tag];
    end
  end

  assign fetch_if.ent_valid    = out_valid;
  assign fetch_if.ent_sqid     = out_sqid;
  assign fetch_if.ent_ctx      = out_ctx;
  assign fetch_if.ent_deleting = out_deleting;
  assign fetch_if.ent_sqe      = buf_rd_data;

  // TAG STATE
  // The counters of a free tag are held at zero rather than cleared at issue.
  // frd_ready comes late from the split engine of pln_dma, and a free tag
  // neither receives nor sends, so only the busy bit waits for it.
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      tag_busy    <= '0;
      tag_err     <= '0;
      tag_rx_done <= '0;
      tag_moved   <= '0;
      tag_beats   <= '0;
      tag_sent    <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (issue_fire && (issue_tag == TagW'(t))) begin
          tag_busy[t] <= 1'b1;
        end
        if (!tag_busy[t]) begin
          tag_err[t]     <= 1'b0;
          tag_rx_done[t] <= 1'b0;
          tag_moved[t]   <= 1'b0;
          tag_beats[t]   <= '0;
          tag_sent[t]    <= '0;
        end
        if (rx_fire && (rx_tag == TagW'(t))) begin
          tag_beats[t] <= tag_beats[t] + 1'b1;
          if (dma_if.frsp_err) tag_err[t] <= 1'b1;
          if (dma_if.frsp_last) tag_rx_done[t] <= 1'b1;
        end
        if (queue_if.fdone_moved && (fd_wait_tag == TagW'(t))) begin
          tag_moved[t] <= 1'b1;
        end
        if (send && (head_tag == TagW'(t))) begin
          tag_sent[t] <= tag_sent[t] + 1'b1;
        end
        if (head_done && (head_tag == TagW'(t))) begin
          tag_busy[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumTags; t++) begin
      if (issue_fire && (issue_tag == TagW'(t))) begin
        tag_sqid[t]     <= gq_head.sqid;
        tag_n[t]        <= gq_head.n;
        tag_deleting[t] <= gq_head.deleting;
      end
    end
  end

  // IDLE
  // Under halt a fetch that pln_dma was still splitting is never finished, so
  // its tag stays busy until init_req. Returns are taken without condition
  // then, and dma_idle tells when the last one has come.
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= ((tag_busy == '0) || halt) && !gq_valid && (claim_state == CLAIM_IDLE) &&
          (issue_state == ISSUE_IDLE) && !out_valid && !fd_valid;
    end
  end

  assign ctrl_if.fetch_idle = idle_q;

endmodule
