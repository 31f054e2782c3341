localparam int unsigned SglsSupported = 32'h000F_0001;

// COMMAND BUILDERS
// Identify into a 4 KiB buffer at a random dword offset, so most buffers
// take two pages.
task automatic mbox_identify(int unsigned cns, int unsigned nsid, output int unsigned key,
                             input int unsigned offset = 'hFFFF_FFFF, input bit err_line = 0);
  sqe_t sqe;
  longint unsigned prp1;
  longint unsigned prp2;
  if (offset == 'hFFFF_FFFF) offset = host_rng.range(0, 1023) * 4;
  build_prp(4096, offset, 0, prp1, prp2);
  if (err_line) mbox_err_line(offset, 4096);
  sqe_init(sqe, pln_pkg::OPC_ADM_IDENTIFY, nsid);
  sqe_prp(sqe, prp1, prp2);
  sqe[10] = cns;
  submit(0, sqe, key);
endtask

// One 16-byte line inside the buffer of the last build_prp answers with an
// error. It is placed before the model sees the command.
function automatic void mbox_err_line(int unsigned offset, int unsigned len);
  longint unsigned addr;
  addr = stream_addr(offset, host_rng.range(0, len - 1));
  err_window({addr[63:4], 4'h0}, 16, 1);
endfunction

task automatic mbox_get_log(int unsigned lid, int unsigned bytes, longint unsigned offset,
                            output int unsigned key, output longint unsigned prp1);
  sqe_t sqe;
  longint unsigned prp2;
  int unsigned numd;
  numd = bytes / 4 - 1;
  build_prp(bytes, host_rng.range(0, 1023) * 4, 0, prp1, prp2);
  sqe_init(sqe, pln_pkg::OPC_ADM_GET_LOG, 'hFFFF_FFFF);
  sqe_prp(sqe, prp1, prp2);
  sqe[10] = (numd[15:0] << 16) | lid;
  sqe[11] = numd[31:16];
  sqe[12] = offset[31:0];
  sqe[13] = offset[63:32];
  submit(0, sqe, key);
endtask

// HOST TO CONTROLLER DATA
// Firmware Image Download on the admin queue (NUMD in CDW10, OFST in CDW11)
// or the vendor-specific opcode 81h on an I/O queue (NUMD in CDW10), with
// random data at a random dword offset of its first page. The data is
// returned for the check of what reached firmware.

int unsigned mbox_image_offset[int unsigned];  // OFST of each image download, by key

task automatic mbox_h2c(int unsigned sqid, int unsigned bytes, output int unsigned key,
                        output bit [7:0] data[], input bit sgl = 0, input bit err_line = 0,
                        input int unsigned image_offset = 0);
  sqe_t sqe;
  longint unsigned prp1;
  longint unsigned prp2;
  int unsigned offset;
  offset = host_rng.range(0, 1023) * 4;
  build_prp(bytes, offset, 0, prp1, prp2);
  data = new[bytes];
  for (int unsigned i = 0; i < bytes; i += 4) begin
    int unsigned word;
    word = host_rng.next32();
    for (int b = 0; b < 4; b++) data[i+b] = word[8*b+:8];
    host_write32(stream_addr(offset, i), word);
  end
  if (err_line) mbox_err_line(offset, bytes);
  if (sqid == 0) begin
    sqe_init(sqe, FwOpcImageDownload, 0);
    sqe[11] = image_offset;
  end else begin
    sqe_init(sqe, FwOpcVendorSum, 1);
  end
  sqe[10] = bytes / 4 - 1;
  if (sgl) begin
    // one data block, or a last segment with a block for each contiguous
    // piece and an extra split at a random dword
    longint unsigned segment;
    longint unsigned starts[$];
    int unsigned lengths[$];
    int unsigned split;
    bit contiguous;
    contiguous = stream_addr(offset, bytes - 4) == stream_addr(offset, 0) + bytes - 4;
    if (contiguous && host_rng.chance(30)) begin
      sqe[6] = stream_addr(offset, 0) & 'hFFFF_FFFF;
      sqe[7] = stream_addr(offset, 0) >> 32;
      sqe[8] = bytes;
      sqe[9] = 0;
    end else begin
      split = (bytes > 8) ? host_rng.range(1, bytes / 4 - 1) * 4 : bytes;
      for (int unsigned i = 0; i < bytes; i += 4) begin
        if (i == 0 || i == split || stream_addr(offset, i) != stream_addr(offset, i - 4) + 4) begin
          starts.push_back(stream_addr(offset, i));
          lengths.push_back(0);
        end
        lengths[$] += 4;
      end
      segment = alloc_pages(1) + host_rng.range(0, 200) * 16;
      foreach (starts[d]) begin
        host_write32(segment + 16 * d, starts[d][31:0]);
        host_write32(segment + 16 * d + 4, starts[d][63:32]);
        host_write32(segment + 16 * d + 8, lengths[d]);
        host_write32(segment + 16 * d + 12, 0);
      end
      sqe[6] = segment[31:0];
      sqe[7] = segment[63:32];
      sqe[8] = 16 * starts.size();
      sqe[9] = 32'h3000_0000;
    end
    sqe[0] |= 1 << 14;
  end else begin
    sqe_prp(sqe, prp1, prp2);
  end
  submit(sqid, sqe, key);
  if (sqid == 0) mbox_image_offset[key] = image_offset;
endtask

function automatic int unsigned mbox_dword_sum(bit [7:0] data[]);
  int unsigned sum;
  sum = 0;
  for (int unsigned i = 0; i + 3 < data.size(); i += 4)
    sum += {data[i+3], data[i+2], data[i+1], data[i]};
  return sum;
endfunction

function automatic void mbox_check_received(bit [7:0] data[], string what);
  if (fw_received.size() != data.size()) begin
    tb_fail($sformatf("%s: firmware received %0d bytes, the host wrote %0d", what,
                      fw_received.size(), data.size()));
    return;
  end
  foreach (data[i]) begin
    if (fw_received[i] != data[i]) begin
      tb_fail($sformatf("%s: byte %0d reached firmware as %02h, the host wrote %02h", what, i,
                        fw_received[i], data[i]));
      return;
    end
  end
endfunction

function automatic void mbox_expect_status(int unsigned key, int unsigned status, string what);
  if (!cmds[key].done) tb_fail($sformatf("%s did not complete", what));
  else if (cmds[key].status != status)
    tb_fail($sformatf("%s: status %s, expected %s", what, status_text(cmds[key].status),
                      status_text(status)));
endfunction

// Success, and for the vendor-specific command the sum of the dwords in DW0,
// stated here as well as by the model. An image download must have landed
// in the firmware's image at its offset.
function automatic void mbox_expect_h2c(int unsigned key, bit [7:0] data[], string what);
  int unsigned offset;
  mbox_expect_status(key, StSuccess, what);
  if (!cmds[key].done) return;
  if (cmds[key].sqid != 0 && cmds[key].dw0 != mbox_dword_sum(data))
    tb_fail($sformatf("%s: DW0 %h, the dwords sum to %h", what, cmds[key].dw0,
                      mbox_dword_sum(data)));
  if (cmds[key].sqid != 0) return;
  offset = 4 * mbox_image_offset[key];
  foreach (data[i]) begin
    if (!fw_image.exists(offset + i) || fw_image[offset+i] != data[i]) begin
      tb_fail($sformatf("%s: image byte %0d is not what the host wrote", what, offset + i));
      return;
    end
  end
endfunction

task automatic mbox_setup(int unsigned chunk = 4096, int unsigned sgls = 0);
  bring_up();
  fw_configure(chunk, sgls);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 16, 1, 8, 1, 1, 0);
  set_namespace(3, 1 << 12, 0, 16, 0, 0, 0, 0);
  set_namespace(NumNs, 1 << 14, 1, 64, 0, 3, 1);
endtask

// IDENTIFY
// Every CNS the firmware serves, the namespace identifier checks, and the
// fields that the specification fixes, read back from host memory.
task automatic test_mbox_identify();
  int unsigned key;
  mbox_setup();
  mbox_identify(1, 0, key);
  wait_cmd(key);
  mbox_expect_status(key, StSuccess, "Identify Controller");
  for (int unsigned nsid = 0; nsid <= NumNs + 1; nsid++) begin
    mbox_identify(0, nsid, key);
    wait_cmd(key);
  end
  mbox_identify(0, 'hFFFF_FFFF, key);
  mbox_identify(2, 0, key);
  mbox_identify(2, 1, key);
  mbox_identify(2, NumNs, key);
  mbox_identify(2, 'hFFFF_FFFE, key);
  mbox_identify(3, 0, key);
  mbox_identify(1, 0, key, 0);
  wait_idle();
  mbox_identify_fields();
endtask

// The limits of the specification in the controller data as the host sees it.
task automatic mbox_identify_fields();
  int unsigned key;
  longint unsigned page;
  mbox_identify(1, 0, key, 0);
  page = last_data_pages[0];
  wait_cmd(key);
  if (u_mem.read8(page + 77) != 5) tb_fail($sformatf("MDTS %0d", u_mem.read8(page + 77)));
  if (u_mem.read8(page + 258) != 3) tb_fail($sformatf("ACL %0d", u_mem.read8(page + 258)));
  if (u_mem.read8(page + 259) != 3) tb_fail($sformatf("AERL %0d", u_mem.read8(page + 259)));
  if (u_mem.read32(page + 516) != NumNs) tb_fail($sformatf("NN %0d", u_mem.read32(page + 516)));
  if (u_mem.read32(page + 536) != fw_sgls)
    tb_fail($sformatf("SGLS %h, expected %h", u_mem.read32(page + 536), fw_sgls));
endtask

// GET LOG PAGE
// A few commands fail on purpose, then the host reads the Error Information
// log. The bytes must be what firmware read from ERROR_LOG, and the failed
// commands must be in it with their queue, identifier and status.
task automatic test_mbox_get_log();
  int unsigned key;
  int unsigned keys[$];
  longint unsigned prp1;
  longint unsigned pages[$];
  mbox_setup();
  create_pair(1, 16);
  io_command(1, pln_pkg::OPC_NVM_READ, 3, 0, 1, key);
  keys.push_back(key);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, (1 << 20) - 1, 2, key);
  keys.push_back(key);
  io_command(1, pln_pkg::OPC_NVM_WRITE, NumNs + 1, 0, 1, key);
  keys.push_back(key);
  wait_idle();

  mbox_get_log(1, 1024, 0, key, prp1);
  pages = last_data_pages;
  wait_cmd(key);
  mbox_expect_status(key, StSuccess, "Get Log Page, Error Information");
  mbox_check_log(pages, prp1, 1024, 0);
  pm_err_log_unmatch();
  foreach (keys[k]) begin
    bit found;
    found = 0;
    for (int unsigned entry = 0; entry < 16; entry++) begin
      int unsigned sqid;
      int unsigned cid;
      int unsigned status;
      sqid = {fw_log_image[64*entry+9], fw_log_image[64*entry+8]};
      cid = {fw_log_image[64*entry+11], fw_log_image[64*entry+10]};
      status = {fw_log_image[64*entry+13], fw_log_image[64*entry+12]} >> 1;
      if (sqid == cmds[keys[k]].sqid && cid == cmds[keys[k]].cid) begin
        int dwords[16];
        found = 1;
        if (status != cmds[keys[k]].status)
          tb_fail($sformatf("error log entry %0d: status %s, the command completed with %s", entry,
                            status_text(status), status_text(cmds[keys[k]].status)));
        for (int unsigned d = 0; d < 16; d++)
          dwords[d] = {
            fw_log_image[64*entry+4*d+3],
            fw_log_image[64*entry+4*d+2],
            fw_log_image[64*entry+4*d+1],
            fw_log_image[64*entry+4*d]
          };
        if (pm_err_log_match(dwords) < 0)
          tb_fail($sformatf("error log entry %0d: %s", entry, pm_err_log_text()));
      end
    end
    if (!found)
      tb_fail($sformatf("no error log entry for SQ %0d CID %0h", cmds[keys[k]].sqid,
                        cmds[keys[k]].cid));
  end

  // part of the log, past its end, and a log page firmware does not serve
  mbox_get_log(1, 128, 64, key, prp1);
  pages = last_data_pages;
  wait_cmd(key);
  mbox_check_log(pages, prp1, 128, 64);
  mbox_get_log(1, 2048, 0, key, prp1);
  pages = last_data_pages;
  wait_cmd(key);
  mbox_check_log(pages, prp1, 2048, 0);
  mbox_get_log(2, 512, 0, key, prp1);
  wait_idle();
endtask

// Log bytes in host memory against the image firmware read for that command.
task automatic mbox_check_log(longint unsigned pages[$], longint unsigned prp1, int unsigned bytes,
                              int unsigned offset);
  int unsigned first;
  int unsigned mismatches;
  first = prp1 - pages[0];
  mismatches = 0;
  for (int unsigned i = 0; i < bytes && offset + i < 1024; i++) begin
    longint unsigned addr;
    addr = pages[(first+i)/4096] + (first + i) % 4096;
    if (u_mem.read8(addr) != fw_log_image[offset+i]) begin
      if (mismatches < 4)
        tb_fail($sformatf("log byte %0d in host memory is %02h, firmware read %02h", offset + i,
                          u_mem.read8(addr), fw_log_image[offset+i]));
      mismatches++;
    end
  end
endtask

// HOST TO CONTROLLER DATA
// Buffers from one dword to a full page at random offsets, alternately an
// image download on the admin queue and the vendor-specific command on two
// I/O queues, an image piece of three pages, requests that firmware
// refuses, and opcodes that firmware does not know.
task automatic test_mbox_h2c();
  int unsigned key;
  bit [7:0] data[];
  int unsigned sizes[7];
  mbox_setup();
  create_pair(1, 16);
  create_pair(2, 16);
  sizes = '{4, 16, 32, 272, 1600, 4092, 4096};
  foreach (sizes[i]) begin
    string what;
    mbox_h2c(i % 3, sizes[i], key, data, .image_offset(host_rng.range(0, 255)));
    what = $sformatf("%s of %0d bytes", (i % 3 == 0) ? "Firmware Image Download" :
                     "vendor-specific write", sizes[i]);
    wait_cmd(key);
    mbox_expect_h2c(key, data, what);
    mbox_check_received(data, what);
  end
  mbox_h2c(0, 12284, key, data, .image_offset(100));
  wait_cmd(key);
  mbox_expect_h2c(key, data, "Firmware Image Download of 12,284 bytes through a PRP list");
  mbox_check_received(data, "Firmware Image Download of 12,284 bytes through a PRP list");

  // requests that firmware refuses
  mbox_h2c(1, 64, key, data, .sgl(1));
  wait_cmd(key);
  mbox_expect_status(key, StFwInvalidField, "vendor-specific write through an SGL with SGLS 0");
  mbox_h2c(2, 4100, key, data);
  wait_cmd(key);
  mbox_expect_status(key, StFwInvalidField, "vendor-specific write of more than 4 KiB");
  mbox_h2c(0, 64, key, data, .image_offset(FwImageBytes / 4 - 8));
  wait_cmd(key);
  mbox_expect_status(key, StFwInvalidField, "Firmware Image Download past the image");
  io_command(1, 'h82, 1, 0, 1, key);
  io_command(2, 'h0E, 1, 0, 1, key);
  wait_idle();
endtask

// The vendor-specific command through an SGL, both as one data block and as
// a last segment of two.
task automatic test_mbox_h2c_sgl();
  int unsigned key;
  bit [7:0] data[];
  int unsigned sizes[4];
  mbox_setup(4096, SglsSupported);
  pm_feature("sgl", 1);
  create_pair(1, 16);
  sizes = '{16, 48, 1024, 4096};
  foreach (sizes[i]) begin
    mbox_h2c(1, sizes[i], key, data, .sgl(1));
    wait_cmd(key);
    mbox_expect_h2c(key, data, $sformatf("SGL vendor-specific write of %0d bytes", sizes[i]));
    mbox_check_received(data, $sformatf("SGL vendor-specific write of %0d bytes", sizes[i]));
  end
  mbox_identify_fields();
  wait_idle();
endtask

// TRANSFERS IN SEVERAL REQUESTS
// Requests of 1,000 and 508 bytes, which end inside pages and inside beats.
task automatic test_mbox_xfer_split();
  int unsigned key;
  int unsigned requests;
  bit [7:0] data[];
  mbox_setup(1000);
  create_pair(1, 16);
  requests = fw_xfers;
  mbox_identify(1, 0, key);
  wait_cmd(key);
  if (fw_xfers - requests != 5) tb_fail($sformatf("Identify took %0d requests", fw_xfers - requests));
  mbox_identify(0, 2, key);
  wait_cmd(key);
  requests = fw_xfers;
  mbox_h2c(1, 4096, key, data);
  wait_cmd(key);
  mbox_expect_h2c(key, data, "vendor-specific write in requests of 1,000 bytes");
  mbox_check_received(data, "vendor-specific write in requests of 1,000 bytes");
  if (fw_xfers - requests != 5)
    tb_fail($sformatf("4,096 bytes took %0d requests of 1,000", fw_xfers - requests));
  fw_configure(508);
  requests = fw_xfers;
  mbox_h2c(0, 3200, key, data, .image_offset(1024));
  wait_cmd(key);
  mbox_expect_h2c(key, data, "Firmware Image Download in requests of 508 bytes");
  mbox_check_received(data, "Firmware Image Download in requests of 508 bytes");
  if (fw_xfers - requests != 7)
    tb_fail($sformatf("3,200 bytes took %0d requests of 508", fw_xfers - requests));
  mbox_identify(2, 0, key, 4092);
  mbox_identify(1, 0, key, 8);
  wait_idle();
endtask

// SLVERR DURING A FIRMWARE TRANSFER
// A 16-byte line of the buffer answers with an error. Requests before it
// land, the failing one may land in part, and nothing after it is moved.
task automatic test_mbox_xfer_slverr();
  int unsigned key;
  bit [7:0] data[];
  mbox_setup(1024);
  create_pair(1, 16);
  for (int unsigned round = 0; round < 6; round++) begin
    int unsigned errors;
    errors = fw_xfer_errors;
    if (round % 2 == 0) mbox_identify(1, 0, key, .err_line(1));
    else mbox_h2c((round % 4 == 1) ? 1 : 0, 2048, key, data, .err_line(1));
    wait_cmd(key);
    mbox_expect_status(key, StFwDataXfer, $sformatf("round %0d with an error line", round));
    if (fw_xfer_errors == errors) tb_fail($sformatf("round %0d: no transfer reported ERROR", round));
  end
  wait_idle();
endtask

// OUT OF ORDER
// Firmware takes eight commands at a time and serves them in random order,
// some after a long delay.
task automatic test_mbox_out_of_order();
  int unsigned key;
  int unsigned submitted[$];
  int unsigned inversions;
  bit [7:0] data[];
  mbox_setup(2048);
  fw_batch = 8;
  fw_delay_max = 300;
  create_pair(1, 32);
  create_pair(2, 32);
  for (int unsigned i = 0; i < 40; i++) begin
    case (i % 5)
      0: mbox_identify(i % 3, 1 + i % NumNs, key);
      1: mbox_h2c(0, host_rng.range(1, 1024) * 4, key, data,
                  .image_offset(host_rng.range(0, 4095)));
      2: mbox_h2c(1 + i % 2, host_rng.range(1, 1024) * 4, key, data);
      3: io_command(1 + i % 2, pln_pkg::OPC_NVM_READ, 1, 1000 + i * 8, 8, key);
      default: io_command(1 + i % 2, 'h83, 1, 0, 1, key);
    endcase
    if (cmds[key].opcode != pln_pkg::OPC_NVM_READ || cmds[key].sqid == 0) submitted.push_back(key);
  end
  wait_idle();
  inversions = 0;
  foreach (fw_order[i]) begin
    for (int unsigned j = i + 1; j < fw_order.size(); j++) begin
      int unsigned first;
      int unsigned second;
      first = 0;
      second = 0;
      foreach (submitted[k]) begin
        if (submitted[k] == fw_order[i]) first = k;
        if (submitted[k] == fw_order[j]) second = k;
      end
      if (second < first) inversions++;
    end
  end
  $display("tb: %0d firmware completions, %0d pairs out of submission order", fw_order.size(),
           inversions);
  if (inversions == 0) tb_fail("firmware completed every command in submission order");
endtask

// FIRMWARE NOT SERVING
// Forwarded commands wait on contexts of their own, and reads on the same
// SQ and on another one must run at the rate they reach with no forwarded
// command waiting.
task automatic mbox_read_burst(int unsigned count, longint unsigned lba,
                               output longint unsigned cycles);
  int unsigned keys[$];
  longint unsigned start;
  start = cycle;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    io_command(1 + i % 2, pln_pkg::OPC_NVM_READ, 1, lba + 8 * i, 8, key);
    keys.push_back(key);
  end
  foreach (keys[i]) wait_cmd(keys[i]);
  cycles = cycle - start;
endtask

task automatic test_mbox_fwd_stall();
  int unsigned key;
  int unsigned held;
  int unsigned count;
  int unsigned keys[$];
  longint unsigned baseline;
  longint unsigned stalled;
  bit [7:0] data[];
  mbox_setup();
  create_pair(1, 256);
  create_pair(2, 256);
  mbox_read_burst(64, 0, baseline);

  fw_serve = 0;
  held = NumIoCtx / 4;
  for (int unsigned i = 0; i < held; i++) begin
    mbox_h2c(1, 64, key, data);
    keys.push_back(key);
  end
  for (int unsigned i = 0; i < 4; i++) begin
    mbox_identify(1, 0, key);
    keys.push_back(key);
  end
  wait_cycles(2000);
  fw_lock();
  fw_read(MbFwdCount, count);
  fw_unlock();
  if (count != held + 4) tb_fail($sformatf("FWD_COUNT %0d, expected %0d", count, held + 4));
  mbox_read_burst(64, 4096, stalled);
  $display("tb: 64 reads took %0d cycles alone and %0d with %0d forwarded commands waiting",
           baseline, stalled, held + 4);
  if (stalled > baseline + baseline / 4 + 500)
    tb_fail("hardware reads slowed down while forwarded commands waited");
  foreach (keys[i])
    if (cmds[keys[i]].done) tb_fail("a forwarded command completed while firmware was not serving");

  fw_serve = 1;
  wait_idle();
endtask

// INTERRUPT
// The test drives the mailbox itself. Status bits are set by their events
// whatever the enable, fw_irq follows the enabled bits, and a write of one
// clears a bit.
task automatic mbox_expect_irq(bit level, string what);
  wait_cycles(3);
  if (fw_irq !== level) tb_fail($sformatf("fw_irq %b %s", fw_irq, what));
endtask

task automatic mbox_wait_status(int unsigned bit_mask, string what);
  int unsigned status;
  int unsigned polls;
  polls = 0;
  do begin
    fw_read(MbIrqStatus, status);
    polls++;
  end while ((status & bit_mask) == 0 && polls < 1000);
  if ((status & bit_mask) == 0) tb_fail($sformatf("IRQ_STATUS %h never showed %s", status, what));
endtask

int unsigned mbox_irq_rises = 0;
logic        mbox_irq_q = 0;
always @(posedge clk) begin
  if (fw_irq === 1'b1 && mbox_irq_q !== 1'b1) mbox_irq_rises++;
  mbox_irq_q <= fw_irq;
end

task automatic test_mbox_irq();
  int unsigned key;
  int unsigned value;
  int unsigned status;
  int unsigned epoch;
  sqe_t sqe;
  fw_cmd_t command;
  bit [7:0] page[];
  mbox_setup();
  fw_lock();
  fw_write(MbIrqEnable, 0);
  fw_write(MbIrqStatus, 'hF);
  mbox_expect_irq(0, "with every status cleared");
  fw_read(MbEpoch, epoch);
  if (epoch != 1) tb_fail($sformatf("EPOCH %0d after the first enable", epoch));

  // forwarded command, masked then enabled, then cleared
  mbox_identify(1, 0, key);
  mbox_wait_status(IrqFwd, "FWD");
  mbox_expect_irq(0, "with FWD set and masked");
  fw_write(MbIrqEnable, IrqFwd);
  mbox_expect_irq(1, "with FWD set and enabled");
  fw_write(MbIrqStatus, 0);
  mbox_expect_irq(1, "after a write of 0 to IRQ_STATUS");
  fw_write(MbIrqStatus, IrqReset | IrqXfer | IrqDrop);
  mbox_expect_irq(1, "after clearing the other bits");
  fw_write(MbIrqStatus, IrqFwd);
  mbox_expect_irq(0, "after FWD was cleared");
  fw_read(MbIrqStatus, value);
  if (value != 0) tb_fail($sformatf("IRQ_STATUS %h after every bit was cleared", value));

  // the entry as the host wrote it
  fw_read(MbFwdCount, value);
  if (value != 1) tb_fail($sformatf("FWD_COUNT %0d with one command waiting", value));
  fw_read(MbFwdHead, value);
  if (!value[31] || value[23:16] != epoch || value[15:9] != 0)
    tb_fail($sformatf("FWD_HEAD %h", value));
  command.epoch = value[23:16];
  command.sqid = value[15:9];
  command.tag = value[8:0];
  for (int k = 0; k < 16; k++) begin
    longint unsigned entry;
    int unsigned expected;
    entry = sq_base[0] + cmds[key].slot * 64;
    expected = u_mem.read32(entry + 4 * k);
    fw_read(MbFwdSqe + 4 * k, command.sqe[k]);
    if (command.sqe[k] != expected)
      tb_fail($sformatf("FWD_SQE dword %0d %h, the host wrote %h", k, command.sqe[k], expected));
  end
  fw_write(MbFwdPop, 1);
  fw_read(MbFwdHead, value);
  if (value != 0) tb_fail($sformatf("FWD_HEAD %h with the queue empty", value));
  fw_read(MbFwdCount, value);
  if (value != 0) tb_fail($sformatf("FWD_COUNT %0d with the queue empty", value));
  fw_read(MbFwdSqe, value);
  if (value != 0) tb_fail($sformatf("FWD_SQE %h with the queue empty", value));
  fw_write(MbFwdPop, 1);

  // refused transfers and dropped completions
  fw_write(MbXferTag, ((epoch + 1) << 16) | command.tag);
  fw_write(MbXferLen, 64);
  fw_write(MbXferBuflen, 4096);
  fw_write(MbXferOffset, 0);
  fw_write(MbXferCtrl, 1);
  fw_read(MbXferStatus, value);
  if (value != 4) tb_fail($sformatf("XFER_STATUS %h after a start with a stale epoch", value));
  mbox_wait_status(IrqDrop, "DROP after a refused transfer");
  fw_write(MbIrqStatus, IrqDrop);
  fw_write(MbXferTag, (epoch << 16) | command.tag);
  fw_write(MbXferLen, 0);
  fw_write(MbXferCtrl, 1);
  fw_read(MbXferStatus, value);
  if (value != 4) tb_fail($sformatf("XFER_STATUS %h after a start of length 0", value));
  fw_write(MbXferLen, 64);
  fw_write(MbXferOffset, 4096 - 32);
  fw_write(MbXferCtrl, 1);
  fw_read(MbXferStatus, value);
  if (value != 4) tb_fail($sformatf("XFER_STATUS %h after a start past the buffer", value));
  fw_write(MbIrqStatus, IrqDrop);
  fw_write(MbCplTag, ((epoch + 1) << 16) | command.tag);
  fw_write(MbCplStatus, 0);
  mbox_wait_status(IrqDrop, "DROP after a completion with a stale epoch");
  fw_write(MbIrqStatus, IrqDrop);
  fw_write(MbCplTag, (epoch << 16) | ((command.tag + 1) % (NumIoCtx + NumAdmCtx)));
  fw_write(MbCplStatus, 0);
  mbox_wait_status(IrqDrop, "DROP after a completion of a tag that is not waiting");
  fw_write(MbIrqStatus, IrqDrop);
  wait_cycles(200);
  if (cmds[key].done) tb_fail("the Identify completed from a dropped completion");

  // A start while BUSY is refused and leaves the running transfer alone. Its
  // end raises XFER, enabled this time.
  fw_write(MbIrqEnable, IrqXfer);
  fw_identify_controller(page);
  for (int unsigned i = 0; i < 4096; i += 4)
    fw_write(MbData + i, {page[i+3], page[i+2], page[i+1], page[i]});
  value = mbox_irq_rises;
  fw_write(MbXferTag, (epoch << 16) | command.tag);
  fw_write(MbXferOffset, 0);
  fw_write(MbXferLen, 4096);
  fw_write(MbXferBuflen, 4096);
  fw_write(MbXferCtrl, 1);
  fw_write(MbXferCtrl, 1);
  fw_read(MbXferStatus, status);
  if (status != 5) tb_fail($sformatf("XFER_STATUS %h after a second start while BUSY", status));
  begin
    int unsigned polls;
    polls = 0;
    do begin
      fw_read(MbXferStatus, status);
      polls++;
    end while (status[0] && polls < 5000);
  end
  if (status != 4) tb_fail($sformatf("XFER_STATUS %h at the end of the first transfer", status));
  wait_cycles(3);
  if (mbox_irq_rises == value) tb_fail("fw_irq did not rise for the end of a transfer");
  fw_read(MbIrqStatus, status);
  if (status[3:2] != 2'b11) tb_fail($sformatf("IRQ_STATUS %h, expected XFER and DROP", status));
  fw_write(MbIrqStatus, 'hF);
  fw_write(MbIrqEnable, 0);
  fw_finish(command, StSuccess, 0);
  wait_cmd(key);
  fw_write(MbIrqStatus, 'hF);
  fw_finish(command, StSuccess, 0);
  mbox_wait_status(IrqDrop, "DROP after a second completion of one command");

  // reset cause, masked then enabled
  fw_write(MbIrqStatus, 'hF);
  fork
    controller_disable();
  join_none
  mbox_wait_status(IrqReset, "RESET");
  mbox_expect_irq(0, "with RESET set and masked");
  fw_write(MbIrqEnable, IrqReset);
  mbox_expect_irq(1, "with RESET set and enabled");
  fw_read(MbResetCause, value);
  if (value != 1) tb_fail($sformatf("RESET_CAUSE %h after CC.EN was cleared", value));
  fw_write(MbResetAck, 1);
  fw_write(MbResetCause, 1);
  fw_read(MbResetCause, value);
  if (value != 0) tb_fail($sformatf("RESET_CAUSE %h after it was cleared", value));
  fw_write(MbIrqStatus, IrqReset);
  mbox_expect_irq(0, "after RESET was cleared");
  fw_unlock();
  wait_cycles(3000);
  controller_enable();
  fw_read(MbEpoch, value);
  if (value != epoch + 1) tb_fail($sformatf("EPOCH %0d after the second enable", value));
  fw_write(MbIrqEnable, IrqFwd | IrqReset);
  fork
    cq_reaper(0);
  join_none
  mbox_identify(1, 0, key);
  wait_idle();
endtask

// ACKNOWLEDGEMENT THAT NEVER COMES
// The reset goes on 65,536 cycles after it starts, and RESET_CAUSE says so.
task automatic test_mbox_ack_timeout();
  int unsigned cc;
  int unsigned csts;
  longint unsigned start;
  mbox_setup();
  create_pair(1, 16);
  fw_ack_mode = 2;
  reg_read(RegCc, cc);
  meet_write(RegCc, cc & ~32'h1);
  start = meet_bar_taken;
  do reg_read(RegCsts, csts); while (csts[0] && cycle < start + 80000);
  $display("tb: RDY fell %0d cycles after CC.EN was cleared", cycle - start);
  if (csts[0]) tb_fail("RDY still set 80,000 cycles after CC.EN was cleared");
  else if (cycle - start < 65536) tb_fail("RDY fell before the acknowledgement wait ran out");
  fw_lock();
  if (!fw_causes[0]) tb_fail("firmware never saw RESET_CAUSE.EN");
  begin
    int unsigned cause;
    fw_read(MbResetCause, cause);
    fw_causes |= cause;
  end
  if (!fw_causes[2]) tb_fail("RESET_CAUSE.TIMEOUT not set");
  fw_write(MbResetCause, 'h7);
  fw_unlock();
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  pm_controller_reset();
  fw_ack_mode = 0;
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  create_pair(1, 16);
  mbox_identify(1, 0, csts);
  wait_idle();
endtask

// RESET WITH FORWARDED COMMANDS HELD (PLAN REVIEW R5)
// Firmware holds an Identify and a vendor-specific write when CC.EN is cleared,
// acknowledges late, and then completes both and starts a transfer for
// each, once while the controller is disabled and once after it is enabled
// again and new commands took the contexts. Nothing of that may reach the
// host, each attempt is reported with DROP, and the new commands complete
// only with their own data.
function automatic void mbox_snapshot(longint unsigned pages[$], ref int unsigned image[$]);
  image.delete();
  foreach (pages[p])
  for (int unsigned offset = 0; offset < 4096; offset += 4)
  image.push_back(u_mem.read32(pages[p] + offset));
endfunction

function automatic void mbox_compare(longint unsigned pages[$], int unsigned image[$],
                                     string what);
  int unsigned now[$];
  mbox_snapshot(pages, now);
  foreach (now[i]) begin
    if (now[i] != image[i]) begin
      tb_fail($sformatf("%s: host dword %h changed to %h", what, pages[i/1024] + 4 * (i % 1024),
                        now[i]));
      return;
    end
  end
endfunction

task automatic mbox_wait_held(int unsigned count, string what);
  for (int i = 0; i < 20000 && fw_held.size() < count; i++) @(posedge clk);
  if (fw_held.size() < count)
    tb_fail($sformatf("firmware holds %0d commands, expected %0d %s", fw_held.size(), count, what));
endtask

// Old transfers and completions, each of which must be refused or dropped.
task automatic mbox_stale_attempts(string when);
  int unsigned status;
  bit ok;
  fw_lock();
  fw_write(MbIrqStatus, IrqDrop);
  foreach (fw_stale[i]) begin
    fw_request(fw_stale[i], 0, 64, 4096, (fw_stale[i].sqid == 0), ok);
    if (ok) tb_fail($sformatf("a stale transfer for tag %0d was accepted %s", fw_stale[i].tag, when));
  end
  fw_read(MbIrqStatus, status);
  if (!status[3]) tb_fail($sformatf("no DROP for refused stale transfers %s", when));
  fw_write(MbIrqStatus, IrqDrop);
  fw_send_stale();
  fw_read(MbIrqStatus, status);
  if (!status[3]) tb_fail($sformatf("no DROP for stale completions %s", when));
  fw_write(MbIrqStatus, IrqDrop);
  fw_unlock();
endtask

task automatic test_mbox_reset_late();
  int unsigned key;
  int unsigned keys[$];
  int unsigned cc;
  int unsigned csts;
  int unsigned old_tags[$];
  int unsigned same_tags;
  longint unsigned quiet;
  longint unsigned start;
  longint unsigned old_pages[$];
  int unsigned old_image[$];
  longint unsigned new_pages[$];
  int unsigned new_image[$];
  fw_cmd_t old_commands[$];
  bit [7:0] data[];
  mbox_setup();
  create_pair(1, 16);
  fw_hold = 1;
  fw_keep_stale = 1;
  fw_ack_mode = 1;
  fw_ack_delay = host_rng.range(500, 3000);
  mbox_identify(1, 0, key);
  foreach (last_data_pages[i]) old_pages.push_back(last_data_pages[i]);
  mbox_h2c(1, 256, key, data);
  mbox_wait_held(2, "before the reset");
  mbox_snapshot(old_pages, old_image);
  foreach (fw_held[i]) old_tags.push_back(fw_held[i].tag);

  reg_read(RegCc, cc);
  reg_write(RegCc, cc & ~32'h1);
  quiet = u_bar.cycle - u_bar.w_accept_cycle;
  u_mem.quiet_cycle = u_mem.cycle - quiet + MeetResetStop;
  u_msix.quiet_cycle = u_msix.cycle - quiet + MeetResetStop;
  start = cycle;
  do reg_read(RegCsts, csts); while (csts[0] && cycle < start + 20000);
  if (csts[0]) tb_fail("RDY did not fall after the acknowledgement");
  if (fw_resets != 1) tb_fail($sformatf("firmware saw %0d resets", fw_resets));
  if (fw_stale.size() != 2) tb_fail($sformatf("firmware kept %0d commands", fw_stale.size()));
  foreach (fw_stale[i]) old_commands.push_back(fw_stale[i]);
  mbox_stale_attempts("while disabled");
  wait_cycles(500);
  u_mem.quiet_cycle  = '1;
  u_msix.quiet_cycle = '1;
  forget_outstanding();
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  pm_controller_reset();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  create_pair(1, 16);

  // new commands, while the old ones are completed again
  mbox_identify(1, 0, key);
  keys.push_back(key);
  foreach (last_data_pages[i]) new_pages.push_back(last_data_pages[i]);
  mbox_h2c(1, 256, key, data);
  keys.push_back(key);
  mbox_wait_held(2, "after the new enable");
  mbox_snapshot(new_pages, new_image);
  same_tags = 0;
  foreach (fw_held[i]) foreach (old_tags[j]) if (fw_held[i].tag == old_tags[j]) same_tags++;
  $display("tb: %0d of 2 new commands took a tag of the old ones", same_tags);
  foreach (old_commands[i]) fw_stale.push_back(old_commands[i]);
  mbox_stale_attempts("after the new enable");
  wait_cycles(2000);
  foreach (keys[i]) if (cmds[keys[i]].done) tb_fail("a new command completed from a stale completion");
  mbox_compare(new_pages, new_image, "new Identify buffer before its own transfer");
  mbox_compare(old_pages, old_image, "old Identify buffer");

  fw_hold = 0;
  wait_idle();
  mbox_compare(old_pages, old_image, "old Identify buffer at the end");
endtask

// RST_N ALONE WITH MAILBOX TRAFFIC
// The block is reset in the middle of a firmware transfer. Firmware restarts
// with it, and its first access comes in the first cycle the slave may take
// it. No host write may start after the reset until the next enable.
task automatic test_mbox_block_reset();
  int unsigned key;
  int unsigned value;
  int unsigned waited;
  int unsigned xfers;
  longint unsigned release_cycle;
  int unsigned regs[10];
  bit [7:0] data[];
  mbox_setup(512);
  create_pair(1, 32);
  fw_delay_max = 200;
  for (int unsigned i = 0; i < 16; i++) begin
    if (i % 3 == 0) mbox_identify(1, 0, key);
    else if (i % 3 == 1) mbox_h2c((i % 2) ? 1 : 0, 3200, key, data);
    else io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 64 * i, 8, key);
  end
  xfers = fw_xfers + host_rng.range(2, 12);
  for (int i = 0; i < 100000 && fw_xfers < xfers; i++) @(posedge clk);
  wait_cycles(host_rng.range(0, 40));

  u_bar.lock();
  u_fw.lock();
  fw_process.kill();
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(host_rng.range(2, 20));
  rst_n <= 1'b1;
  release_cycle = u_mem.cycle + 1;
  u_mem.quiet_cycle = release_cycle;
  u_msix.quiet_cycle = u_msix.cycle + 1;
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end

  // delay 0 raises the read together with the release, when it must not be taken yet
  repeat (host_rng.range(0, 1)) @(posedge clk);
  u_fw.read_now('h000, value, waited);
  if (value != 32'h504C_4E01) tb_fail($sformatf("firmware ID %h in the first access", value));
  $display("tb: first firmware access taken after %0d cycles", waited);
  regs = '{MbIrqStatus, MbIrqEnable, MbEpoch, MbResetCause, MbFwdCount, MbFwdHead, MbXferStatus,
           MbCplTag, MbXferTag, MbXferLen};
  foreach (regs[i]) begin
    u_fw.read_now(regs[i], value, waited);
    if (value != 0) tb_fail($sformatf("mailbox register %h reads %h after rst_n", regs[i], value));
  end
  u_bar.busy = 0;
  u_fw.busy  = 0;
  fw_requests.delete();
  wait_cycles(1000);
  u_mem.quiet_cycle  = '1;
  u_msix.quiet_cycle = '1;
  forget_outstanding();

  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  firmware_restart();
  fw_configure(512);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
  msix_program(0);
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  fw_read(MbEpoch, value);
  if (value != 1) tb_fail($sformatf("EPOCH %0d after rst_n and one enable", value));
  create_pair(1, 32);
  for (int unsigned i = 0; i < 6; i++) begin
    if (i % 2 == 0) mbox_identify(1, 0, key);
    else mbox_h2c((i % 4 == 1) ? 1 : 0, 1600, key, data);
  end
  wait_idle();
endtask

// SHUTDOWN WITH FORWARDED COMMANDS
// The shutdown waits for firmware to complete them, and needs no
// acknowledgement.
task automatic test_mbox_shutdown();
  int unsigned key;
  int unsigned keys[$];
  int unsigned cc;
  int unsigned csts;
  bit [7:0] data[];
  mbox_setup();
  create_pair(1, 32);
  fw_hold = 1;
  for (int unsigned i = 0; i < 4; i++) begin
    mbox_h2c(1, 128, key, data);
    keys.push_back(key);
  end
  mbox_identify(1, 0, key);
  keys.push_back(key);
  mbox_wait_held(5, "before the shutdown");
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  wait_cycles(3000);
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b01)
    tb_fail($sformatf("CSTS.SHST %b with forwarded commands held", csts[3:2]));
  if (!fw_causes[1]) tb_fail("firmware never saw RESET_CAUSE.SHN");
  fw_hold = 0;
  for (int i = 0; i < 2000 && csts[3:2] != 2'b10; i++) begin
    reg_read(RegCsts, csts);
    wait_cycles(20);
  end
  if (csts[3:2] != 2'b10) tb_fail($sformatf("CSTS.SHST %b, the shutdown did not finish", csts[3:2]));
  foreach (keys[i]) if (!cmds[keys[i]].done) tb_fail("a forwarded command did not complete");
  reg_write(RegCc, cc & ~(32'h3 << 14));
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  mbox_identify(1, 0, key);
  wait_idle();
endtask

// FIRMWARE COMPLETION AGAINST CC.EN CLEARED
// CPL_STATUS is started from 12 cycles after the write of CC.EN 0 to 96
// cycles before it, one cycle apart near the CC write. For the mailbox the
// reset starts two cycles after the CC write is taken. A completion taken
// from then on must be dropped with DROP. One taken before is not dropped,
// and its CQE is written within 8 cycles of the CC write or not at all.
localparam int unsigned MbResetStart = 2;

longint unsigned mbox_cpl_taken;
bit mbox_fw_aw_seen, mbox_fw_w_seen;
int unsigned mbox_fw_addr;

always @(posedge clk) begin
  if (s_fw_awvalid && s_fw_awready) begin
    mbox_fw_aw_seen = 1;
    mbox_fw_addr = s_fw_awaddr;
  end
  if (s_fw_wvalid && s_fw_wready) mbox_fw_w_seen = 1;
  if (mbox_fw_aw_seen && mbox_fw_w_seen) begin
    mbox_fw_aw_seen = 0;
    mbox_fw_w_seen  = 0;
    if (mbox_fw_addr == MbCplStatus) mbox_cpl_taken = cycle;
  end
  if (!rst_n) begin
    mbox_fw_aw_seen = 0;
    mbox_fw_w_seen  = 0;
  end
end

task automatic test_meet_fw_cpl_reset();
  int unsigned key;
  int unsigned cc;
  int unsigned csts;
  int unsigned posted;
  int unsigned dropped;
  int unsigned lost;
  int unsigned status;
  bit [7:0] data[];
  mbox_setup();
  reg_read(RegCc, cc);
  cc &= ~32'h1;
  posted = 0;
  dropped = 0;
  lost = 0;
  fw_hold = 1;

  for (int offset = -12; offset <= 96; offset += (offset < 12) ? 1 : 6) begin
    fw_cmd_t command;
    int unsigned cqes;
    int unsigned polls;
    longint unsigned cc_taken;
    create_pair(1, 16);
    if (offset % 2 == 0) mbox_identify(3, 0, key);
    else io_command(1, 'h85, 1, 0, 1, key);
    mbox_wait_held(1, "for the meet");
    command = fw_held.pop_front();
    fw_lock();
    fw_write(MbIrqStatus, 'hF);
    fw_write(MbCplTag, (command.epoch << 16) | command.tag);
    fw_write(MbCplDw0, 0);
    drain_cqe_log();
    cqes = cq_posted[command.sqid];

    u_bar.lock();
    u_fw.lock();
    @(posedge clk);
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        u_bar.write_now(RegCc, cc);
      end
      begin
        if (offset < 0) wait_cycles(-offset);
        u_fw.write_now(MbCplStatus, cmds[key].expect_status);
      end
    join
    cc_taken = meet_bar_taken;
    reset_quiet_from = cc_taken + MeetResetStop;
    u_bar.busy = 0;
    u_fw.busy  = 0;

    // the test acknowledges, so the firmware loop stays out of the way
    fw_write(MbResetAck, 1);
    fw_write(MbResetCause, 'h7);
    polls = 0;
    do begin
      reg_read(RegCsts, csts);
      polls++;
    end while (csts[0] && polls < 5000);
    if (csts[0]) tb_fail("RDY did not fall after the acknowledgement");
    wait_cycles(50);
    drain_cqe_log();
    fw_read(MbIrqStatus, status);
    fw_write(MbIrqStatus, 'hF);
    fw_unlock();
    if (verbose)
      $display("tb: offset %0d: CPL_STATUS taken at %0d, CC at %0d, %0d CQEs, IRQ_STATUS %h", offset,
               mbox_cpl_taken, cc_taken, cq_posted[command.sqid] - cqes, status);
    if (cq_posted[command.sqid] != cqes) begin
      posted++;
      if (status[3]) tb_fail($sformatf("offset %0d: the completion was posted and dropped", offset));
      if (mbox_cpl_taken >= cc_taken + MbResetStart)
        tb_fail($sformatf("offset %0d: a completion taken %0d cycles after the CC write was posted",
                          offset, mbox_cpl_taken - cc_taken));
    end else if (status[3]) begin
      dropped++;
      if (mbox_cpl_taken < cc_taken + MbResetStart)
        tb_fail($sformatf("offset %0d: a completion taken %0d cycles before the reset start was dropped",
                          offset, cc_taken + MbResetStart - mbox_cpl_taken));
    end else begin
      lost++;
      if (mbox_cpl_taken >= cc_taken + MbResetStart)
        tb_fail($sformatf("offset %0d: a completion taken after the reset start vanished without DROP",
                          offset));
    end
    reset_quiet_from = '1;
    forget_outstanding();
    foreach (cq_live[q]) begin
      cq_live[q] = 0;
      sq_live[q] = 0;
    end
    pm_controller_reset();
    controller_enable(16, 16);
    fork
      cq_reaper(0);
    join_none
  end
  $display("tb: firmware completion posted %0d times, dropped %0d times, lost in the reset %0d times",
           posted, dropped, lost);
  if (posted == 0 || dropped == 0) tb_fail("the sweep did not cross the start of the reset");
  fw_hold = 0;
  create_pair(1, 16);
  mbox_h2c(1, 64, key, data);
  wait_idle();
endtask

// FIRMWARE COMPLETION AGAINST DELETE I/O SQ
// Delete I/O SQ 1 is taken at offsets around the firmware's completion of a
// forwarded command of SQ 1. The command completes once, with the firmware's
// status, and its CQE is written before the Delete's.
task automatic test_meet_fw_cpl_delete_sq();
  int unsigned key;
  int unsigned delete_key;
  int unsigned status;
  sqe_t sqe;
  mbox_setup();
  fw_hold = 1;
  for (int offset = -40; offset <= 40; offset += 4) begin
    fw_cmd_t command;
    longint unsigned fw_taken;
    longint unsigned cmd_done;
    create_pair(1, 16);
    meet_cq_slot = 0;
    meet_cq_head = 0;
    meet_cq = 1;
    io_command(1, 'h85, 1, 0, 1, key);
    mbox_wait_held(1, "for the meet");
    command = fw_held.pop_front();
    fw_lock();
    fw_write(MbCplTag, (command.epoch << 16) | command.tag);
    fw_write(MbCplDw0, 0);
    sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
    sqe[10] = 1;
    submit(0, sqe, delete_key, .ring(0));

    u_fw.lock();
    @(posedge clk);
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        meet_write(RegDoorbell, sq_tail[0]);
      end
      begin
        if (offset < 0) wait_cycles(-offset);
        u_fw.write_now(MbCplStatus, StFwInvalidOpcode);
        fw_taken = u_fw.cycle;
      end
    join
    u_fw.busy = 0;
    fw_unlock();
    meet_wait_done(delete_key, 5000, "Delete I/O SQ");
    meet_wait_done(key, 5000, "the forwarded command");
    if (cmds[delete_key].status != StSuccess)
      tb_fail($sformatf("Delete I/O SQ: status %s", status_text(cmds[delete_key].status)));
    wait_cycles(20);
    drain_cqe_log();
    if (meet_posts != 1)
      tb_fail($sformatf("offset %0d: %0d CQEs on CQ 1 for one forwarded command", offset, meet_posts));
    else if (meet_post_rise >= meet_admin_post_rise)
      tb_fail($sformatf("offset %0d: the forwarded command's CQE AW at cycle %0d, the Delete's at %0d",
                        offset, meet_post_rise, meet_admin_post_rise));
    $display("tb: offset %0d: completion taken at %0d, Delete CQE at %0d", offset, fw_taken,
             meet_admin_post_rise);
    meet_posts = 0;
    meet_cq = 0;
    cmds.delete(delete_key);
    sq_live[1] = 0;
    delete_queue(0, 1, status);
    if (status != StSuccess) tb_fail("Delete I/O CQ 1 failed");
  end
  fw_hold = 0;
  wait_idle();
endtask

// TRANSFER RUNNING AT CC.EN CLEARED
// Firmware starts a 4 KiB transfer to the host, and CC.EN is cleared 0 to
// 540 cycles later. No host write may start more than 8 cycles after the CC
// write, BUSY must have fallen once RDY reads 0, and a transfer that was cut
// short ends with ERROR. Both finished and cut transfers must occur.
task automatic test_meet_fw_xfer_reset();
  int unsigned key;
  int unsigned cc;
  int unsigned csts;
  int unsigned status;
  int unsigned finished;
  int unsigned cut;
  bit [7:0] page[];
  mbox_setup();
  reg_read(RegCc, cc);
  cc &= ~32'h1;
  finished = 0;
  cut = 0;
  fw_hold = 1;
  fw_identify_controller(page);

  for (int unsigned delay = 0; delay < 600; delay += (delay < 120) ? 6 : 60) begin
    fw_cmd_t command;
    int unsigned polls;
    mbox_identify(1, 0, key);
    mbox_wait_held(1, "for the meet");
    command = fw_held.pop_front();
    fw_lock();
    for (int unsigned i = 0; i < 4096; i += 4)
      fw_write(MbData + i, {page[i+3], page[i+2], page[i+1], page[i]});
    fw_write(MbXferTag, (command.epoch << 16) | command.tag);
    fw_write(MbXferOffset, 0);
    fw_write(MbXferLen, 4096);
    fw_write(MbXferBuflen, 4096);
    fw_write(MbXferCtrl, 1);
    wait_cycles(delay);
    meet_write(RegCc, cc);
    reset_quiet_from = meet_bar_taken + MeetResetStop;
    fw_write(MbResetAck, 1);
    polls = 0;
    do begin
      reg_read(RegCsts, csts);
      polls++;
    end while (csts[0] && polls < 5000);
    if (csts[0]) tb_fail("RDY did not fall after the acknowledgement");
    fw_read(MbXferStatus, status);
    if (status[0]) tb_fail($sformatf("delay %0d: XFER_STATUS %h after RDY fell", delay, status));
    if (status[1]) cut++;
    else finished++;
    if (verbose)
      $display("tb: delay %0d: CC write taken at %0d, XFER_STATUS %h", delay, meet_bar_taken, status);
    fw_write(MbResetCause, 'h7);
    fw_write(MbIrqStatus, 'hF);
    fw_unlock();
    wait_cycles(50);
    reset_quiet_from = '1;
    forget_outstanding();
    foreach (cq_live[q]) begin
      cq_live[q] = 0;
      sq_live[q] = 0;
    end
    pm_controller_reset();
    controller_enable(16, 16);
    fork
      cq_reaper(0);
    join_none
  end
  $display("tb: %0d transfers finished before the reset and %0d were cut short", finished, cut);
  if (finished == 0 || cut == 0) tb_fail("the sweep did not cross the end of the transfer");
  fw_hold = 0;
  mbox_identify(1, 0, key);
  wait_idle();
endtask
