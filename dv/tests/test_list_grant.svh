// PRP LIST ERRORS UNDER BUSY STAGING
// Many long Reads and Writes share staging, so a Read gets its blocks granted
// one at a time, and some of their PRP list reads fail at a later list group.

// CANCEL WATCH
// Counted for the log only. The interface specification does not state that
// the controller grants no block after it sends a cancel.
bit          grant_cancelled    [512];
int unsigned grant_cancels;
int unsigned grant_late_credits;

always @(posedge clk) begin
  if (rst_n && be_desc_valid && be_desc_ready) begin
    grant_cancelled[be_desc_tag] = be_desc_op == 4'd6;
    if (be_desc_op == 4'd6) grant_cancels++;
  end
  if (rst_n && be_credit_valid && grant_cancelled[be_credit_tag]) begin
    grant_late_credits++;
    if (verbose) $display("%0d list_err_grant: credit for tag %0h after its cancel", cycle,
                          be_credit_tag);
  end
end

// One PRP Read or Write. With fail set and a PRP list, an error window covers
// one used list entry, mostly from the second list group on, and answers
// SLVERR or DECERR. The model sees the window only at the submission, because
// it holds few windows and has already judged the command.
task automatic grant_io(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                        longint unsigned slba, int unsigned blocks, bit fail,
                        output int unsigned key, output longint unsigned window);
  sqe_t            sqe;
  longint unsigned prp1;
  longint unsigned prp2;
  int unsigned     entries;
  int unsigned     entry;
  build_prp(blocks * ns_host_bytes(nsid), host_rng.range(0, 1023) * 4, 0, prp1, prp2);
  sqe_init(sqe, opcode, nsid);
  sqe_lba(sqe, slba, blocks);
  sqe_prp(sqe, prp1, prp2);
  media_check_ns.push_back(nsid);
  media_check_lba.push_back(slba);
  media_check_count.push_back(blocks);

  window = 0;
  if (fail && last_list_pages.size() != 0) begin
    entries = last_data_pages.size() - 1;
    if (entries > 8 && host_rng.chance(75)) entry = host_rng.range(8, entries - 1);
    else entry = host_rng.range(0, entries - 1);
    window = (prp2 & ~64'h7) + 8 * entry;
    u_mem.set_err_window(window, 8, 1, host_rng.chance(50));
    pm_host_err_window(window, 8, 1);
  end
  submit(sqid, sqe, key, 1);
  if (window != 0) pm_host_err_window(window, 8, 0);
endtask

task automatic test_list_err_grant();
  int unsigned     keys     [$];
  longint unsigned windows  [int unsigned];
  int unsigned     done_keys[$];
  int unsigned     beats    [int unsigned];
  int unsigned     beats_left;
  longint unsigned lba      [2];
  int unsigned     count;
  int unsigned     inflight;
  int unsigned     failing;
  int unsigned     read_fail;
  int unsigned     write_fail;
  longint unsigned stalled;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 18, 1, 0, 0, 0, 0);
  for (int unsigned q = 1; q <= 4; q++) create_pair(q, 32);
  u_mem.ready_percent = 70;
  u_mem.valid_percent = 80;
  u_be.latency_min = 20;
  u_be.latency_max = 400;
  u_be.wr_ready_percent = 60;
  lba[0] = 0;
  lba[1] = 0;
  count = plusarg_int("commands", 220);
  read_fail = plusarg_int("read_fail", 20);
  write_fail = plusarg_int("write_fail", 20);
  inflight = plusarg_int("inflight", (NumIoCtx >= 256) ? 48 : 20);
  failing = 0;

  for (int unsigned i = 0; i < count; i++) begin
    int unsigned     key;
    int unsigned     nsid;
    int unsigned     blocks;
    bit              read;
    bit              fail;
    longint unsigned window;
    nsid   = host_rng.chance(50) ? 1 : 2;
    blocks = host_rng.range(1, (nsid == 1) ? 64 : 32);
    read   = host_rng.chance(60);
    fail   = host_rng.chance(read ? read_fail : write_fail);
    if (read) media_fill(nsid, lba[nsid-1], blocks);

    // a command that never completes must not stall the loop until the watchdog
    stalled = cycle;
    while (outstanding >= inflight && cycle - stalled < 50000) @(posedge clk);
    if (outstanding >= inflight) begin
      tb_fail($sformatf("no command completed in 50000 cycles with %0d in flight", outstanding));
      break;
    end

    grant_io(1 + i % 4, read ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, nsid, lba[nsid-1],
             blocks, fail, key, window);
    keys.push_back(key);
    beats[key] = blocks * ns_host_bytes(nsid) / 16;
    lba[nsid-1] += blocks;
    if (window != 0) begin
      windows[key] = window;
      failing++;
    end

    // the bus window of a completed command goes
    done_keys.delete();
    foreach (windows[k]) if (cmds.exists(k) && cmds[k].done) done_keys.push_back(k);
    foreach (done_keys[d]) begin
      u_mem.set_err_window(windows[done_keys[d]], 8, 0);
      windows.delete(done_keys[d]);
    end
  end

  // The slow models hold the pipe well below a beat a cycle, so the drain
  // limit grows with the data still to move.
  beats_left = 0;
  foreach (beats[k]) if (cmds.exists(k) && !cmds[k].done) beats_left += beats[k];
  walk_wait_all(keys, 20000 + 4 * beats_left);
  if (tb_errors != 0) u_be.dump();
  $display(
      "measure: list_err_grant %0d commands, %0d with a failing list entry, %0d cancels, %0d credits after a cancel",
      keys.size(), failing, grant_cancels, grant_late_credits);
  if (tb_errors == 0) wait_idle();
endtask
