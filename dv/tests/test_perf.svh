// Doorbell to first backend descriptor on an idle controller: from the later
// of the AW and W handshakes of the tail doorbell to the descriptor's
// handshake, less the host latency of the fetch from its AR handshake to its
// first R beat. Every cycle is counted on the testbench's own clock count,
// which the BAR master's also is. The target is 40 cycles.
longint unsigned desc_cycle;
longint unsigned fetch_ar_cycle;
longint unsigned fetch_r_cycle;
bit              fetch_r_wait;

always @(posedge clk) if (be_desc_valid && be_desc_ready) desc_cycle <= cycle;

// SQ fetches are ID class 1
always @(posedge clk) begin
  if (m_axi_arvalid && m_axi_arready && (m_axi_arid[IdW-1-:2] == 2'd1)) begin
    fetch_ar_cycle <= cycle;
    fetch_r_wait   <= 1'b1;
  end else if (fetch_r_wait && m_axi_rvalid && m_axi_rready && (m_axi_rid[IdW-1-:2] == 2'd1)) begin
    fetch_r_cycle <= cycle;
    fetch_r_wait  <= 1'b0;
  end
end

task automatic perf_settings(int unsigned latency);
  u_mem.read_latency_min = latency;
  u_mem.read_latency_max = latency;
  u_mem.write_latency_min = 20;
  u_mem.write_latency_max = 20;
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  u_be.ready_percent = 100;
  u_be.wr_ready_percent = 100;
  u_be.valid_percent = 100;
  u_be.latency_min = 10;
  u_be.latency_max = 10;
  u_msix.ready_percent = 100;
endtask

// One-block Reads and Writes of 512 and 4,096 bytes, each once at each latency.
task automatic test_perf_latency();
  int unsigned key;
  int unsigned worst;
  int unsigned settings[3] = '{10, 50, 300};
  int unsigned lba;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  set_namespace(2, 4096, 1, 0, 0, 0, 0);
  create_pair(1, 16);
  worst = 0;
  lba = 0;
  foreach (settings[s]) begin
    perf_settings(settings[s]);
    for (int unsigned i = 0; i < 4; i++) begin
      longint unsigned desc_before;
      longint unsigned doorbell;
      int unsigned     host;
      int unsigned     latency;
      int unsigned     nsid;
      bit              write;
      nsid  = 1 + i / 2;
      write = i[0];
      wait_idle();
      wait_cycles(100);
      desc_before = desc_cycle;
      if (!write) media_fill(nsid, lba, 1);
      io_command(1, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, nsid, lba, 1, key);
      lba++;
      while (desc_cycle == desc_before) @(posedge clk);
      doorbell = u_bar.w_accept_cycle;
      if (fetch_r_wait || (fetch_ar_cycle < doorbell) || (fetch_r_cycle < fetch_ar_cycle) ||
          (desc_cycle < fetch_r_cycle))
        tb_fail("no fetch between the doorbell and the descriptor");
      host = fetch_r_cycle - fetch_ar_cycle;
      latency = desc_cycle - doorbell - host;
      $display("measure: %s host latency setting %0d, %s of %0d bytes, fetch AR to first R %0d, doorbell to descriptor %0d",
               test_name, settings[s], write ? "Write" : "Read", ns_data_bytes(nsid), host,
               latency);
      if (latency > worst) worst = latency;
    end
  end
  wait_idle();
  $display("measure: %s doorbell_to_descriptor %0d cycles beyond host latency (target 40)",
           test_name, worst);
  if (worst > 40) tb_fail($sformatf("doorbell to descriptor %0d cycles, target 40", worst));
endtask

// 4 KiB sequential reads or writes, 32 commands in flight over 4 queues,
// 300 cycles of host latency. The target is 85% of 16 bytes a cycle.
task automatic test_perf_stream(bit write, bit pi);
  int unsigned     total;
  int unsigned     per_queue;
  int unsigned     submitted   [5];
  int unsigned     done_before;
  longint unsigned start;
  longint unsigned stop;
  int unsigned     queues;
  int unsigned     nsid;
  real             rate;
  int unsigned     cdw12;
  bring_up();
  // Type 1, 8 bytes of PI: reads strip it (PRACT 1), writes check and pass it
  if (pi) set_namespace(1, 1 << 20, 1, 8, 1, 1, 0);
  else set_namespace(1, 1 << 20, 1, 0, 0, 0, 0);
  nsid   = 1;
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 16);
  perf_settings(300);
  total = plusarg_int("commands", 200);
  per_queue = 32 / queues;
  cdw12 = pi ? (write ? (32'h7 << 26) : ((32'h1 << 29) | (32'h7 << 26))) : 0;
  if (!write) begin
    if (pi) media_fill_pi(nsid, 0, total, 0, 16'h1234);
    else media_fill(nsid, 0, total);
  end
  foreach (submitted[q]) submitted[q] = 0;
  done_before = completed;
  start = cycle;
  for (int unsigned i = 0; i < total; i++) begin
    int unsigned key;
    int unsigned q;
    q = 1 + i % queues;
    while (submitted[q] - cq_reaped[q] >= per_queue) @(posedge clk);
    io_command(q, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, nsid, i, 1, key, 0, 0,
               cdw12, 1, i, (32'hFFFF << 16) | 16'h1234, pi);
    submitted[q]++;
  end
  wait_idle();
  stop = cycle;
  rate = real'(total) * 4096.0 / real'(stop - start);
  $display("measure: %s %0d commands %0d cycles %.2f bytes per cycle, %.1f%% of 16 (target 85%%)",
           test_name, total, stop - start, rate, rate * 100.0 / 16.0);
  if (rate < 0.85 * 16.0) tb_fail($sformatf("%.2f bytes per cycle, target 13.6", rate));
endtask

// The same stream on a 64-bit guard namespace with 16 bytes of Type 1 PI,
// stripped on reads and checked and passed on writes.
task automatic test_perf_pi64(bit write);
  int unsigned     total;
  int unsigned     per_queue;
  int unsigned     submitted [5];
  longint unsigned start;
  longint unsigned stop;
  int unsigned     queues;
  real             rate;
  int unsigned     cdw12;
  bring_up();
  pi64_namespace(1, 1 << 20, 1, 16, 1, 1, 0, 2, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 16);
  perf_settings(300);
  total = plusarg_int("commands", 200);
  per_queue = 32 / queues;
  cdw12 = write ? (32'h7 << 26) : ((32'h1 << 29) | (32'h7 << 26));
  if (!write) pi64_media_pi(1, 0, total, 0, 16'h1234);
  foreach (submitted[q]) submitted[q] = 0;
  start = cycle;
  for (int unsigned i = 0; i < total; i++) begin
    int unsigned key;
    int unsigned q;
    q = 1 + i % queues;
    while (submitted[q] - cq_reaped[q] >= per_queue) @(posedge clk);
    pi64_prepare(write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, i, 1, cdw12, i,
                 16'h1234, 16'hFFFF, 1);
    if (write) pi64_host_pi(1, 1, i, 16'h1234);
    pi64_submit(q, key);
    submitted[q]++;
  end
  wait_idle();
  stop = cycle;
  rate = real'(total) * 4096.0 / real'(stop - start);
  $display("measure: %s %0d commands %0d cycles %.2f bytes per cycle, %.1f%% of 16 (target 85%%)",
           test_name, total, stop - start, rate, rate * 100.0 / 16.0);
  if (rate < 0.85 * 16.0) tb_fail($sformatf("%.2f bytes per cycle, target 13.6", rate));
endtask

// The write stream as Zone Appends: 4 KiB blocks with 8 bytes of Type 1 PI,
// checked and remapped (PRCHK 111b, PIREMAP), each queue filling a zone of
// its own, and every allocation answered after 0 to 200 cycles.
task automatic test_perf_append();
  int unsigned     total;
  int unsigned     per_queue;
  int unsigned     submitted [5];
  int unsigned     keys      [$];
  int unsigned     failed;
  longint unsigned start;
  longint unsigned stop;
  int unsigned     queues;
  real             rate;
  int unsigned     cdw12;
  bring_up();
  zone_namespace(1, 1 << 20, 12, 1, 8, 1, 1, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 16);
  perf_settings(300);
  zone_alloc_delay(0, 200);
  total = plusarg_int("commands", 200);
  per_queue = 32 / queues;
  cdw12 = (32'h7 << 26) | (32'h1 << pln_pkg::PiremapBit);
  foreach (submitted[q]) submitted[q] = 0;
  start = cycle;
  for (int unsigned i = 0; i < total; i++) begin
    int unsigned     key;
    int unsigned     q;
    longint unsigned zslba;
    q = 1 + i % queues;
    zslba = longint'(q - 1) << 12;
    while (submitted[q] - cq_reaped[q] >= per_queue) @(posedge clk);
    zone_append(q, 1, zslba, 1, key, cdw12, zslba[31:0], (32'hFFFF << 16) | 16'h1234, 0, 1, 0, 0);
    keys.push_back(key);
    submitted[q]++;
  end
  wait_idle();
  stop = cycle;
  failed = 0;
  foreach (keys[i]) if (cmds[keys[i]].status != StSuccess) failed++;
  if (failed != 0) tb_fail($sformatf("%0d of %0d appends failed", failed, total));
  rate = real'(total) * 4096.0 / real'(stop - start);
  $display("measure: %s %0d commands %0d cycles %.2f bytes per cycle, %.1f%% of 16 (target 85%%)",
           test_name, total, stop - start, rate, rate * 100.0 / 16.0);
  if (rate < 0.85 * 16.0) tb_fail($sformatf("%.2f bytes per cycle, target 13.6", rate));
endtask
