// SGL COMMANDS CAUGHT BY AN ABORT
// Unfetched targets wait behind the full CQ 1 and are aborted at decode,
// before any descriptor or SGL segment is used. Targets that wait for a
// channel have sent their backend descriptor, which must be cancelled and
// its status taken before the completion.
task automatic abort_sgl_unfetched();
  int unsigned targets[$];
  int unsigned aborts[$];
  int unsigned key;
  int unsigned descriptors;
  err_block_sq1();
  descriptors = u_be.desc_count[0] + u_be.desc_count[1];
  for (int unsigned i = 0; i < 2; i++) begin
    int unsigned opcode;
    opcode = i ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ;
    media_fill(1, 100 + 16 * i, 8);
    sgl_plan_even(8 * 512, host_rng.range(100, 700), host_rng.range(1, 3));
    sgl_io(1, opcode, 1, 100 + 16 * i, 8, key, PsdtSglBuffer, 0);
    targets.push_back(key);
  end
  wait_cycles(300);
  foreach (targets[i]) begin
    err_abort(1, cmds[targets[i]].cid, key);
    aborts.push_back(key);
  end
  wait_cycles(500);
  foreach (aborts[i])
    if (cmds[aborts[i]].done) tb_fail("an Abort ended before its unfetched target");
  err_unblock_sq1();
  foreach (targets[i]) err_expect_outcome(targets[i], aborts[i], 1, "unfetched SGL target");
  if (u_be.desc_count[0] + u_be.desc_count[1] != descriptors)
    tb_fail("an SGL command aborted at decode sent a backend descriptor");
endtask

task automatic abort_sgl_waiting(bit write);
  int unsigned     key;
  int unsigned     abort_key;
  int unsigned     cancels;
  int unsigned     holders      [$];
  int unsigned     opcode;
  int              tag;
  longint unsigned slba;
  longint unsigned cancel_cycle;
  opcode = write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ;
  slba = write ? 3000 : 4000;
  cancels = u_be.desc_count[6];
  u_be.wr_ready_percent = 1;
  for (int unsigned i = 0; i < pln_pkg::NumChan; i++) begin
    io_command(2, pln_pkg::OPC_NVM_WRITE, 1, 1000 + 64 * i + 1024 * write, 64, key);
    holders.push_back(key);
  end
  media_fill(1, slba, 8);
  sgl_io(2, opcode, 1, slba, 8, key);
  err_wait_backend_tag(write ? 1 : 0, slba, tag);
  wait_cycles(50);
  err_abort(2, cmds[key].cid, abort_key);
  wait_cycles(500);
  if (cmds[key].done) tb_fail("the SGL command waiting for a channel completed early");
  if (u_be.desc_count[6] != cancels) tb_fail("a cancel while every channel was held");
  u_be.wr_ready_percent = 85;
  for (int unsigned i = 0; i < 50000 && u_be.desc_count[6] == cancels; i++) @(posedge clk);
  cancel_cycle = cycle;
  err_expect_outcome(key, abort_key, 1,
                     write ? "SGL Write waiting for a channel" : "SGL Read waiting for a channel");
  if (u_be.desc_count[6] != cancels + 1)
    tb_fail($sformatf("%0d cancels for one aborted SGL command", u_be.desc_count[6] - cancels));
  if (tag >= 0) begin
    if (!u_be.cmds[tag].cancelled || u_be.cmds[tag].received != 0 || u_be.cmds[tag].queued != 0)
      tb_fail($sformatf(
              "aborted SGL tag %0h: cancelled %0d, %0d blocks written, %0d credited",
              tag,
              u_be.cmds[tag].cancelled,
              u_be.cmds[tag].received,
              u_be.cmds[tag].queued
              ));
    if (err_status_cycle[tag] < cancel_cycle || err_status_cycle[tag] > cmds[key].done_cycle)
      tb_fail($sformatf(
              "aborted SGL command completed at cycle %0d, its backend status was taken at cycle %0d",
              cmds[key].done_cycle,
              err_status_cycle[tag]
              ));
  end
  foreach (holders[i]) wait_cmd(holders[i]);
endtask

