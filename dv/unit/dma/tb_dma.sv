module tb_dma;
  import pln_pkg::*;

  localparam int unsigned NumFetch = 60;
  localparam int unsigned NumList = 40;
  localparam int unsigned NumRdBlk = 48;
  localparam int unsigned NumWrBlk = 40;
  localparam int unsigned NumCqe = 48;
  localparam int unsigned Timeout = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  bit flush = 1'b0;  // drop all client work, with init_req
  bit hw_stop = 1'b0;  // the pipe stops supplying the host stream
  bit ar_hold = 1'b0;  // ARREADY held low
  bit aw_hold = 1'b0;  // AWREADY held low
  bit bridge_flush = 1'b0;  // the slave drops every open transaction
  int unsigned n_pass = 0;
  int unsigned n_fail = 0;

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) n_pass++;
    else begin
      n_fail++;
      $display("dma: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // DUT
  logic [       2:0] cfg_mps;
  logic [       2:0] cfg_mrrs;

  logic              m_axi_awvalid;
  logic              m_axi_awready;
  logic [AxiIdW-1:0] m_axi_awid;
  logic [ AddrW-1:0] m_axi_awaddr;
  logic [       7:0] m_axi_awlen;
  logic [       2:0] m_axi_awsize;
  logic [       1:0] m_axi_awburst;
  logic              m_axi_wvalid;
  logic              m_axi_wready;
  logic [ DataW-1:0] m_axi_wdata;
  logic [ StrbW-1:0] m_axi_wstrb;
  logic              m_axi_wlast;
  logic              m_axi_bvalid;
  logic              m_axi_bready;
  logic [AxiIdW-1:0] m_axi_bid;
  logic [       1:0] m_axi_bresp;
  logic              m_axi_arvalid;
  logic              m_axi_arready;
  logic [AxiIdW-1:0] m_axi_arid;
  logic [ AddrW-1:0] m_axi_araddr;
  logic [       7:0] m_axi_arlen;
  logic [       2:0] m_axi_arsize;
  logic [       1:0] m_axi_arburst;
  logic              m_axi_rvalid;
  logic              m_axi_rready;
  logic [AxiIdW-1:0] m_axi_rid;
  logic [ DataW-1:0] m_axi_rdata;
  logic [       1:0] m_axi_rresp;
  logic              m_axi_rlast;

  pln_ctrl_if ctrl_if ();
  pln_dma_if dma_if ();
  pln_stage_if stage_if ();

  pln_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_mps      (cfg_mps),
      .cfg_mrrs     (cfg_mrrs),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .ctrl_if      (ctrl_if),
      .dma_if       (dma_if),
      .stage_if     (stage_if)
  );

  // HOST MEMORY
  // Reads return a function of the address. Pages with address bits 15:12
  // equal to 7 answer every burst with SLVERR.
  function automatic logic [7:0] host_byte(input logic [63:0] a);
    return a[7:0] ^ (a[15:8] * 8'd7) ^ (a[23:16] * 8'd13) ^ a[39:32] ^ 8'h5a;
  endfunction

  function automatic bit bad_page(input logic [63:0] a);
    return a[15:12] == 4'h7;
  endfunction

  function automatic logic [127:0] host_beat(input logic [63:0] a);
    logic [127:0] d;
    for (int i = 0; i < 16; i++) d[i*8+:8] = host_byte({a[63:4], 4'd0} + 64'(i));
    return d;
  endfunction

  logic [7:0] wexp[logic [63:0]];  // expected host bytes after all writes
  bit wgot[logic [63:0]];
  bit cqe_aw[logic [63:0]];  // CQE writes whose AW was taken

  // AXI SLAVE: READS
  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [63:0]       addr;
    int                len;
    int                beat;
    int unsigned       due;
  } burst_t;

  burst_t rd_q[$];
  int r_sel;
  int unsigned rd_outstanding = 0;
  int unsigned rd_max_seen = 0;

  function automatic int max_rd_bytes();
    return (cfg_mrrs == 3'd0) ? 128 : 256;
  endfunction

  function automatic int mps_bytes();
    return 128 << ((cfg_mps > 3'd5) ? 5 : cfg_mps);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || bridge_flush) begin
      m_axi_arready <= 1'b0;
      if (bridge_flush) begin
        rd_q.delete();
        rd_outstanding = 0;
      end
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        b.id   = m_axi_arid;
        b.addr = m_axi_araddr;
        b.len  = int'(m_axi_arlen);
        b.beat = 0;
        b.due  = cycle + $urandom_range(2, 24);
        rd_q.push_back(b);
        rd_outstanding++;
        if (rd_outstanding > rd_max_seen) rd_max_seen = rd_outstanding;
        check(m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01, "AR size or burst");
        check((int'(m_axi_araddr[11:4]) + int'(m_axi_arlen)) < 256, "AR crosses 4 KiB");
        check(int'(m_axi_arlen) < max_rd_bytes() / 16, "ARLEN above the read limit");
        check(rd_outstanding <= 32, "more than 32 reads outstanding");
      end
      m_axi_arready <= chance(75) && !ar_hold;
    end
  end

  // Pick a ready burst that is the oldest of its ID, hold it until accepted.
  always @(posedge clk) begin
    if (!rst_n || bridge_flush) begin
      m_axi_rvalid <= 1'b0;
      r_sel = -1;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        rd_q[r_sel].beat++;
        if (m_axi_rlast) begin
          rd_q.delete(r_sel);
          rd_outstanding--;
        end
        m_axi_rvalid <= 1'b0;
        r_sel = -1;
      end
      if ((r_sel < 0) && chance(85)) begin
        int cand[$];
        bit seen[logic [AxiIdW-1:0]];
        cand.delete();
        seen.delete();
        for (int i = 0; i < rd_q.size(); i++) begin
          if (!seen.exists(rd_q[i].id)) begin
            seen[rd_q[i].id] = 1'b1;
            if (rd_q[i].due <= cycle) cand.push_back(i);
          end
        end
        if (cand.size() != 0) begin
          r_sel = cand[$urandom_range(0, cand.size()-1)];
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= rd_q[r_sel].id;
          m_axi_rdata <= host_beat({rd_q[r_sel].addr[63:4], 4'd0} + 64'(rd_q[r_sel].beat * 16));
          m_axi_rresp <= bad_page(rd_q[r_sel].addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          m_axi_rlast <= (rd_q[r_sel].beat == rd_q[r_sel].len);
        end
      end
    end
  end

  // AXI SLAVE: WRITES
  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [63:0]       addr;
    int                len;
    bit                err;
    int unsigned       due;
  } wburst_t;

  wburst_t aw_q[$];
  wburst_t b_q[$];
  int w_beat = 0;
  int b_sel;

  always @(posedge clk) begin
    if (!rst_n || bridge_flush) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      if (bridge_flush) begin
        aw_q.delete();
        w_beat = 0;
      end
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        wburst_t b;
        b.id   = m_axi_awid;
        b.addr = m_axi_awaddr;
        b.len  = int'(m_axi_awlen);
        b.err  = bad_page(m_axi_awaddr);
        b.due  = 0;
        aw_q.push_back(b);
        if (m_axi_awid[AxiIdW-1-:2] == AXI_CLS_CQE) cqe_aw[m_axi_awaddr] = 1'b1;
        check(m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01, "AW size or burst");
        check((int'(m_axi_awaddr[11:4]) + int'(m_axi_awlen)) < 256, "AW crosses 4 KiB");
        check((int'(m_axi_awlen) + 1) * 16 <= mps_bytes(), "AWLEN above MPS");
      end
      if (m_axi_wvalid && m_axi_wready) begin
        logic [63:0] base;
        base = {aw_q[0].addr[63:4], 4'd0} + 64'(w_beat * 16);
        for (int i = 0; i < 16; i++) begin
          if (m_axi_wstrb[i]) begin
            logic [63:0] a;
            a = base + 64'(i);
            if (!wexp.exists(a)) check(1'b0, $sformatf("write to unexpected address %h", a));
            else if (wgot.exists(a)) check(1'b0, $sformatf("second write to %h", a));
            else begin
              check(wexp[a] == m_axi_wdata[i*8+:8], $sformatf(
                    "write data at %h got %h exp %h strb %h",
                    a,
                    m_axi_wdata[i*8+:8],
                    wexp[a],
                    m_axi_wstrb
                    ));
              wgot[a] = 1'b1;
            end
          end
        end
        check(m_axi_wlast == (w_beat == aw_q[0].len), "WLAST position");
        if (m_axi_wlast) begin
          wburst_t b;
          b = aw_q.pop_front();
          b.due = cycle + $urandom_range(1, 30);
          b_q.push_back(b);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      m_axi_awready <= chance(70) && !aw_hold;
      m_axi_wready  <= (aw_q.size() != 0) && chance(80);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || bridge_flush) begin
      m_axi_bvalid <= 1'b0;
      if (bridge_flush) b_q.delete();
      b_sel = -1;
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        b_q.delete(b_sel);
        m_axi_bvalid <= 1'b0;
        b_sel = -1;
      end
      if ((b_sel < 0) && chance(70)) begin
        int cand[$];
        bit seen[logic [AxiIdW-1:0]];
        cand.delete();
        seen.delete();
        for (int i = 0; i < b_q.size(); i++) begin
          if (!seen.exists(b_q[i].id)) begin
            seen[b_q[i].id] = 1'b1;
            if (b_q[i].due <= cycle) cand.push_back(i);
          end
        end
        if (cand.size() != 0) begin
          b_sel = cand[$urandom_range(0, cand.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= b_q[b_sel].id;
          m_axi_bresp <= b_q[b_sel].err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end
      end
    end
  end

  // FETCH READS
  typedef struct {
    logic [63:0] addr;
    int          bytes;
    logic [6:0]  sqid;
    logic [1:0]  tag;
  } frd_t;

  typedef struct {
    logic [127:0] data;
    bit           last;
    bit           err;
  } rbeat_t;

  frd_t frd_q[$];
  rbeat_t frsp_exp[4][$];
  bit tag_busy[4];
  int frd_done = 0;

  function automatic bit next_tag_free();
    return (frd_q.size() != 0) && !tag_busy[frd_q[0].tag];
  endfunction

  task automatic gen_fetch();
    for (int i = 0; i < NumFetch; i++) begin
      frd_t f;
      int   n;
      n = $urandom_range(1, 4);
      f.bytes = 64 * n;
      f.sqid = 7'($urandom_range(0, 5));
      f.tag = 2'(i % 4);
      f.addr = {24'h0, 8'($urandom), 20'($urandom), 12'd0};
      if ($urandom_range(0, 2) == 0) f.addr[11:0] = 12'(4096 - 64 * $urandom_range(1, 3));
      else f.addr[11:6] = 6'($urandom);
      frd_q.push_back(f);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dma_if.frd_valid <= 1'b0;
      frd_q.delete();
      frd_done = 0;
      for (int t = 0; t < 4; t++) begin
        tag_busy[t] = 1'b0;
        frsp_exp[t].delete();
      end
    end else begin
      if (dma_if.frd_valid && dma_if.frd_ready) begin
        frd_t f;
        f = frd_q.pop_front();
        tag_busy[f.tag] = 1'b1;
        for (int b = 0; b < f.bytes / 16; b++) begin
          rbeat_t r;
          r.data = host_beat(f.addr + 64'(16 * b));
          r.last = (b == f.bytes / 16 - 1);
          r.err  = bad_page(f.addr + 64'(16 * b));
          frsp_exp[f.tag].push_back(r);
        end
        dma_if.frd_valid <= 1'b0;
      end
      if ((!dma_if.frd_valid || dma_if.frd_ready) && next_tag_free() && chance(50)) begin
        dma_if.frd_valid <= 1'b1;
        dma_if.frd_addr  <= frd_q[0].addr;
        dma_if.frd_bytes <= LenW'(frd_q[0].bytes);
        dma_if.frd_sqid  <= frd_q[0].sqid;
        dma_if.frd_tag   <= frd_q[0].tag;
      end
      if (dma_if.frsp_valid && dma_if.frsp_ready) begin
        rbeat_t r;
        if (frsp_exp[dma_if.frsp_tag].size() == 0) begin
          check(1'b0, "unexpected fetch return");
        end else begin
          r = frsp_exp[dma_if.frsp_tag].pop_front();
          check(
              r.data == dma_if.frsp_data && r.last == dma_if.frsp_last && r.err == dma_if.frsp_err,
              "fetch return beat");
          if (r.last) begin
            tag_busy[dma_if.frsp_tag] = 1'b0;
            frd_done++;
          end
        end
      end
      dma_if.frsp_ready <= chance(80);
    end
  end

  // DATA AND LIST READS
  typedef struct {
    bit          list;
    logic [63:0] addr;
    int          bytes;
    logic [2:0]  chan;
    bit          blk_last;
  } xrd_t;

  xrd_t xrd_q[$];
  rbeat_t lrsp_exp[8][$];
  logic [127:0] dw_exp[8][$];
  logic [15:0] dw_exp_mask[8][$];
  bit dw_exp_last[8][$];
  bit dw_exp_err[8][$];
  int err_blk_exp[8];
  int err_blk_got[8];
  int lists_done = 0;
  int lists_gen = 0;
  int dw_beats_left = 0;
  logic [CtxW-1:0] chan_ctx[8];

  // A data block is spread over 1 to 4 host requests at random addresses.
  task automatic gen_reads();
    xrd_t items[$];
    int lists_left;
    lists_left = NumList;
    for (int c = 0; c < 8; c++) begin
      chan_ctx[c] = CtxW'(c * 37 + 5);
      err_blk_exp[c] = 0;
      err_blk_got[c] = 0;
    end
    for (int k = 0; k < NumRdBlk; k++) begin
      int c, len, done, nreq;
      logic [7:0] bytes[$];
      int req_end[$];
      bit req_err[$];
      bit blk_err;
      c = $urandom_range(0, 7);
      len = 4 * $urandom_range(1, 180);
      nreq = $urandom_range(1, 4);
      done = 0;
      blk_err = 1'b0;
      for (int r = 0; r < nreq && done < len; r++) begin
        xrd_t x;
        int   n;
        bit   err;
        n = (r == nreq - 1) ? len - done : 4 * $urandom_range(1, (len - done) / 4);
        x.list = 1'b0;
        x.chan = 3'(c);
        x.addr = {16'h0, 16'($urandom), 20'($urandom), 12'd0};
        x.addr[11:2] = 10'($urandom_range(0, (4096 - n) / 4));
        x.bytes = n;
        done += n;
        x.blk_last = (done == len);
        err = bad_page(x.addr);
        blk_err |= err;
        req_end.push_back(done);
        req_err.push_back(blk_err);
        for (int i = 0; i < n; i++) bytes.push_back(host_byte(x.addr + 64'(i)));
        xrd_q.push_back(x);
        if (lists_left > 0 && $urandom_range(0, 1) == 0) begin
          xrd_t l;
          l.list = 1'b1;
          l.chan = 3'($urandom_range(0, 7));
          l.bytes = 8 * $urandom_range(1, 64);
          l.addr = {20'h0, 16'($urandom), 16'($urandom), 12'd0};
          l.addr[11:4] = 8'($urandom_range(0, (4096 - l.bytes) / 16));
          l.blk_last = 1'b0;
          xrd_q.push_back(l);
          lists_left--;
          lists_gen++;
        end
      end
      if (blk_err) err_blk_exp[c]++;
      // A staging beat carries the error of every request up to the one that
      // completes it.
      for (int b = 0; b < (len + 15) / 16; b++) begin
        logic [127:0] d;
        logic [ 15:0] m;
        int           r;
        r = 0;
        while (req_end[r] < (b + 1) * 16 && req_end[r] < len) r++;
        dw_exp_err[c].push_back(req_err[r]);
        d = '0;
        m = '0;
        for (int i = 0; i < 16; i++) begin
          if (b * 16 + i < len) begin
            d[i*8+:8] = bytes[b*16+i];
            m[i] = 1'b1;
          end
        end
        dw_exp[c].push_back(d);
        dw_exp_mask[c].push_back(m);
        dw_exp_last[c].push_back(b == (len + 15) / 16 - 1);
        dw_beats_left++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dma_if.xrd_valid <= 1'b0;
      xrd_q.delete();
      lists_done = 0;
      lists_gen = 0;
      dw_beats_left = 0;
      for (int c = 0; c < 8; c++) begin
        lrsp_exp[c].delete();
        dw_exp[c].delete();
        dw_exp_mask[c].delete();
        dw_exp_last[c].delete();
        dw_exp_err[c].delete();
      end
    end else begin
      if (dma_if.xrd_valid && dma_if.xrd_ready) begin
        xrd_t x;
        x = xrd_q.pop_front();
        if (x.list) begin
          int beats;
          beats = (int'(x.addr[3:0]) + x.bytes + 15) / 16;
          for (int b = 0; b < beats; b++) begin
            rbeat_t r;
            r.data = host_beat({x.addr[63:4], 4'd0} + 64'(16 * b));
            r.last = (b == beats - 1);
            r.err  = bad_page(x.addr);
            lrsp_exp[x.chan].push_back(r);
          end
        end
        dma_if.xrd_valid <= 1'b0;
      end
      if ((!dma_if.xrd_valid || dma_if.xrd_ready) && xrd_q.size() != 0 && chance(60)) begin
        dma_if.xrd_valid    <= 1'b1;
        dma_if.xrd_list     <= xrd_q[0].list;
        dma_if.xrd_addr     <= xrd_q[0].addr;
        dma_if.xrd_bytes    <= LenW'(xrd_q[0].bytes);
        dma_if.xrd_ctx      <= chan_ctx[xrd_q[0].chan];
        dma_if.xrd_chan     <= xrd_q[0].chan;
        dma_if.xrd_blk_last <= xrd_q[0].blk_last;
      end
      if (dma_if.lrsp_valid && dma_if.lrsp_ready) begin
        rbeat_t r;
        if (lrsp_exp[dma_if.lrsp_chan].size() == 0) begin
          check(1'b0, "unexpected list return");
        end else begin
          r = lrsp_exp[dma_if.lrsp_chan].pop_front();
          check(
              r.data == dma_if.lrsp_data && r.last == dma_if.lrsp_last && r.err == dma_if.lrsp_err,
              "list return beat");
          if (r.last) lists_done++;
        end
      end
      if (stage_if.dw_valid && stage_if.dw_ready) begin
        logic [127:0] d;
        logic [15:0] m;
        bit l;
        bit e;
        bit ok;
        if (dw_exp[stage_if.dw_chan].size() == 0) begin
          check(1'b0, "unexpected staging write");
        end else begin
          d  = dw_exp[stage_if.dw_chan].pop_front();
          m  = dw_exp_mask[stage_if.dw_chan].pop_front();
          l  = dw_exp_last[stage_if.dw_chan].pop_front();
          e  = dw_exp_err[stage_if.dw_chan].pop_front();
          ok = (l == stage_if.dw_last) && (e == stage_if.dw_err);
          for (int i = 0; i < 16; i++) begin
            if (m[i] && d[i*8+:8] != stage_if.dw_data[i*8+:8]) ok = 1'b0;
          end
          check(ok, $sformatf("staging beat of channel %0d", stage_if.dw_chan));
          dw_beats_left--;
          if (stage_if.dw_last && stage_if.dw_err) err_blk_got[stage_if.dw_chan]++;
        end
      end
      dma_if.lrsp_ready <= chance(80);
      stage_if.dw_ready <= chance(85);
    end
  end

  // DATA WRITES AND THE HOST STREAM
  typedef struct {
    logic [63:0] addr;
    int          bytes;
    logic [2:0]  chan;
    bit          blk_last;
  } xwr_t;

  typedef struct {
    logic [127:0] data;
    bit           last;
  } hbeat_t;

  xwr_t xwr_q[$];
  hbeat_t hw_q[$];
  bit wdone_exp[8][$];
  int wdone_left = 0;
  int wdone_errs = 0;
  int cdone_errs = 0;
  logic [63:0] wr_cursor = 64'h0000_0123_4560_0000;

  // Host write space is handed out without overlap. A request never
  // crosses a 4 KiB page.
  function automatic logic [63:0] wr_alloc(input int n);
    logic [63:0] a;
    a = wr_cursor + 64'(4 * $urandom_range(0, 40));
    if ((int'(a[11:0]) + n) > 4096) a = {a[63:12] + 1'b1, 12'd0} + 64'(4 * $urandom_range(0, 8));
    wr_cursor = a + 64'(n);
    return a;
  endfunction

  task automatic gen_writes();
    for (int k = 0; k < NumWrBlk; k++) begin
      int c, len, done, nreq;
      logic [7:0] bytes[$];
      c = $urandom_range(0, 7);
      len = 4 * $urandom_range(1, 300);
      nreq = $urandom_range(1, 4);
      for (int i = 0; i < len; i++) bytes.push_back(8'($urandom));
      done = 0;
      for (int r = 0; r < nreq && done < len; r++) begin
        xwr_t x;
        int   n;
        n = (r == nreq - 1) ? len - done : 4 * $urandom_range(1, (len - done) / 4);
        x.bytes = n;
        x.chan = 3'(c);
        x.addr = wr_alloc(n);
        for (int i = 0; i < n; i++) wexp[x.addr+64'(i)] = bytes[done+i];
        done += n;
        x.blk_last = (done == len);
        wdone_exp[c].push_back(bad_page(x.addr));
        wdone_left++;
        xwr_q.push_back(x);
      end
      for (int b = 0; b < (len + 15) / 16; b++) begin
        hbeat_t h;
        h.data = {4{32'($urandom)}};
        for (int i = 0; i < 16; i++) if (b * 16 + i < len) h.data[i*8+:8] = bytes[b*16+i];
        h.last = (b == (len + 15) / 16 - 1);
        hw_q.push_back(h);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dma_if.xwr_valid <= 1'b0;
      dma_if.hw_valid  <= 1'b0;
      xwr_q.delete();
      hw_q.delete();
      wdone_left = 0;
      for (int c = 0; c < 8; c++) wdone_exp[c].delete();
    end else begin
      if (dma_if.xwr_valid && dma_if.xwr_ready) begin
        void'(xwr_q.pop_front());
        dma_if.xwr_valid <= 1'b0;
      end
      if ((!dma_if.xwr_valid || dma_if.xwr_ready) && xwr_q.size() != 0 && chance(60)) begin
        dma_if.xwr_valid    <= 1'b1;
        dma_if.xwr_addr     <= xwr_q[0].addr;
        dma_if.xwr_bytes    <= LenW'(xwr_q[0].bytes);
        dma_if.xwr_ctx      <= chan_ctx[xwr_q[0].chan];
        dma_if.xwr_chan     <= xwr_q[0].chan;
        dma_if.xwr_blk_last <= xwr_q[0].blk_last;
        dma_if.xwr_drop     <= 1'b0;
      end
      if (dma_if.hw_valid && dma_if.hw_ready) begin
        void'(hw_q.pop_front());
        dma_if.hw_valid <= 1'b0;
      end
      if ((!dma_if.hw_valid || dma_if.hw_ready) && !hw_stop && hw_q.size() != 0 && chance(75)) begin
        dma_if.hw_valid <= 1'b1;
        dma_if.hw_data  <= hw_q[0].data;
        dma_if.hw_last  <= hw_q[0].last;
      end
      if (dma_if.wdone_valid) begin
        if (wdone_exp[dma_if.wdone_chan].size() == 0) begin
          check(1'b0, "unexpected wdone");
        end else begin
          check(wdone_exp[dma_if.wdone_chan].pop_front() == dma_if.wdone_err, "wdone error flag");
          if (dma_if.wdone_err) wdone_errs++;
          wdone_left--;
        end
      end
    end
  end

  // CQE WRITES
  typedef struct {
    logic [63:0]  addr;
    logic [6:0]   cqid;
    logic [127:0] cqe;
  } cwr_t;

  cwr_t cwr_q[$];
  logic [63:0] cdone_exp[$];  // CQE addresses in write order

  task automatic gen_cqes();
    for (int k = 0; k < NumCqe; k++) begin
      cwr_t w;
      w.addr = wr_alloc(32) + 64'd15;
      w.addr[3:0] = 4'd0;
      w.cqid = 7'($urandom_range(0, 3));
      w.cqe = {$urandom, $urandom, $urandom, $urandom};
      for (int i = 0; i < 16; i++) wexp[w.addr+64'(i)] = w.cqe[i*8+:8];
      cdone_exp.push_back(w.addr);
      cwr_q.push_back(w);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dma_if.cwr_valid <= 1'b0;
      cwr_q.delete();
      cdone_exp.delete();
    end else begin
      if (dma_if.cwr_valid && dma_if.cwr_ready) begin
        void'(cwr_q.pop_front());
        dma_if.cwr_valid <= 1'b0;
      end
      if ((!dma_if.cwr_valid || dma_if.cwr_ready) && cwr_q.size() != 0 && chance(40)) begin
        dma_if.cwr_valid <= 1'b1;
        dma_if.cwr_addr  <= cwr_q[0].addr;
        dma_if.cwr_cqid  <= cwr_q[0].cqid;
        dma_if.cwr_cqe   <= cwr_q[0].cqe;
      end
      if (dma_if.cdone_valid) begin
        if (cdone_exp.size() == 0) check(1'b0, "unexpected cdone");
        else begin
          logic [63:0] a;
          bit          e;
          // A CQE write whose AW was dropped under halt ends as failed.
          a = cdone_exp.pop_front();
          e = cqe_aw.exists(a) ? bad_page(a) : 1'b1;
          check(e == dma_if.cdone_err, "cdone error flag");
          if (dma_if.cdone_err) cdone_errs++;
        end
      end
    end
  end

  // SEQUENCE
  task automatic gen_all();
    gen_fetch();
    gen_reads();
    gen_writes();
    gen_cqes();
  endtask

  task automatic run_to_end(input string phase);
    int unsigned start;
    start = cycle;
    while ((frd_done < NumFetch || lists_done < lists_gen || dw_beats_left != 0 ||
            wdone_left != 0 || cdone_exp.size() != 0) && (cycle - start) < Timeout) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check((cycle - start) < Timeout, {phase, ": traffic finished before the timeout"});
    check(frd_done == NumFetch, {phase, ": all fetch reads returned"});
    check(lists_done == lists_gen, {phase, ": all list reads returned"});
    check(dw_beats_left == 0, {phase, ": all staging beats written"});
    check(wdone_left == 0, {phase, ": all wdone received"});
    check(cdone_exp.size() == 0, {phase, ": all cdone received"});
    for (int c = 0; c < 8; c++) begin
      check(err_blk_got[c] == err_blk_exp[c], $sformatf("%s: failed blocks of channel %0d", phase, c
            ));
    end
    begin
      int missing;
      missing = 0;
      foreach (wexp[a]) if (!wgot.exists(a)) missing++;
      check(missing == 0, $sformatf("%s: %0d expected host bytes not written", phase, missing));
    end
    check(ctrl_if.dma_idle, {phase, ": dma_idle at the end"});
  endtask

  // Soft reset of the unit and of every client model.
  task automatic reset_clients();
    flush <= 1'b1;
    ctrl_if.init_req <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    ctrl_if.init_req <= 1'b0;
    @(posedge clk);
    wexp.delete();
    wgot.delete();
    cqe_aw.delete();
  endtask

  // Halt while traffic runs, and drain to dma_idle with the pipe stopped.
  task automatic halt_and_drain(input string phase, input int hold_cycles);
    int unsigned start;
    int quiet;
    ctrl_if.halt <= 1'b1;
    hw_stop <= 1'b1;
    repeat (hold_cycles) @(posedge clk);
    ar_hold <= 1'b0;
    aw_hold <= 1'b0;
    start = cycle;
    quiet = 0;
    while (quiet < 16 && (cycle - start) < Timeout) begin
      @(posedge clk);
      quiet = ctrl_if.dma_idle ? quiet + 1 : 0;
    end
    check(quiet == 16, {phase, ": dma_idle reached"});
    check(rd_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && w_beat == 0,
          {phase, ": no AXI transaction open"});
    reset_clients();
    ctrl_if.halt <= 1'b0;
    hw_stop <= 1'b0;
    for (int c = 0; c < 8; c++) begin
      err_blk_exp[c] = 0;
      err_blk_got[c] = 0;
    end
  endtask

  // Under halt a request already shown on AR or AW stays, and no other one
  // is shown.
  bit halt_q = 1'b0;
  bit ar_wait = 1'b0;
  bit aw_wait = 1'b0;

  always @(posedge clk) begin
    if (rst_n && halt_q) begin
      if (m_axi_arvalid && !ar_wait) check(1'b0, "AR shown after a cycle with halt");
      if (m_axi_awvalid && !aw_wait) check(1'b0, "AW shown after a cycle with halt");
    end
    halt_q  = ctrl_if.halt;
    ar_wait = m_axi_arvalid && !m_axi_arready;
    aw_wait = m_axi_awvalid && !m_axi_awready;
  end

  initial begin
    ctrl_if.init_req = 1'b0;
    ctrl_if.run = 1'b1;
    ctrl_if.halt = 1'b0;
    cfg_mrrs = 3'($urandom_range(0, 2));
    cfg_mps = 3'($urandom_range(0, 5));
    $display("dma: mrrs %0d mps %0d", cfg_mrrs, cfg_mps);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_clients();

    // FULL TRAFFIC
    gen_all();
    run_to_end("traffic");

    // HALT IN FLIGHT
    // Halt stops new bursts, lets the started ones finish and drains to idle
    // while the pipe no longer supplies the host stream.
    gen_all();
    repeat ($urandom_range(200, 1500)) @(posedge clk);
    halt_and_drain("halt", 0);

    // HALT WITH AR AND AW HELD
    // Both slices fill up while ARREADY and AWREADY are low, and halt comes
    // before they rise again.
    gen_all();
    repeat ($urandom_range(200, 1500)) @(posedge clk);
    ar_hold <= 1'b1;
    aw_hold <= 1'b1;
    repeat ($urandom_range(5, 40)) @(posedge clk);
    halt_and_drain("halt held", 100);

    // RST_N IN FLIGHT
    // The slave keeps answering reads and writes from before rst_n until its
    // flush, and the unit drops those responses.
    gen_all();
    repeat ($urandom_range(200, 1500)) @(posedge clk);
    while (rd_q.size() < 4) @(posedge clk);
    rst_n <= 1'b0;
    ctrl_if.halt <= 1'b1;
    repeat ($urandom_range(2, 6)) @(posedge clk);
    rst_n <= 1'b1;
    repeat ($urandom_range(100, 300)) @(posedge clk);
    bridge_flush <= 1'b1;
    @(posedge clk);
    bridge_flush <= 1'b0;
    @(posedge clk);
    reset_clients();
    ctrl_if.halt <= 1'b0;
    for (int c = 0; c < 8; c++) begin
      err_blk_exp[c] = 0;
      err_blk_got[c] = 0;
    end

    // TRAFFIC AFTER INIT
    gen_all();
    run_to_end("after init");

    begin
      int err_blk_total;
      err_blk_total = 0;
      for (int c = 0; c < 8; c++) err_blk_total += err_blk_exp[c];
      $display(
          "dma: peak reads outstanding %0d, failed blocks %0d, wdone errors %0d, cdone errors %0d",
          rd_max_seen, err_blk_total, wdone_errs, cdone_errs);
    end
    $display("dma: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $error("dma: unit test failed");
    $finish;
  end

endmodule
