// MEETING MONITORS
// A BAR write counts from the edge at which its address and data have both
// been taken, and a fetch, CQE write or message from the edge at which its
// valid is first seen. Every cycle below is the tb cycle seen at that edge.
int unsigned     meet_sq = 0;  // SQ whose fetches are checked, 0 for none
int unsigned     meet_sq_tail;  // tail as last taken on its doorbell
int unsigned     meet_sq_line;  // 16-byte line of the SQ the next fetch must start at
int unsigned     meet_sq_lines;  // lines fetched
longint unsigned meet_fetch_rise = 0;
longint unsigned meet_fetch_rises[$];
int unsigned     meet_cq = 0;  // CQ whose posts are checked, 0 for none
int unsigned     meet_cq_head;  // head as last taken on its doorbell
int unsigned     meet_cq_slot;  // slot the next post must use
longint unsigned meet_post_rise = 0;
int unsigned     meet_posts = 0;
longint unsigned meet_admin_post_rise = 0;
int unsigned     meet_post_near;  // posts within 3 cycles of a head doorbell
longint unsigned meet_cq_db_taken = 0;
longint unsigned meet_events[$];  // write responses of the CQEs of meet_cq
int              meet_vec = -1;  // vector whose table writes are recorded
longint unsigned meet_bar_taken;

// states of the watched vector's entry, one per table write
int unsigned     meet_tab_data[$];
bit              meet_tab_mask[$];
longint unsigned meet_tab_taken[$];  // edge the write was taken, index 1 up
longint unsigned meet_tab_resp[$];  // edge of its write response, index 1 up

typedef struct {
  longint unsigned addr;
  int unsigned     data;
  longint unsigned rise;
} meet_msg_t;

meet_msg_t       meet_msgs[$];
longint unsigned meet_msix_rise_now = 0;
longint unsigned meet_msix_rise[$];
longint unsigned meet_msix_addr[$];
int unsigned     meet_msix_data[$];

bit meet_ar_busy = 0, meet_aw_busy = 0, meet_msix_busy = 0;
bit meet_bar_aw_seen, meet_bar_w_seen;
int unsigned meet_bar_addr, meet_bar_data;
bit [3:0] meet_bar_strb;

function automatic void meet_fetch(longint unsigned addr, int unsigned len);
  int unsigned line;
  int unsigned size;
  int unsigned avail;
  size = sq_size[meet_sq] * 4;
  line = (addr - sq_base[meet_sq]) / 16;
  avail = (meet_sq_tail * 4 + size - meet_sq_line) % size;
  if (addr[3:0] != 0 || line != meet_sq_line)
    tb_fail($sformatf("SQ %0d fetch at %h, expected line %0d", meet_sq, addr, meet_sq_line));
  else if (line + len + 1 > size)
    tb_fail($sformatf("SQ %0d fetch of %0d lines at line %0d runs past the end", meet_sq, len + 1,
                      line));
  else if (len + 1 > avail)
    tb_fail($sformatf(
            "SQ %0d fetch of %0d lines at line %0d past the tail %0d taken before it",
            meet_sq,
            len + 1,
            line,
            meet_sq_tail
            ));
  meet_sq_line = (line + len + 1) % size;
  meet_sq_lines += len + 1;
  meet_fetch_rise = cycle;
  meet_fetch_rises.push_back(cycle);
endfunction

function automatic void meet_post(longint unsigned addr);
  int unsigned slot;
  slot = (addr - cq_base[meet_cq]) / 16;
  if (slot != meet_cq_slot)
    tb_fail($sformatf("CQ %0d: CQE AW to slot %0d, expected %0d", meet_cq, slot, meet_cq_slot));
  else if ((slot + 1) % cq_size[meet_cq] == meet_cq_head)
    tb_fail($sformatf(
            "CQ %0d: CQE AW to slot %0d while full, head %0d taken before it",
            meet_cq,
            slot,
            meet_cq_head
            ));
  meet_cq_slot = (slot + 1) % cq_size[meet_cq];
  meet_post_rise = cycle;
  meet_posts++;
  if (cycle <= meet_cq_db_taken + 3 && meet_cq_db_taken <= cycle + 3) meet_post_near++;