task automatic test_abort_sgl();
  sgl_bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  create_pair(2, 64);
  abort_sgl_unfetched();
  abort_sgl_waiting(1);
  abort_sgl_waiting(0);
  wait_idle();
  wait_cycles(200);
  if (u_be.active_count() != 0)
    tb_fail($sformatf("%0d backend commands still wait for their status", u_be.active_count()));
  pm_err_journal(0);
endtask

// SGL COMMANDS CUT BY RST_N
// No host access may touch a buffer, segment or queue of the traffic from
// before the reset once the block leaves it.
bit stale_watch;
bit stale_page  [longint unsigned];

always @(posedge clk) begin
  if (stale_watch && rst_n) begin
    if (m_axi_awvalid && m_axi_awready && stale_page.exists(m_axi_awaddr >> 12))
      tb_fail($sformatf("write to %h, a page of the traffic before rst_n", m_axi_awaddr));
    if (m_axi_arvalid && m_axi_arready && stale_page.exists(m_axi_araddr >> 12))
      tb_fail($sformatf("read of %h, a page of the traffic before rst_n", m_axi_araddr));
  end
end

task automatic test_sgl_rst_n();
  int unsigned queues;
  int unsigned delay;
  sgl_bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 64);
  u_mem.read_latency_min = 100;
  u_mem.read_latency_max = 400;
  sgl_traffic(queues, (NumIoCtx < 100) ? NumIoCtx + 16 : 100, 0);
  wait_cycles(host_rng.range(50, 600));

  // Pages are handed out in rising order, so the new traffic never reuses one.
  stale_page.delete();
  foreach (check_pages[p]) stale_page[check_pages[p]>>12] = 1;
  for (int unsigned q = 0; q < NumQ; q++) begin
    if (sq_live[q])
      for (int unsigned b = 0; b < sq_size[q] * 64; b += 4096) stale_page[(sq_base[q]+b)>>12] = 1;
    if (cq_live[q])
      for (int unsigned b = 0; b < cq_size[q] * 16; b += 4096) stale_page[(cq_base[q]+b)>>12] = 1;
  end
  $display("tb: %0d commands in flight at rst_n", outstanding);

  u_be.abort_seen = 0;
  delay = host_rng.range(1, 3);
  fork
    begin
      do @(posedge clk); while (rst_n);
      do @(posedge clk); while (!rst_n);
      stale_watch = 1;
    end
  join_none
  first_access_after_rst_n(delay);
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  u_bar.delay_percent = 30;
  forget_outstanding();
  sgl_arena_next = 0;
  fw_write('h00C, 32'h2);
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
  msix_program(0);
  controller_enable(16, 16);
  if (!u_be.abort_seen) tb_fail("no backend abort after rst_n");
  fork
    cq_reaper(0);
  join_none
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  sgl_traffic(queues, 40, 1 << 19);
  wait_idle();
  wait_cycles(500);
  stale_watch = 0;
endtask

// ABORTED WRITE WITH A LATE STATUS AND EVERY CONTEXT IN USE
// While the cancelled write's status is late, more Flushes than there are
// contexts are submitted, and every status queues behind the late one. The
// backend must then hold one command for every I/O context at once, so a
// context freed before its status would have been handed out again, and
// must never hold more.
int unsigned pool_peak;
bit          pool_watch;

always @(posedge clk) begin
  if (pool_watch) begin
    int unsigned active;
    active = u_be.active_count();
    if (active > pool_peak) pool_peak = active;
  end
end

