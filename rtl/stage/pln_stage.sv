// Staging buffer: four interleaved banks, page reservation chains, block writers, block reader and mailbox window.
module pln_stage
  import pln_pkg::*;
(
    input logic clk,
    input logic rst_n,

    pln_ctrl_if.stage  ctrl_if,
    pln_stage_if.stage stage_if
);

  localparam int unsigned DataPages = NumPages - MboxPages;
  localparam int unsigned BankW = $clog2(StageBanks);
  localparam int unsigned RowW = $clog2(StageBankDepth);
  localparam int unsigned BeatW = $clog2(PageBeats);
  localparam int unsigned FreeCntW = $clog2(DataPages + 1);
  localparam int unsigned Clients = 4;
  localparam int unsigned ClientRd = 0;
  localparam int unsigned ClientDw = 1;
  localparam int unsigned ClientBw = 2;
  localparam int unsigned ClientMb = 3;
  localparam int unsigned WrW = StageBeatW + DataW + 1 + ChanW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned LeftW = 9;

  typedef struct packed {
    logic [StageBeatW-1:0] addr;
    logic [DataW-1:0]      data;
    logic                  last;
    logic [ChanW-1:0]      chan;
  } wr_beat_t;

  typedef enum logic [1:0] {
    MB_IDLE,
    MB_READ,
    MB_WAIT,
    MB_WRITE
  } mb_state_e;

  // INIT AND FREE LIST
  logic                init_done;
  logic                filling;
  logic [   PageW-1:0] fill_page;
  logic                free_push;
  logic [   PageW-1:0] free_push_page;
  // Never full when pushed: the list holds every page once (asserted in pln_stage_chk).
  // verilator lint_off UNUSEDSIGNAL
  logic                free_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                free_pop;
  logic                free_avail;
  logic [   PageW-1:0] free_head;
  logic [FreeCntW-1:0] free_count;

  assign ctrl_if.stage_init_done = init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      filling   <= 1'b0;
      fill_page <= '0;
    end else if (ctrl_if.init_req) begin
      init_done <= 1'b0;
      filling   <= 1'b1;
      fill_page <= '0;
    end else if (filling) begin
      fill_page <= fill_page + 1'b1;
      if (fill_page == PageW'(DataPages - 1)) begin
        filling   <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  pln_fifo #(
      .Width(PageW),
      .Depth(DataPages)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (ctrl_if.init_req),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (free_push_page),
      .out_valid(free_avail),
      .out_ready(free_pop),
      .out_data (free_head),
      .count    (free_count)
  );

  // RESERVATION
  // A granted block links one page a cycle; requests wait until it is done.
  logic [BlkPagesW-1:0] link_left;
  logic [    ChanW-1:0] link_chan;
  logic                 link_fire;
  logic [    PageW-1:0] link_page;
  logic                 rsv_fire;
  logic                 rq_fire;
  // Read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic [    ChanW-1:0] rq_fire_chan;
  // verilator lint_on UNUSEDSIGNAL

  assign stage_if.rsv_ready = init_done && (link_left == '0) &&
      (free_count >= FreeCntW'(stage_if.rsv_pages));
  assign rsv_fire = stage_if.rsv_valid && stage_if.rsv_ready;
  assign rq_fire = stage_if.rd_req_valid && stage_if.rd_req_ready;
  assign rq_fire_chan = stage_if.rd_req_chan;
  assign link_fire = (link_left != '0) && free_avail;
  assign link_page = free_head;
  assign free_pop = link_fire;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      link_left <= '0;
      link_chan <= '0;
    end else if (rsv_fire) begin
      link_left <= stage_if.rsv_pages;
      link_chan <= stage_if.rsv_chan;
    end else if (link_fire) begin
      link_left <= link_left - 1'b1;
    end
  end

  // PAGE CHAINS
  // Every channel owns a list of reserved pages from head (next to read) to
  // tail (last reserved); next_page links them.
  logic [  PageW-1:0] next_page   [DataPages];
  logic [  PageW-1:0] next_row    [ NumPages];
  logic [  PageW-1:0] chain_head  [  NumChan];
  logic [  PageW-1:0] chain_tail  [  NumChan];
  logic [NumChan-1:0] chained;
  logic [  PageW-1:0] cur_page    [  NumChan];
  logic [  BeatW-1:0] cur_beat    [  NumChan];
  logic [NumChan-1:0] cur_ok;

  // writer side, resolved at the port
  logic               dw_fire;
  logic               bw_fire;
  logic               dw_in_ready;
  logic               bw_in_ready;
  logic [  PageW-1:0] dw_page;
  logic [  BeatW-1:0] dw_beat;
  logic [  PageW-1:0] bw_page;
  logic [  BeatW-1:0] bw_beat;
  logic [  PageW-1:0] dw_next;
  logic [  PageW-1:0] bw_next;

  // Only data pages are linked, so next_page has no rows for the mailbox
  // pages. It is read through a copy with a row for every page. A mailbox row
  // copies the row whose index keeps only the bits set in DataPages - 1, so
  // the mux levels it adds choose between equal rows and drop out.
  always_comb begin
    for (int unsigned i = 0; i < NumPages; i++) begin
      if (i < DataPages) next_row[i] = next_page[i];
      else next_row[i] = next_page[i&(DataPages-1)];
    end
  end

  // MAILBOX TRANSFER CURSOR
  // The region is one run of pages from page DataPages on, whose low four
  // page bits are zero, so a region beat index maps onto the page and beat
  // fields without an adder.
  localparam logic [PageW-1:0] MboxFirst = PageW'(DataPages);

  logic       dw_region;
  logic [7:0] mbx_wr_beat;

  assign dw_region = stage_if.mbx_active && (stage_if.dw_chan == stage_if.mbx_chan);

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req || stage_if.mbx_start) mbx_wr_beat <= '0;
    else if (dw_fire && dw_region) mbx_wr_beat <= mbx_wr_beat + 1'b1;
  end

  assign dw_page = dw_region ? {MboxFirst[PageW-1:4], mbx_wr_beat[7:4]} :
      cur_page[stage_if.dw_chan];
  assign dw_beat = dw_region ? mbx_wr_beat[3:0] : cur_beat[stage_if.dw_chan];
  assign bw_page = cur_page[stage_if.bw_chan];
  assign bw_beat = cur_beat[stage_if.bw_chan];
  assign dw_next = next_row[dw_page];
  assign bw_next = next_row[bw_page];

  assign stage_if.dw_ready = init_done && dw_in_ready && (cur_ok[stage_if.dw_chan] || dw_region);
  assign stage_if.bw_ready = init_done && bw_in_ready && cur_ok[stage_if.bw_chan];
  assign dw_fire = stage_if.dw_valid && stage_if.dw_ready;
  assign bw_fire = stage_if.bw_valid && stage_if.bw_ready;

  // reader side
  logic             act_discard;  // freeing a block that was never written
  logic             rd_free;
  logic [PageW-1:0] rd_free_page;
  logic [ChanW-1:0] rd_free_chan;
  logic [PageW-1:0] rd_free_next;

  assign rd_free_next = next_row[rd_free_page];

  always_ff @(posedge clk) begin
    if (link_fire && chained[link_chan]) next_page[chain_tail[link_chan]] <= link_page;
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    logic             dw_here;
    logic             link_here;
    logic             free_here;
    logic             skip_here;
    logic             adv;
    logic             adv_end;
    logic             at_tail;
    logic [PageW-1:0] adv_next;

    assign link_here = link_fire && (link_chan == ChanW'(c));
    assign free_here = rd_free && (rd_free_chan == ChanW'(c));
    assign skip_here = free_here && act_discard;
    assign dw_here = dw_fire && !dw_region && (stage_if.dw_chan == ChanW'(c));
    assign adv = dw_here || (bw_fire && (stage_if.bw_chan == ChanW'(c)));

    // A writer that advances this channel stands on its cursor, so the page
    // and beat are taken from the channel's own registers. Only the last flag
    // and the next page come through the writer ports, which settle late.
    assign adv_end = (dw_here ? stage_if.dw_last : stage_if.bw_last) ||
        (cur_beat[c] == BeatW'(PageBeats - 1));
    assign at_tail = (cur_page[c] == chain_tail[c]);
    assign adv_next = dw_here ? dw_next : bw_next;

    // chain ends
    always_ff @(posedge clk) begin
      if (!rst_n || ctrl_if.init_req) begin
        chained[c]    <= 1'b0;
        chain_head[c] <= '0;
        chain_tail[c] <= '0;
      end else begin
        if (free_here) begin
          if (rd_free_page != chain_tail[c]) chain_head[c] <= rd_free_next;
          else if (link_here) chain_head[c] <= link_page;
          else chained[c] <= 1'b0;
        end
        if (link_here) begin
          chain_tail[c] <= link_page;
          chained[c]    <= 1'b1;
          if (!chained[c]) chain_head[c] <= link_page;
        end
      end
    end

    // write cursor
    always_ff @(posedge clk) begin
      if (!rst_n || ctrl_if.init_req) begin
        cur_ok[c]   <= 1'b0;
        cur_page[c] <= '0;
        cur_beat[c] <= '0;
      end else if (adv) begin
        if (!adv_end) begin
          cur_beat[c] <= cur_beat[c] + 1'b1;
        end else if (!at_tail) begin
          cur_page[c] <= adv_next;
          cur_beat[c] <= '0;
        end else if (link_here) begin
          cur_page[c] <= link_page;
          cur_beat[c] <= '0;
        end else begin
          cur_ok[c] <= 1'b0;
        end
      end else if (skip_here) begin
        if (!at_tail) begin
          cur_page[c] <= rd_free_next;
        end else if (link_here) begin
          cur_page[c] <= link_page;
        end else begin
          cur_ok[c] <= 1'b0;
        end
      end else if (link_here && !cur_ok[c]) begin
        cur_ok[c]   <= 1'b1;
        cur_page[c] <= link_page;
        cur_beat[c] <= '0;
      end
    end
  end

  // HOST READ ERRORS
  // The error bit of a channel's open block is folded into its last beat, so
  // the block event carries it in order with the data.
  logic [NumChan-1:0] dw_err_seen;
  logic               dw_blk_err;

  assign dw_blk_err = stage_if.dw_err || dw_err_seen[stage_if.dw_chan];

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      dw_err_seen <= '0;
    end else if (dw_fire) begin
      dw_err_seen[stage_if.dw_chan] <= dw_blk_err && !stage_if.dw_last;
    end
  end

  // WRITE QUEUES
  wr_beat_t dw_in;
  wr_beat_t bw_in;
  wr_beat_t dw_head;
  wr_beat_t bw_head;
  logic     dw_head_valid;
  logic     bw_head_valid;
  logic     dw_head_take;
  logic     dw_head_err;  // block error, on the last beat
  logic     bw_head_take;

  assign dw_in = '{
          addr: {dw_page, dw_beat},
          data: stage_if.dw_data,
          last: stage_if.dw_last,
          chan: stage_if.dw_chan
      };
  assign bw_in = '{
          addr: {bw_page, bw_beat},
          data: stage_if.bw_data,
          last: stage_if.bw_last,
          chan: stage_if.bw_chan
      };

  // The writer queues need no occupancy output.
  /* verilator lint_off PINCONNECTEMPTY */
  pln_fifo #(
      .Width(WrW + 1),
      .Depth(2)
  ) u_dw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (ctrl_if.init_req),
      .in_valid (dw_fire),
      .in_ready (dw_in_ready),
      .in_data  ({dw_in, dw_blk_err}),
      .out_valid(dw_head_valid),
      .out_ready(dw_head_take),
      .out_data ({dw_head, dw_head_err}),
      .count    ()
  );

  // The backend's ready and channel arrive late, so the beat is stored
  // before it is known to be pushed.
  pln_fifo #(
      .Width    (WrW),
      .Depth    (2),
      .FreeWrite(1'b1)
  ) u_bw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (ctrl_if.init_req),
      .in_valid (bw_fire),
      .in_ready (bw_in_ready),
      .in_data  (bw_in),
      .out_valid(bw_head_valid),
      .out_ready(bw_head_take),
      .out_data (bw_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BLOCK EVENTS
  // Both writers can finish a block in one cycle; the second waits a cycle.
  logic             dw_blk_pend;
  logic             bw_blk_pend;
  logic [ChanW-1:0] dw_blk_chan;
  logic [ChanW-1:0] bw_blk_chan;
  logic             dw_blk_failed;
  logic             dw_blk_take;
  logic             bw_blk_take;

  assign dw_blk_take = dw_blk_pend;
  assign bw_blk_take = bw_blk_pend && !dw_blk_pend;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      dw_blk_pend        <= 1'b0;
      bw_blk_pend        <= 1'b0;
      dw_blk_chan        <= '0;
      bw_blk_chan        <= '0;
      dw_blk_failed      <= 1'b0;
      stage_if.blk_valid <= 1'b0;
      stage_if.blk_chan  <= '0;
      stage_if.blk_err   <= 1'b0;
    end else begin
      stage_if.blk_valid <= dw_blk_take || bw_blk_take;
      stage_if.blk_err   <= dw_blk_take && dw_blk_failed;
      if (dw_blk_take) stage_if.blk_chan <= dw_blk_chan;
      else if (bw_blk_take) stage_if.blk_chan <= bw_blk_chan;
      if (dw_head_take && dw_head.last) begin
        dw_blk_pend   <= 1'b1;
        dw_blk_chan   <= dw_head.chan;
        dw_blk_failed <= dw_head_err;
      end else if (dw_blk_take) begin
        dw_blk_pend <= 1'b0;
      end
      if (bw_head_take && bw_head.last) begin
        bw_blk_pend <= 1'b1;
        bw_blk_chan <= bw_head.chan;
      end else if (bw_blk_take) begin
        bw_blk_pend <= 1'b0;
      end
    end
  end

  // READER
  logic               rq_valid;
  logic [  ChanW-1:0] rq_chan;
  logic [  LeftW-1:0] rq_beats;
  logic               rq_discard;
  logic               rq_region;
  logic               act;
  logic               act_region;  // reading the mailbox region, whose pages stay
  logic [  ChanW-1:0] act_chan;
  logic [  PageW-1:0] act_page;
  logic [  BeatW-1:0] act_beat;
  logic [  LeftW-1:0] act_left;
  logic               act_last;
  logic               rd_issue;
  logic               rd_issue_ok;
  logic               rd_step;
  logic               rd_start;
  logic [  PageW-1:0] rd_start_page;
  logic               rd_q;
  logic [  BankW-1:0] rd_bank_q;
  logic               rd_last_q;
  logic [OutCntW-1:0] out_count;
  // Never full when pushed: reads are issued against the FIFO's free space (asserted in pln_stage_chk).
  // verilator lint_off UNUSEDSIGNAL
  logic               out_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [  DataW-1:0] bank_rdata                                                  [StageBanks];

  assign stage_if.rd_req_ready = init_done && !rq_valid;
  // A discarded block was never written. Its pages are freed one a cycle
  // without a bank read, and the channel's write cursor follows them. The
  // walk waits while the channel links pages, because it could otherwise
  // pass the chain's tail and follow a stale link.
  assign act_last = (act_left == LeftW'(1));
  assign rd_issue_ok = act && !act_discard && ((out_count + OutCntW'(rd_q)) < OutCntW'(OutDepth));
  assign rd_step = rd_issue ||
      (act && act_discard && !((link_left != '0) && (link_chan == act_chan)));
  assign rd_start = rq_valid && (!act || (rd_step && act_last));
  assign rd_start_page = (act && (rq_chan == act_chan)) ? next_row[act_page] : chain_head[rq_chan];

  assign rd_free = rd_step && !act_region &&
      (act_last || act_discard || (act_beat == BeatW'(PageBeats - 1)));
  assign rd_free_page = act_page;
  assign rd_free_chan = act_chan;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      rq_valid   <= 1'b0;
      rq_chan    <= '0;
      rq_beats   <= '0;
      rq_discard <= 1'b0;
      rq_region  <= 1'b0;
    end else if (rq_fire) begin
      rq_valid   <= 1'b1;
      rq_chan    <= stage_if.rd_req_chan;
      rq_beats   <= stage_if.rd_req_beats;
      rq_discard <= stage_if.rd_req_discard;
      rq_region  <= stage_if.mbx_active && (stage_if.rd_req_chan == stage_if.mbx_chan);
    end else if (rd_start) begin
      rq_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      act         <= 1'b0;
      act_discard <= 1'b0;
      act_region  <= 1'b0;
    end else if (rd_start) begin
      act         <= 1'b1;
      act_discard <= rq_discard;
      act_region  <= rq_region;
    end else if (rd_step && act_last) begin
      act <= 1'b0;
    end
  end

  // The stream position has no reset, which keeps rst_n off the page walk.
  // It is used only while act is high.
  always_ff @(posedge clk) begin
    if (rd_start) begin
      act_chan <= rq_chan;
      act_page <= rq_region ? MboxFirst : rd_start_page;
      act_beat <= '0;
      act_left <= rq_discard ? (rq_beats + LeftW'(PageBeats - 1)) >> BeatW : rq_beats;
    end else if (rd_step) begin
      act_left <= act_left - 1'b1;
      if (act_region && (act_beat == BeatW'(PageBeats - 1))) begin
        act_page <= act_page + 1'b1;
        act_beat <= '0;
      end else if (act_discard || (act_beat == BeatW'(PageBeats - 1))) begin
        act_page <= next_row[act_page];
        act_beat <= '0;
      end else begin
        act_beat <= act_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      rd_q      <= 1'b0;
      rd_bank_q <= '0;
      rd_last_q <= 1'b0;
    end else begin
      rd_q      <= rd_issue;
      rd_bank_q <= act_beat[BankW-1:0];
      rd_last_q <= act_last;
    end
  end

  pln_fifo #(
      .Width(DataW + 1),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (ctrl_if.init_req),
      .in_valid (rd_q),
      .in_ready (out_in_ready),
      .in_data  ({bank_rdata[rd_bank_q], rd_last_q}),
      .out_valid(stage_if.rd_valid),
      .out_ready(stage_if.rd_ready),
      .out_data ({stage_if.rd_data, stage_if.rd_last}),
      .count    (out_count)
  );

  // free list input
  assign free_push = filling || rd_free;
  assign free_push_page = filling ? fill_page : rd_free_page;

  // MAILBOX WINDOW
  // Word writes read the row, merge the word and write it back.
  mb_state_e             mb_state;
  logic                  mb_write;
  logic      [      9:0] mb_addr;
  logic      [     31:0] mb_wdata;
  logic      [DataW-1:0] mb_row;
  logic      [BankW-1:0] mb_bank;
  logic      [ RowW-1:0] mb_ram_row;
  logic                  mb_gnt;

  assign stage_if.mb_ready = (mb_state == MB_IDLE);
  assign mb_bank = mb_addr[3:2];
  assign mb_ram_row = {3'b111, mb_addr[9:4]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mb_state           <= MB_IDLE;
      mb_write           <= 1'b0;
      mb_addr            <= '0;
      mb_wdata           <= '0;
      mb_row             <= '0;
      stage_if.mb_rvalid <= 1'b0;
      stage_if.mb_rdata  <= '0;
    end else begin
      stage_if.mb_rvalid <= 1'b0;
      case (mb_state)
        MB_IDLE: begin
          if (stage_if.mb_valid) begin
            mb_state <= MB_READ;
            mb_write <= stage_if.mb_write;
            mb_addr  <= stage_if.mb_addr;
            mb_wdata <= stage_if.mb_wdata;
          end
        end
        MB_READ: begin
          if (mb_gnt) mb_state <= MB_WAIT;
        end
        MB_WAIT: begin
          mb_row <= bank_rdata[mb_bank];
          mb_row[32*mb_addr[1:0]+:32] <= mb_wdata;
          if (mb_write) begin
            mb_state <= MB_WRITE;
          end else begin
            mb_state           <= MB_IDLE;
            stage_if.mb_rvalid <= 1'b1;
            stage_if.mb_rdata  <= bank_rdata[mb_bank][32*mb_addr[1:0]+:32];
          end
        end
        MB_WRITE: begin
          if (mb_gnt) mb_state <= MB_IDLE;
        end
        default: mb_state <= MB_IDLE;
      endcase
    end
  end

  // BANK ARBITRATION
  // Each client presents one beat to one bank per cycle; a round robin per
  // bank settles the rare collisions.
  logic [Clients-1:0] client_req;
  logic [  BankW-1:0] client_bank[   Clients];
  logic [Clients-1:0] client_gnt;
  logic [Clients-1:0] bank_gnt   [StageBanks];

  assign client_req[ClientRd]  = rd_issue_ok;
  assign client_req[ClientDw]  = dw_head_valid;
  assign client_req[ClientBw]  = bw_head_valid;
  assign client_req[ClientMb]  = (mb_state == MB_READ) || (mb_state == MB_WRITE);
  assign client_bank[ClientRd] = act_beat[BankW-1:0];
  assign client_bank[ClientDw] = dw_head.addr[BankW-1:0];
  assign client_bank[ClientBw] = bw_head.addr[BankW-1:0];
  assign client_bank[ClientMb] = mb_bank;

  always_comb begin
    client_gnt = '0;
    for (int unsigned b = 0; b < StageBanks; b++) begin
      client_gnt |= bank_gnt[b];
    end
  end

  assign rd_issue = client_gnt[ClientRd];
  assign dw_head_take = client_gnt[ClientDw];
  assign bw_head_take = client_gnt[ClientBw];
  assign mb_gnt = client_gnt[ClientMb];

  // Bank enables are held low in reset so that they are known from the first edge.
  for (genvar b = 0; b < StageBanks; b++) begin : g_bank
    logic [        Clients-1:0] req;
    logic [        Clients-1:0] gnt;
    logic [$clog2(Clients)-1:0] gnt_idx;
    logic                       gnt_valid;
    logic                       ce;
    logic                       we;
    logic [           RowW-1:0] addr;
    logic [          DataW-1:0] wdata;

    for (genvar k = 0; k < Clients; k++) begin : g_req
      assign req[k] = client_req[k] && (client_bank[k] == BankW'(b));
    end

    pln_rr_arb #(
        .Num(Clients)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (req),
        .take     (gnt_valid),
        .gnt      (gnt),
        .gnt_idx  (gnt_idx),
        .gnt_valid(gnt_valid)
    );

    assign bank_gnt[b] = gnt;

    always_comb begin
      ce    = rst_n && gnt_valid;
      we    = 1'b0;
      addr  = {act_page, act_beat[BeatW-1:BankW]};
      wdata = dw_head.data;
      case (gnt_idx)
        2'(ClientDw): begin
          we    = 1'b1;
          addr  = dw_head.addr[StageBeatW-1:BankW];
          wdata = dw_head.data;
        end
        2'(ClientBw): begin
          we    = 1'b1;
          addr  = bw_head.addr[StageBeatW-1:BankW];
          wdata = bw_head.data;
        end
        2'(ClientMb): begin
          we    = (mb_state == MB_WRITE);
          addr  = mb_ram_row;
          wdata = mb_row;
        end
        default: ;
      endcase
    end

    pln_ram_1rw #(
        .Depth(StageBankDepth),
        .Width(DataW)
    ) u_ram (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[b])
    );
  end

endmodule
