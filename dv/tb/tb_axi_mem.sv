module tb_axi_mem #(
    parameter int unsigned IdW = 11,
    parameter int unsigned MaxReads = 32
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic [    2:0] cfg_mps,
    input  logic [    2:0] cfg_mrrs,
    // write channels
    input  logic           awvalid,
    output logic           awready,
    input  logic [IdW-1:0] awid,
    input  logic [   63:0] awaddr,
    input  logic [    7:0] awlen,
    input  logic [    2:0] awsize,
    input  logic [    1:0] awburst,
    input  logic           wvalid,
    output logic           wready,
    input  logic [  127:0] wdata,
    input  logic [   15:0] wstrb,
    input  logic           wlast,
    output logic           bvalid,
    input  logic           bready,
    output logic [IdW-1:0] bid,
    output logic [    1:0] bresp,
    // read channels
    input  logic           arvalid,
    output logic           arready,
    input  logic [IdW-1:0] arid,
    input  logic [   63:0] araddr,
    input  logic [    7:0] arlen,
    input  logic [    2:0] arsize,
    input  logic [    1:0] arburst,
    output logic           rvalid,
    input  logic           rready,
    output logic [IdW-1:0] rid,
    output logic [  127:0] rdata,
    output logic [    1:0] rresp,
    output logic           rlast,
    input  logic           flush_req,
    output logic           flush_ack
);
  import tb_pkg::*;

  localparam int unsigned NumIds = 1 << IdW;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    bit              error;
    bit              decerr;
  } read_t;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
  } write_t;

  typedef struct {
    int unsigned     id;
    longint unsigned due;
    bit              error;
    bit              decerr;
  } resp_t;

  // SETTINGS, changed by tests
  int unsigned read_latency_min = 20;
  int unsigned read_latency_max = 120;
  int unsigned write_latency_min = 4;
  int unsigned write_latency_max = 40;
  int unsigned ready_percent = 80;  // AR, AW, W ready
  int unsigned valid_percent = 85;  // R and B offered when available
  int unsigned reads_per_id_max = 64;
  bit          err_decode = 0;  // error windows answer DECERR instead of SLVERR

  // STORAGE
  bit [127:0] mem[longint unsigned];  // 16-byte lines, key is addr >> 4
  longint unsigned err_base[$];
  longint unsigned err_len[$];
  bit err_dec[$];  // the window answers DECERR

  // STATE
  read_t reads[int unsigned][$];
  write_t writes[$];
  resp_t resps[$];
  int unsigned outstanding_reads;
  int unsigned outstanding_max;
  bit r_busy;
  int unsigned r_id;
  bit b_busy;
  longint unsigned cycle;
  tb_rng rng;

  // OBSERVATION
  longint unsigned cqe_write_cycle[int unsigned];
  longint unsigned cqe_resp_cycle[int unsigned];  // testbench cycle of the last good B of each CQ
  int unsigned cqe_write_count[int unsigned];
  longint unsigned first_fetch_cycle;
  bit [127:0] cqe_log[$];  // CQE beats for the host driver's posting check
  longint unsigned cqe_log_addr[$];
  int unsigned cqe_log_cq[$];
  int unsigned read_bytes;
  int unsigned write_bytes;
  int unsigned errors;

  bit trace;

  initial begin
    trace = $test$plusargs("axi_trace");
    rng = new(plusarg_int("seed", 1), 11);
    first_fetch_cycle = 0;
  end

  // HOST ACCESS
  function automatic int unsigned read32(longint unsigned addr);
    bit [127:0] line;
    line = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
    return line[(addr[3:2])*32+:32];
  endfunction

  function automatic void write32(longint unsigned addr, int unsigned data);
    bit [127:0] line;
    line = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
    line[(addr[3:2])*32+:32] = data;
    mem[addr>>4] = line;
  endfunction

  function automatic void write8(longint unsigned addr, bit [7:0] data);
    bit [127:0] line;
    line = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
    line[(addr[3:0])*8+:8] = data;
    mem[addr>>4] = line;
  endfunction

  function automatic bit [7:0] read8(longint unsigned addr);
    bit [127:0] line;
    line = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
    return line[(addr[3:0])*8+:8];
  endfunction

  function automatic void set_err_window(longint unsigned addr, longint unsigned len, bit on,
                                         bit decerr = 0);
    if (on) begin
      err_base.push_back(addr);
      err_len.push_back(len);
      err_dec.push_back(decerr);
      return;
    end
    foreach (err_base[i]) begin
      if (err_base[i] == addr && err_len[i] == len) begin
        err_base.delete(i);
        err_len.delete(i);
        err_dec.delete(i);
        return;
      end
    end
  endfunction

  function automatic bit hits_err(longint unsigned addr, longint unsigned len);
    foreach (err_base[i]) begin
      if (addr < err_base[i] + err_len[i] && err_base[i] < addr + len) return 1;
    end
    return 0;
  endfunction

  // A burst that touches a DECERR window answers DECERR, and so does every
  // failing burst under err_decode.
  function automatic bit hits_decerr(longint unsigned addr, longint unsigned len);
    foreach (err_base[i]) begin
      if (err_dec[i] && addr < err_base[i] + err_len[i] && err_base[i] < addr + len) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned size_bytes(logic [2:0] code);
    return 128 << code;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("axi_mem: %s", text);
  endfunction

  // BURST CHECKS
  // The first beat may start at any dword, so the burst carries
  // (len + 1) * 16 bytes less the offset of the start address.
  function automatic void check_burst(string kind, int unsigned id, longint unsigned addr,
                                      int unsigned len, int unsigned size, int unsigned burst,
                                      int unsigned limit);
    longint unsigned first;
    longint unsigned last;
    int unsigned     bytes;
    first = addr;
    last  = {addr[63:4], 4'h0} + (len + 1) * 16 - 1;
    bytes = last - first + 1;
    if (size != 4) fail($sformatf("%s id %0h size %0d, expected 4", kind, id, size));
    if (burst != 1) fail($sformatf("%s id %0h burst %0d, expected INCR", kind, id, burst));
    // command data may start at any byte, for SGL data blocks
    if (addr[1:0] != 0 && (id >> (IdW - 2)) != 0)
      fail($sformatf("%s id %0h address %h not dword aligned", kind, id, addr));
    if (kind == "AR" && (id >> (IdW - 2)) == 2 && addr[3:0] != 0)
      fail($sformatf("AR id %0h address %h: a list or descriptor read not 16-byte aligned", id, addr));
    if (first[63:12] != last[63:12])
      fail($sformatf("%s id %0h address %h len %0d crosses 4 KiB", kind, id, addr, len));
    if (bytes > limit)
      fail($sformatf(
           "%s id %0h address %h len %0d is %0d bytes, limit %0d", kind, id, addr, len, bytes, limit
           ));
  endfunction

  // RESET STOP AND STALE RESPONSES
  // After a write of CC.EN 0 is taken on BAR0, every AR or AW on m_axi and
  // every message AW must be presented within ResetStopCycles, counted from
  // the edge at which both halves of the write were taken. A request held by a
  // low ready may wait past that. The window closes with the next write of
  // CC.EN 1 or with rst_n.
  localparam int unsigned ResetStopCycles = 8;

  bit          ar_hold;  // a test keeps arready low while set
  bit          aw_hold;  // a test keeps awready low while set
  bit          stale_return;  // responses of open transactions go on until the flush ack
  bit          stale_quiet;  // no new stale response, the ack is near
  int unsigned stale_beats;  // R beats and B responses taken during the flush
  int unsigned reset_late_starts;
  bit          reset_window;
  longint unsigned reset_taken;
  bit cc_enabled;
  bit bar_aw_seen, bar_w_seen;
  bit [13:0] bar_addr;
  bit [31:0] bar_data;
  bit [3:0] bar_strb;
  bit stop_ar_held, stop_aw_held, stop_msix_held;

  function automatic void reset_late(string what);
    reset_late_starts++;
    fail($sformatf("%s presented %0d cycles after the write of CC.EN 0", what,
                   tb.cycle - reset_taken));
  endfunction

  always @(posedge clk) begin
    if (!tb.rst_n) begin
      cc_enabled = 0;
      reset_window = 0;
      bar_aw_seen = 0;
      bar_w_seen = 0;
    end else begin
      if (reset_window && tb.cycle > reset_taken + ResetStopCycles) begin
        if (tb.m_axi_arvalid && !stop_ar_held)
          reset_late($sformatf("AR id %h address %h", tb.m_axi_arid, tb.m_axi_araddr));
        if (tb.m_axi_awvalid && !stop_aw_held)
          reset_late($sformatf("AW id %h address %h", tb.m_axi_awid, tb.m_axi_awaddr));
        if (tb.m_msix_awvalid && !stop_msix_held)
          reset_late($sformatf("message AW address %h", tb.m_msix_awaddr));
      end

      if (tb.s_bar_awvalid && tb.s_bar_awready) begin
        bar_aw_seen = 1;
        bar_addr = tb.s_bar_awaddr;
      end
      if (tb.s_bar_wvalid && tb.s_bar_wready) begin
        bar_w_seen = 1;
        bar_data = tb.s_bar_wdata;
        bar_strb = tb.s_bar_wstrb;
      end
      if (bar_aw_seen && bar_w_seen) begin
        bar_aw_seen = 0;
        bar_w_seen = 0;
        if (bar_addr[13:2] == 12'(RegCc >> 2) && bar_strb[0]) begin
          if (cc_enabled && !bar_data[0]) begin
            reset_window = 1;
            reset_taken = tb.cycle;
          end
          if (bar_data[0]) reset_window = 0;
          cc_enabled = bar_data[0];
        end
      end
    end
    stop_ar_held = tb.m_axi_arvalid && !tb.m_axi_arready;
    stop_aw_held = tb.m_axi_awvalid && !tb.m_axi_awready;
    stop_msix_held = tb.m_msix_awvalid && !tb.m_msix_awready;
  end

  // READ CHANNELS
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      reads.delete();
      outstanding_reads = 0;
      r_busy = 0;
    end else if (flush_req && !(stale_return && !flush_ack)) begin
      reads.delete();
      outstanding_reads = 0;
      r_busy = 0;
      rvalid <= 1'b0;
      rlast  <= 1'b0;
    end else begin
      // AR accept
      if (arvalid && arready) begin
        read_t request;
        int unsigned limit;
        limit = size_bytes(cfg_mrrs) < 256 ? size_bytes(cfg_mrrs) : 256;
        check_burst("AR", arid, araddr, arlen, arsize, arburst, limit);
        if (trace) $display("%0d AR id %h addr %h len %0d", cycle, arid, araddr, arlen);
        request.addr  = araddr;
        request.beats = arlen + 1;
        request.sent  = 0;
        request.due   = cycle + rng.range(read_latency_min, read_latency_max);
        request.error = hits_err(araddr, request.beats * 16 - araddr[3:0]);
        request.decerr = hits_decerr(araddr, request.beats * 16 - araddr[3:0]);
        if (!reads.exists(arid)) reads[arid] = {};
        // same-ID returns may not overtake, so a request is never due before the one ahead of it
        if (reads[arid].size() != 0 && request.due < reads[arid][$].due)
          request.due = reads[arid][$].due;
        reads[arid].push_back(request);
        outstanding_reads++;
        if (outstanding_reads > outstanding_max) outstanding_max = outstanding_reads;
        if (outstanding_reads > MaxReads)
          fail($sformatf("%0d reads outstanding, limit %0d", outstanding_reads, MaxReads));
        if (arid[IdW-1-:2] == 2'd1 && first_fetch_cycle == 0) first_fetch_cycle = cycle;
        read_bytes += request.beats * 16;
      end
      arready <= rng.chance(ready_percent) && !ar_hold;

      // R beat taken
      if (rvalid && rready) begin
        if (trace) $display("%0d R id %h data %h last %0d", cycle, rid, rdata, rlast);
        begin
          read_t head;
          head = reads[r_id][0];
          head.sent++;
          reads[r_id][0] = head;
          if (head.sent == head.beats) begin
            void'(reads[r_id].pop_front());
            outstanding_reads--;
            if (reads[r_id].size() == 0) reads.delete(r_id);
          end
        end
        r_busy = 0;
      end

      // R beat offered, any ID whose head is due, interleaved beat by beat
      if (!r_busy) begin
        int unsigned due_ids[$];
        due_ids.delete();
        foreach (reads[id]) begin
          if (reads[id][0].due <= cycle) due_ids.push_back(id);
        end
        if (due_ids.size() != 0 && !stale_quiet && rng.chance(valid_percent)) begin
          read_t head;
          r_id   = due_ids[rng.range(0, due_ids.size()-1)];
          head   = reads[r_id][0];
          r_busy = 1;
          rvalid <= 1'b1;
          rid <= r_id[IdW-1:0];
          rdata <= head.error ? '0 : (mem.exists(
              (head.addr >> 4) + head.sent
          ) ? mem[(head.addr>>4)+head.sent] : '0);
          rresp <= !head.error ? pln_pkg::AXI_RESP_OKAY :
              (head.decerr || err_decode) ? pln_pkg::AXI_RESP_DECERR : pln_pkg::AXI_RESP_SLVERR;
          rlast <= (head.sent + 1 == head.beats);
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end
    end
  end

  // WRITE CHANNELS
  // Write data may arrive before its address, so beats wait in their own
  // queue and are applied in address order.
  bit              [127:0] wbeat_data                                              [$];
  bit              [ 15:0] wbeat_strb                                              [$];
  bit                      wbeat_last                                              [$];
  int unsigned             w_beat;
  bit                      w_error;
  bit                      w_decerr;
  bit                      aw_pending;
  longint unsigned         quiet_cycle = 64'hFFFF_FFFF_FFFF_FFFF;  // set by a test
  int unsigned             late_writes;
  bit                      cqe_after_data;  // set by a test that keeps one command in flight
  int unsigned             data_open;  // data bursts whose B has not been taken

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      writes.delete();
      resps.delete();
      wbeat_data.delete();
      wbeat_strb.delete();
      wbeat_last.delete();
      w_beat = 0;
      b_busy = 0;
      data_open = 0;
      cycle  = 0;
    end else if (flush_req && !(stale_return && !flush_ack)) begin
      cycle++;
      writes.delete();
      resps.delete();
      wbeat_data.delete();
      wbeat_strb.delete();
      wbeat_last.delete();
      w_beat = 0;
      b_busy = 0;
      data_open = 0;
      bvalid <= 1'b0;
    end else begin
      cycle++;

      // writes that start after the quiet point (a controller reset) are counted
      if (awvalid && !aw_pending && cycle > quiet_cycle) begin
        late_writes++;
        if (late_writes == 1)
          fail($sformatf(
               "AW id %h address %h started %0d cycles after the controller reset began",
               awid,
               awaddr,
               cycle - quiet_cycle
               ));
      end
      aw_pending = awvalid && !awready;

      if (awvalid && awready) begin
        write_t request;
        check_burst("AW", awid, awaddr, awlen, awsize, awburst, size_bytes(cfg_mps));
        if (trace) $display("%0d AW id %h addr %h len %0d", cycle, awid, awaddr, awlen);
        request.id = awid;
        request.addr = awaddr;
        request.beats = awlen + 1;
        writes.push_back(request);
        if (cqe_after_data && awid[IdW-1-:2] == 2'd3 && data_open != 0)
          fail($sformatf("CQE AW id %h while %0d data writes wait for their B", awid, data_open));
        if (awid[IdW-1-:2] == 2'd0) data_open++;
      end
      awready <= rng.chance(ready_percent) && !aw_hold;

      if (wvalid && wready) begin
        wbeat_data.push_back(wdata);
        wbeat_strb.push_back(wstrb);
        wbeat_last.push_back(wlast);
      end
      wready <= rng.chance(ready_percent);

      // apply beats to their bursts
      while (writes.size() != 0 && wbeat_data.size() != 0) begin
        write_t                  head;
        longint unsigned         line;
        bit              [127:0] data;
        bit              [ 15:0] strb;
        head = writes[0];
        line = (head.addr >> 4) + w_beat;
        data = wbeat_data.pop_front();
        strb = wbeat_strb.pop_front();
        if (w_beat == 0) begin
          w_error  = hits_err(head.addr, head.beats * 16 - head.addr[3:0]);
          w_decerr = hits_decerr(head.addr, head.beats * 16 - head.addr[3:0]);
        end
        if (wbeat_last.pop_front() != (w_beat + 1 == head.beats))
          fail($sformatf(
               "AW id %0h address %h beat %0d of %0d: WLAST wrong",
               head.id,
               head.addr,
               w_beat,
               head.beats
               ));
        if (w_beat == 0 && (strb & ((16'h1 << head.addr[3:0]) - 1)) != 0)
          fail($sformatf("AW id %0h address %h: strobes below the start address", head.id, head.addr
               ));
        if (!w_error) begin
          bit [127:0] old;
          old = mem.exists(line) ? mem[line] : '0;
          for (int b = 0; b < 16; b++) if (strb[b]) old[b*8+:8] = data[b*8+:8];
          mem[line] = old;
        end
        write_bytes += $countones(strb);
        // a CQE that failed never reached the host, so it needs no message
        if (head.id[IdW-1-:2] == 2'd3 && strb != 0 && !w_error) begin
          cqe_write_cycle[head.id[IdW-3:0]] = cycle;
          if (!cqe_write_count.exists(head.id[IdW-3:0])) cqe_write_count[head.id[IdW-3:0]] = 0;
          cqe_write_count[head.id[IdW-3:0]]++;
        end
        if (head.id[IdW-1-:2] == 2'd3 && strb != 0) begin
          cqe_log.push_back(data);
          cqe_log_addr.push_back(line << 4);
          cqe_log_cq.push_back(head.id[IdW-3:0]);
        end
        w_beat++;
        if (w_beat == head.beats) begin
          resp_t resp;
          resp.id = head.id;
          resp.due = cycle + rng.range(write_latency_min, write_latency_max);
          resp.error = w_error;
          resp.decerr = w_decerr;
          // same-ID responses in order
          foreach (resps[i])
          if (resps[i].id == resp.id && resps[i].due > resp.due) resp.due = resps[i].due;
          resps.push_back(resp);
          void'(writes.pop_front());
          w_beat = 0;
        end
      end

      // B
      if (bvalid && bready) begin
        b_busy = 0;
        if (bid[IdW-1-:2] == 2'd0) data_open--;
        if (bid[IdW-1-:2] == 2'd3 && bresp == pln_pkg::AXI_RESP_OKAY)
          cqe_resp_cycle[bid[IdW-3:0]] = tb.cycle;
      end
      if (!b_busy) begin
        int pick;
        pick = -1;
        foreach (resps[i]) begin
          if (resps[i].due <= cycle) begin
            bit blocked;
            blocked = 0;
            for (int j = 0; j < i; j++) if (resps[j].id == resps[i].id) blocked = 1;
            if (!blocked) begin
              pick = i;
              break;
            end
          end
        end
        if (pick >= 0 && !stale_quiet && rng.chance(valid_percent)) begin
          bvalid <= 1'b1;
          bid <= resps[pick].id[IdW-1:0];
          bresp <= !resps[pick].error ? pln_pkg::AXI_RESP_OKAY :
              (resps[pick].decerr || err_decode) ? pln_pkg::AXI_RESP_DECERR :
              pln_pkg::AXI_RESP_SLVERR;
          resps.delete(pick);
          b_busy = 1;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // FLUSH AFTER A BLOCK RESET
  // Everything still open is dropped, as the bridge does for a master that was reset.
  int unsigned flush_delay;
  bit flush_hold;  // a test keeps flush_ack low while set

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_ack <= 1'b0;
      flush_delay = 0;
    end else if (flush_req) begin
      if (flush_hold) flush_ack <= 1'b0;
      else if (flush_delay == 0 && !(stale_return && (rvalid || bvalid))) flush_ack <= 1'b1;
      else if (flush_delay != 0) flush_delay--;
      if ((arvalid || awvalid) && !flush_ack) fail("AR or AW issued during the flush");
      if (!flush_ack && ((rvalid && rready) || (bvalid && bready))) stale_beats++;
    end else begin
      flush_ack <= 1'b0;
      flush_delay = stale_return ? rng.range(300, 400) : rng.range(0, 12);
    end
    // Offers stop a few cycles ahead of the ack, so no response is on the
    // bus once the ack is given.
    stale_quiet <= stale_return && flush_req && flush_delay < 8;
  end

  function automatic int unsigned writes_pending();
    return writes.size() + resps.size() + (b_busy ? 1 : 0);
  endfunction

endmodule