task automatic test_abort_write_cancel_pool();
  int unsigned     key;
  int unsigned     abort_key;
  int unsigned     cancels;
  int unsigned     keys         [$];
  int unsigned     queues;
  int unsigned     flushes;
  int              tag;
  longint unsigned cancel_cycle;
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  queues = (NumIoq < 5) ? NumIoq : 5;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 128);
  cancels = u_be.desc_count[6];
  u_be.wr_ready_percent = 1;
  for (int unsigned i = 0; i < pln_pkg::NumChan; i++) begin
    io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 1000 + 64 * i, 64, key);
    keys.push_back(key);
  end
  media_fill(1, 2000, 8);
  io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 2000, 8, key);
  err_wait_backend_tag(1, 2000, tag);
  wait_cycles(50);

  err_abort(1, cmds[key].cid, abort_key);
  wait_cycles(500);
  if (u_be.desc_count[6] != cancels) tb_fail("a cancel while every channel was held");
  u_be.latency_min = 12000;
  u_be.latency_max = 12000;
  u_be.wr_ready_percent = 85;
  for (int unsigned i = 0; i < 50000 && u_be.desc_count[6] == cancels; i++) @(posedge clk);
  cancel_cycle = cycle;
  if (u_be.desc_count[6] != cancels + 1) tb_fail("no cancel for the aborted write");

  pool_peak = 0;
  pool_watch = 1;
  flushes = NumIoCtx + 32;
  for (int unsigned i = 0; i < flushes; i++) begin
    int unsigned other;
    int unsigned sqid;
    sqid = 2 + i % (queues - 1);
    io_command(sqid, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, other, .ring(0));
    keys.push_back(other);
    if (i % 8 == 7 || i + 1 == flushes) for (int unsigned q = 2; q <= queues; q++) ring_sq(q);
  end
  err_expect_outcome(key, abort_key, 1, "write waiting for a channel");
  pool_watch = 0;
  $display("tb: %0d backend commands at most while the status was late", pool_peak);
  if (pool_peak != NumIoCtx)
    tb_fail($sformatf(
            "%0d backend commands at most while the status was late, expected every one of %0d contexts",
            pool_peak,
            NumIoCtx
            ));
  if (tag >= 0) begin
    if (u_be.cmds[tag].received != 0)
      tb_fail($sformatf(
              "%0d blocks of the aborted write reached the backend", u_be.cmds[tag].received));
    if (err_status_cycle[tag] < cancel_cycle || err_status_cycle[tag] > cmds[key].done_cycle)
      tb_fail($sformatf(
              "aborted write completed at cycle %0d, its backend status was taken at cycle %0d",
              cmds[key].done_cycle,
              err_status_cycle[tag]
              ));
    if (cmds[key].done_cycle < cancel_cycle + 10000)
      tb_fail("the aborted write completed before its late status could have returned");
  end
  u_be.latency_min = 10;
  u_be.latency_max = 80;
  foreach (keys[i]) wait_cmd(keys[i]);
  wait_idle();
  pm_err_journal(0);
endtask

// ABORT AGAINST ITS SGL TARGET
// As abort_meet, with a Read or Write of one to four blocks through a
// random SGL as the target. Both outcomes must occur for each kind.
task automatic test_abort_sgl_meet();
  int unsigned aborted[2];
  int unsigned survived[2];
  longint unsigned lba;
  sgl_bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  u_mem.read_latency_min = 40;
  u_mem.read_latency_max = 40;
  lba = 0;
  for (int unsigned kind = 0; kind < 2; kind++) begin
    aborted[kind]  = 0;
    survived[kind] = 0;
    for (int unsigned delay = 0; delay < 300; delay += 3) begin
      int unsigned key;
      int unsigned abort_key;
      int unsigned blocks;
      blocks = host_rng.range(1, 4);
      media_fill(1, lba, blocks);
      sgl_io(1, kind ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, lba, blocks, key,
             .ring(0));
      lba += blocks;
      err_abort(1, cmds[key].cid, abort_key, .ring(0));
      @(posedge clk);
      if (delay < 150) begin
        meet_write(RegDoorbell + 8, sq_tail[1]);
        wait_cycles(150 - delay);
        meet_write(RegDoorbell, sq_tail[0]);
      end else begin
        meet_write(RegDoorbell, sq_tail[0]);
        wait_cycles(delay - 150);
        meet_write(RegDoorbell + 8, sq_tail[1]);
      end
      err_wait_done(key, 10000, "SGL target");
      err_wait_done(abort_key, 10000, "Abort");
      if (cmds[key].done && cmds[key].status == StAbortRequested) aborted[kind]++;
      else survived[kind]++;
      err_forget(key);
      err_forget(abort_key);
    end
    $display("tb: SGL target kind %0d was aborted %0d times and completed %0d times", kind,
             aborted[kind], survived[kind]);
    if (aborted[kind] == 0 || survived[kind] == 0)
      tb_fail($sformatf("SGL target kind %0d: the sweep did not cross the moment of the Abort", kind
              ));
  end
  wait_idle();
  pm_err_journal(0);
endtask