endfunction

function automatic void meet_bar_write(int unsigned addr, int unsigned data, bit [3:0] strb);
  int unsigned entry;
  meet_bar_taken = cycle;
  if (strb != 4'hF) return;
  if (meet_sq != 0 && addr == RegDoorbell + 8 * meet_sq) meet_sq_tail = data;
  if (meet_cq != 0 && addr == RegDoorbell + 8 * meet_cq + 4) begin
    meet_cq_head = data;
    meet_cq_db_taken = cycle;
    if (cycle <= meet_post_rise + 3) meet_post_near++;
  end
  entry = RegMsixTable + 16 * meet_vec;
  if (meet_vec >= 0 && (addr == entry + 8 || addr == entry + 12)) begin
    meet_tab_data.push_back(addr == entry + 8 ? data : meet_tab_data[$]);
    meet_tab_mask.push_back(addr == entry + 12 ? data[0] : meet_tab_mask[$]);
    meet_tab_taken.push_back(cycle);
    meet_tab_resp.push_back('1);
  end
endfunction

always @(posedge clk) begin
  if (m_axi_arvalid && !meet_ar_busy && meet_sq != 0 && m_axi_arid == {2'd1, 9'(meet_sq)})
    meet_fetch(m_axi_araddr, m_axi_arlen);
  meet_ar_busy = m_axi_arvalid && !m_axi_arready;

  if (m_axi_awvalid && !meet_aw_busy && meet_cq != 0 && m_axi_awid == {2'd3, 9'(meet_cq)})
    meet_post(m_axi_awaddr);
  if (m_axi_awvalid && !meet_aw_busy && m_axi_awid == {2'd3, 9'd0}) meet_admin_post_rise = cycle;
  meet_aw_busy = m_axi_awvalid && !m_axi_awready;
  if (m_axi_bvalid && m_axi_bready && meet_cq != 0 && m_axi_bid == {2'd3, 9'(meet_cq)})
    meet_events.push_back(cycle);

  // The outputs are undefined before the first reset edge.
  if (!rst_n) begin
    meet_msix_busy = 0;
    meet_msix_rise.delete();
    meet_msix_addr.delete();
    meet_msix_data.delete();
    meet_bar_aw_seen = 0;
    meet_bar_w_seen  = 0;
  end else begin
    if (m_msix_awvalid && !meet_msix_busy) meet_msix_rise_now = cycle;
    meet_msix_busy = m_msix_awvalid && !m_msix_awready;
    if (m_msix_awvalid && m_msix_awready) begin
      meet_msix_rise.push_back(meet_msix_rise_now);
      meet_msix_addr.push_back(m_msix_awaddr);
    end
    if (m_msix_wvalid && m_msix_wready) meet_msix_data.push_back(m_msix_wdata);
    while (meet_msix_rise.size() != 0 && meet_msix_data.size() != 0) begin
      meet_msg_t message;
      message.addr = meet_msix_addr.pop_front();
      message.data = meet_msix_data.pop_front();
      message.rise = meet_msix_rise.pop_front();
      meet_msgs.push_back(message);
    end

    if (s_bar_awvalid && s_bar_awready) begin
      meet_bar_aw_seen = 1;
      meet_bar_addr = s_bar_awaddr;
    end
    if (s_bar_wvalid && s_bar_wready) begin
      meet_bar_w_seen = 1;
      meet_bar_data   = s_bar_wdata;
      meet_bar_strb   = s_bar_wstrb;
    end
    if (meet_bar_aw_seen && meet_bar_w_seen) begin
      meet_bar_aw_seen = 0;
      meet_bar_w_seen  = 0;
      meet_bar_write(meet_bar_addr, meet_bar_data, meet_bar_strb);
    end
  end
end

// A BAR write that starts in the current cycle, without the random gaps of
// the register server.
task automatic meet_write(int unsigned addr, int unsigned data);
  u_bar.lock();
  u_bar.write_now(addr, data);
  u_bar.busy = 0;
endtask

// Consumes the new entries of a held CQ without writing its head doorbell.
task automatic meet_reap(int unsigned cqid, output int unsigned count);
  int unsigned     dw    [4];
  longint unsigned entry;
  count = 0;
  drain_cqe_log();
  forever begin
    entry = cq_base[cqid] + cq_head[cqid] * 16;
    for (int i = 0; i < 4; i++) dw[i] = host_read32(entry + 4 * i);
    if (dw[3][16] != cq_phase[cqid]) break;
    check_cqe(cqid, dw);
    count++;
    cq_head[cqid]++;
    if (cq_head[cqid] == cq_size[cqid]) begin
      cq_head[cqid]  = 0;
      cq_phase[cqid] = ~cq_phase[cqid];
    end
  end
endtask

task automatic meet_wait_done(int unsigned key, int unsigned bound, string what);
  longint unsigned start;
  start = cycle;
  while (!cmds[key].done && cycle < start + bound) @(posedge clk);
  if (!cmds[key].done) tb_fail($sformatf("%s did not complete within %0d cycles", what, bound));
endtask

// SQ TAIL DOORBELL AGAINST A FETCH OF THAT SQ
// A first doorbell starts a fetch, and a second one for the same SQ is taken
// at every offset from before the fetch decision to after its AR. No fetch
// may read past the tail taken before its AR rose, and the entries of the
// second doorbell must still be fetched.
task automatic test_meet_sq_doorbell();
  int unsigned     key;
  int unsigned     first;
  int unsigned     second;
  int unsigned     keys      [$];
  int              offset_min;
  int              offset_max;
  longint unsigned ring_cycle;
  longint unsigned second_cycle;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  u_mem.read_latency_min = 40;
  u_mem.read_latency_max = 40;
  meet_sq_tail = sq_tail[1];
  meet_sq_line = sq_tail[1] * 4;
  meet_sq_lines = 0;
  meet_sq = 1;
  offset_min = 1000;
  offset_max = -1000;

  for (int unsigned gap = 0; gap < 48; gap++) begin
    first  = 1 + gap % 3;
    second = 1 + (gap / 3) % 3;
    keys.delete();
    for (int unsigned i = 0; i < first + second; i++) begin
      io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key, .ring(0));
      keys.push_back(key);
    end

    @(posedge clk);
    meet_write(RegDoorbell + 8, (sq_tail[1] + sq_size[1] - second) % sq_size[1]);
    ring_cycle = meet_bar_taken;
    wait_cycles(gap);
    meet_write(RegDoorbell + 8, sq_tail[1]);
    second_cycle = meet_bar_taken;
    foreach (keys[i]) meet_wait_done(keys[i], 3000, $sformatf("Flush %0d of gap %0d", i, gap));

    // offset of the second doorbell from the first fetch after the first one
    foreach (meet_fetch_rises[f]) begin
      if (meet_fetch_rises[f] > ring_cycle) begin
        int offset;
        offset = int'(second_cycle) - int'(meet_fetch_rises[f]);
        if (offset < offset_min) offset_min = offset;
        if (offset > offset_max) offset_max = offset;
        break;
      end
    end
    meet_fetch_rises.delete();
  end
  wait_idle();
  $display("tb: second doorbell taken %0d to %0d cycles from the first fetch AR", offset_min,
           offset_max);
  if (offset_min > -4 || offset_max < 2)
    tb_fail($sformatf(
            "the sweep covered only %0d to %0d cycles around the fetch", offset_min, offset_max));
  if (meet_sq_lines != 4 * (sq_seq_tail[1]))
    tb_fail($sformatf("%0d SQ lines fetched for %0d entries", meet_sq_lines, sq_seq_tail[1]));
  meet_sq = 0;
endtask

// CQ HEAD DOORBELL AGAINST A POST TO THAT CQ
// A CQ of 3 entries is kept busy with Flushes and the host writes the head
// doorbell at every offset after a post. Every CQE AW must find room by the
// head taken before it, and a post held by a full CQ must go once the
// doorbell frees it.
task automatic test_meet_cq_doorbell();
  int unsigned key;
  int unsigned status;
  int unsigned count;
  int unsigned submitted;
  longint unsigned last_post;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  msix_program(1);
  create_cq(1, 3, 1, 1, status);
  create_sq(1, 32, 1, 0, status);
  cq_hold[1] = 1;
  u_mem.write_latency_min = 4;
  u_mem.write_latency_max = 12;
  meet_cq_head = 0;
  meet_cq_slot = 0;
  meet_post_near = 0;
  meet_cq = 1;

  submitted = 0;
  for (int unsigned round = 0; round < 300; round++) begin
    int unsigned gap;
    gap = round % 24;
    while (outstanding < 6 && submitted < 600) begin
      io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
      submitted++;
    end
    last_post = meet_post_rise;
    for (int i = 0; i < 3000 && meet_post_rise == last_post; i++) @(posedge clk);
    if (meet_post_rise == last_post) begin
      tb_fail($sformatf("no CQE posted to CQ 1 in round %0d", round));
      break;
    end
    wait_cycles(gap);
    meet_reap(1, count);
    if (count != 0) meet_write(RegDoorbell + 12, cq_head[1]);
  end

  // drain what is left
  for (int i = 0; i < 200 && outstanding != 0; i++) begin
    wait_cycles(host_rng.range(0, 30));
    meet_reap(1, count);
    if (count != 0) meet_write(RegDoorbell + 12, cq_head[1]);
  end
  wait_idle();
  $display("tb: %0d posts within 3 cycles of a head doorbell", meet_post_near);
  if (meet_post_near < 10)
    tb_fail($sformatf("only %0d posts met a head doorbell within 3 cycles", meet_post_near));
  meet_cq = 0;
  cq_hold[1] = 0;
endtask

// MESSAGES AGAINST TABLE WRITES
// The entry that a message may carry: a message whose AW rose at or before
// the edge a table write was taken has the entry before it, one whose AW
// rose after the write response has the new one, and one in between either.
// A masked state allows no message.
function automatic void meet_check_msgs(int unsigned vector, longint unsigned addr,
                                        longint unsigned from);
  foreach (meet_msgs[m]) begin
    int unsigned low;
    int unsigned high;
    bit ok;
    if (meet_msgs[m].addr != addr || meet_msgs[m].rise < from) continue;
    low  = 0;
    high = 0;
    for (int j = 1; j < meet_tab_data.size(); j++) begin
      if (meet_tab_resp[j] < meet_msgs[m].rise) low = j;
      if (meet_tab_taken[j] < meet_msgs[m].rise) high = j;
    end
    ok = 0;
    for (int unsigned k = low; k <= high; k++)
    if (!meet_tab_mask[k] && meet_tab_data[k] == meet_msgs[m].data) ok = 1;
    if (!ok)
      tb_fail($sformatf(
              "vector %0d: message data %h with AW at cycle %0d fits no entry state %0d to %0d",
              vector,
              meet_msgs[m].data,
              meet_msgs[m].rise,
              low,
              high
              ));
  end
endfunction

function automatic int unsigned meet_msgs_after(longint unsigned addr, longint unsigned from);
  int unsigned count;
  count = 0;
  foreach (meet_msgs[m]) if (meet_msgs[m].addr == addr && meet_msgs[m].rise > from) count++;
  return count;
endfunction

task automatic meet_table_write(int unsigned vector, int unsigned dword, int unsigned data);
  meet_write(RegMsixTable + 16 * vector + 4 * dword, data);
  meet_tab_resp[meet_tab_resp.size()-1] = u_bar.b_cycle;
  if (dword == 2) u_msix.table_data[vector] = data;
  if (dword == 3) begin
    u_msix.table_mask[vector] = data[0];
    if (data[0]) u_msix.mask_cycle[vector] = u_msix.cycle;
  end
endtask

// One Flush on SQ 1 and the edge of its CQE's write response.
task automatic meet_one_event(output longint unsigned event_cycle);
  int unsigned key;
  int unsigned events;
  events = meet_events.size();
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  while (meet_events.size() == events) @(posedge clk);
  event_cycle = meet_events[$];
endtask

// The vector's own check after a phase: the last event is covered by a
// message whose AW rose after it, or is pending while the vector is held.
int unsigned meet_held_sent;  // held phases whose last event was sent before the hold
int unsigned meet_held_pending;  // and those where it was left pending

task automatic meet_expect_cover(int unsigned vector, longint unsigned addr, bit held, string what);
  int unsigned pba;
  bit covered;
  covered = meet_msgs_after(addr, meet_events[$]) != 0;
  if (held && covered) meet_held_sent++;
  if (held && !covered) meet_held_pending++;
  reg_read(RegMsixPba + 4 * (vector / 32), pba);
  if (held && pba[vector%32] == covered)
    tb_fail($sformatf("%s: PBA bit %0d with the last event %s", what, pba[vector%32],
                      covered ? "sent" : "not sent"));
  if (!held && (!covered || pba[vector%32]))
    tb_fail($sformatf("%s: last event %s, PBA bit %0d", what, covered ? "sent" : "not sent",
                      pba[vector%32]));
endtask

task automatic meet_msix_setup(output int unsigned vector, output longint unsigned addr);
  int unsigned status;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  vector = 1;
  msix_program(vector);
  create_cq(1, 64, vector, 1, status);
  create_sq(1, 64, 1, 0, status);
  use_interrupts = 1;
  u_mem.write_latency_min = 10;
  u_mem.write_latency_max = 10;
  addr = u_msix.table_addr[vector];
  meet_tab_data = '{u_msix.table_data[vector]};
  meet_tab_mask = '{0};
  meet_tab_taken = '{0};
  meet_tab_resp = '{0};
  meet_msgs.delete();
  meet_events.delete();
  meet_cq = 1;
  meet_cq_slot = 0;
  meet_cq_head = 0;
  meet_vec = vector;
  u_msix.loose_vector = vector;
endtask

// The sweep must reach both sides of the moment of the hold.
function automatic void meet_expect_both(string what);
  $display("tb: %s: %0d events sent before it, %0d left pending", what, meet_held_sent,
           meet_held_pending);
  if (meet_held_sent == 0 || meet_held_pending == 0)
    tb_fail($sformatf("%s: the sweep did not cross the message", what));
endfunction

// Table data write, mask and unmask at every offset from a CQE's write response.
task automatic test_meet_msix_table();
  int unsigned vector;
  longint unsigned addr;
  longint unsigned event_cycle;
  longint unsigned start;
  int unsigned second_near;
  meet_msix_setup(vector, addr);
  start = cycle;

  // new message data
  for (int unsigned delay = 0; delay < 16; delay++) begin
    meet_one_event(event_cycle);
    wait_cycles(delay);
    meet_table_write(vector, 2, 32'h0005_0000 | ((delay + 1) << 8) | vector);
    wait_cycles(100);
    meet_expect_cover(vector, addr, 0, $sformatf("data write %0d cycles after the event", delay));
  end

  // mask, then unmask later
  meet_held_sent = 0;
  meet_held_pending = 0;
  for (int unsigned delay = 0; delay < 16; delay++) begin
    meet_one_event(event_cycle);
    wait_cycles(delay);
    meet_table_write(vector, 3, 1);
    wait_cycles(100);
    meet_expect_cover(vector, addr, 1, $sformatf("mask %0d cycles after the event", delay));
        meet_table_write(vector, 3, 0);
    wait_cycles(100);
    meet_expect_cover(vector, addr, 0, $sformatf("unmask after a mask at %0d cycles", delay));
    if (meet_msgs_after(addr, event_cycle) > 1)
      tb_fail($sformatf("%0d messages for one event, mask at %0d cycles",
                        meet_msgs_after(addr, event_cycle), delay));
  end

  meet_expect_both("mask");

  // masked vector, unmasked around the event
  for (int unsigned delay = 0; delay < 24; delay++) begin
    int unsigned key;
    int unsigned events;
    int unsigned posts;
    longint unsigned unmask_cycle;
    meet_table_write(vector, 3, 1);
    events = meet_events.size();
    posts  = meet_posts;
    io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
    while (meet_posts == posts) @(posedge clk);
    wait_cycles(delay);
    meet_table_write(vector, 3, 0);
    unmask_cycle = meet_bar_taken;
    while (meet_events.size() == events) @(posedge clk);
    wait_cycles(100);
    meet_expect_cover(vector, addr, 0, $sformatf("unmask %0d cycles after the CQE AW", delay));
    if (meet_msgs_after(addr, unmask_cycle - 1) > 1)
      tb_fail($sformatf("%0d messages after an unmask %0d cycles after the CQE AW",
                        meet_msgs_after(addr, unmask_cycle - 1), delay));
  end
  // a second event around the AW of the first event's message
  second_near = 0;
  for (int unsigned delay = 0; delay < 32; delay++) begin
    int unsigned key;
    int unsigned events;
    events = meet_events.size();
    io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
    wait_cycles(delay);
    io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
    while (meet_events.size() < events + 2) @(posedge clk);
    wait_cycles(100);
    meet_expect_cover(vector, addr, 0, $sformatf("second event %0d cycles later", delay));
    foreach (meet_msgs[m])
    if (meet_msgs[m].addr == addr && meet_msgs[m].rise <= meet_events[$] + 2 &&
        meet_events[$] <= meet_msgs[m].rise + 2)
      second_near++;
  end
  $display("tb: %0d second events within 2 cycles of a message AW", second_near);
  if (second_near == 0) tb_fail("no second event met a message AW");

  wait_idle();
  meet_check_msgs(vector, addr, start);
  begin
    int unsigned near;
    near = 0;
    foreach (meet_msgs[m])
    foreach (meet_tab_taken[j])
    if (j != 0 && meet_msgs[m].rise <= meet_tab_taken[j] + 3 && meet_tab_taken[j] <= meet_msgs[m].rise + 3)
      near++;
    $display("tb: %0d messages within 3 cycles of a table write", near);
    if (near < 4) tb_fail($sformatf("only %0d messages met a table write", near));
  end
  meet_cq = 0;
  meet_vec = -1;
  u_msix.loose_vector = -1;
endtask

// Function mask and MSI-X Enable at every offset from a CQE's write response.
// Both act one cycle after they change, and an AW driven from the old value
// may follow one cycle later, so a message whose AW rises three or more
// edges after the change is a fault.
task automatic test_meet_msix_function();
  int unsigned vector;
  longint unsigned addr;
  longint unsigned event_cycle;
  longint unsigned change;
  int unsigned edge_msgs;
  meet_msix_setup(vector, addr);
  edge_msgs = 0;
  meet_held_sent = 0;
  meet_held_pending = 0;

  for (int unsigned round = 0; round < 32; round++) begin
    bit enable;
    enable = round % 2;
    meet_one_event(event_cycle);
    wait_cycles(round / 2);
    @(posedge clk);
    if (enable) cfg_msix_en <= 1'b0;
    else cfg_msix_fmask <= 1'b1;
    change = cycle;
    wait_cycles(100);
    foreach (meet_msgs[m])
    if (meet_msgs[m].addr == addr && meet_msgs[m].rise >= change && meet_msgs[m].rise < change + 3)
      edge_msgs++;
    foreach (meet_msgs[m])
    if (meet_msgs[m].addr == addr && meet_msgs[m].rise >= change + 3)
      tb_fail($sformatf("message AW %0d cycles after %s", meet_msgs[m].rise - change,
                        enable ? "MSI-X Enable fell" : "the function mask rose"));
    meet_expect_cover(vector, addr, 1, $sformatf(
                      "%s %0d cycles after the event", enable ? "disable" : "function mask",
                      round / 2));
    @(posedge clk);
    cfg_msix_en <= 1'b1;
    cfg_msix_fmask <= 1'b0;
    change = cycle;
    wait_cycles(100);
    meet_expect_cover(vector, addr, 0, "after the function became deliverable");
    if (meet_msgs_after(addr, event_cycle) > 1)
      tb_fail($sformatf("%0d messages for one event", meet_msgs_after(addr, event_cycle)));
  end
  meet_expect_both("function mask and MSI-X Enable");
  $display("tb: %0d messages rose in the two cycles after a change", edge_msgs);
  wait_idle();
  meet_cq = 0;
  meet_vec = -1;
  u_msix.loose_vector = -1;
endtask

// DELETE I/O SQ AGAINST A DOORBELL OF THAT SQ
// Three entries wait in SQ 1 without a doorbell while Delete I/O SQ 1 is
// submitted. Their doorbell is taken at every offset from the admin doorbell
// to after the Delete's completion. Either all three complete (Success, or
// Command Aborted due to SQ Deletion) before the Delete, or none does.
task automatic test_meet_delete_sq();
  int unsigned key;
  int unsigned delete_key;
  int unsigned status;
  int unsigned taken;
  int unsigned ignored;
  int unsigned keys[$];
  sqe_t sqe;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  u_mem.read_latency_min = 40;
  u_mem.read_latency_max = 40;
  taken = 0;
  ignored = 0;

  for (int unsigned delay = 0; delay < 160; delay += 3) begin
    int unsigned posted;
    int unsigned done;
    longint unsigned admin_rise;
    create_pair(1, 16);
    meet_cq_slot = 0;
    meet_cq_head = 0;
    meet_cq = 1;
    for (int unsigned i = 0; i < 2; i++) begin
      io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
      wait_cmd(key);
    end
    keys.delete();
    for (int unsigned i = 0; i < 3; i++) begin
      io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key, .ring(0));
      cmds[key].alt_status = 'h008;
      keys.push_back(key);
    end

    sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
    sqe[10] = 1;
    submit(0, sqe, delete_key, .ring(0));
    admin_rise = meet_admin_post_rise;
    @(posedge clk);
    meet_write(RegDoorbell, sq_tail[0]);
    wait_cycles(delay);
    meet_write(RegDoorbell + 8, sq_tail[1]);
    meet_wait_done(delete_key, 5000, "Delete I/O SQ");
    if (cmds[delete_key].status != StSuccess)
      tb_fail($sformatf("Delete I/O SQ: status %s", status_text(cmds[delete_key].status)));
    wait_cycles(20);
    drain_cqe_log();
    posted = cq_posted[1];
    if (meet_admin_post_rise == admin_rise) tb_fail("no admin CQE AW seen for the Delete");
    else if (meet_post_rise >= meet_admin_post_rise && cq_posted[1] > 2)
      tb_fail($sformatf("CQE AW on CQ 1 at cycle %0d, the Delete's at %0d", meet_post_rise,
                        meet_admin_post_rise));
    wait_cycles(1000);
    drain_cqe_log();
    if (cq_posted[1] != posted)
      tb_fail($sformatf("%0d CQEs on CQ 1 after Delete I/O SQ completed", cq_posted[1] - posted));

    done = 0;
    foreach (keys[i]) if (cmds[keys[i]].done) done++;
    if (done == 3) taken++;
    else if (done == 0) ignored++;
    else tb_fail($sformatf("%0d of 3 entries of one doorbell completed around the Delete", done));
    foreach (keys[i]) begin
      if (!cmds[keys[i]].done) outstanding--;
      cmds.delete(keys[i]);
    end
    cmds.delete(delete_key);
    meet_cq = 0;
    sq_live[1] = 0;
    delete_queue(0, 1, status);
    if (status != StSuccess) tb_fail("Delete I/O CQ 1 failed");
  end
  $display("tb: the racing doorbell was taken %0d times and ignored %0d times", taken, ignored);
  if (taken == 0 || ignored == 0) tb_fail("the sweep did not cross the moment of the Delete");
endtask
