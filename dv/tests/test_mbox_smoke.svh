// Forwarded commands served by a minimal firmware that rejects every opcode,
// which is what the model expects when it does not play firmware itself.
localparam int unsigned FwInvalidOpcode = 32'h4001;

task automatic fw_wait_count(int unsigned want);
  int unsigned count;
  int unsigned polls;
  polls = 0;
  do begin
    fw_read('h040, count);
    polls++;
  end while (count != want && polls < 2000);
  if (count != want) tb_fail($sformatf("FWD_COUNT %0d, expected %0d", count, want));
endtask

task automatic fw_take(output int unsigned tag, output int unsigned dword0,
                       output int unsigned cdw10);
  int unsigned head;
  int unsigned epoch;
  fw_read('h044, head);
  fw_read('h010, epoch);
  if (!head[31]) tb_fail("FWD_HEAD not valid");
  if (head[23:16] != epoch[7:0]) tb_fail($sformatf("FWD_HEAD epoch %0d, EPOCH %0d", head[23:16], epoch));
  tag = head[8:0];
  fw_read('h080, dword0);
  fw_read('h080 + 4 * 10, cdw10);
  fw_write('h048, 1);
endtask

task automatic fw_complete(int unsigned tag, int unsigned status, int unsigned dw0);
  int unsigned epoch;
  fw_read('h010, epoch);
  fw_write('h0C0, (epoch[7:0] << 16) | tag);
  fw_write('h0C4, dw0);
  fw_write('h0C8, status);
endtask

task automatic test_mbox_fwd();
  sqe_t        sqe;
  int unsigned key;
  int unsigned tags        [$];
  int unsigned opcodes     [int unsigned];
  int unsigned marks       [int unsigned];
  int unsigned tag;
  int unsigned dword0;
  int unsigned cdw10;
  int unsigned value;
  int unsigned csts;
  int unsigned waited;
  int unsigned fw_opcodes  [] = '{8'h06, 8'hC0, 8'h81, 8'h7F, 8'h0D};
  int unsigned fw_queues   [] = '{0, 0, 1, 1, 1};

  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  create_pair(1, 32);
  media_fill(1, 0, 64);

  // This test is the firmware, so the firmware model stays out of the way,
  // and without the reset interrupt no acknowledgement is awaited.
  fw_lock();
  fw_write('h00C, 0);
  pm_feature("fw_reject", 1);

  // FORWARDED AND HARDWARE COMMANDS MIXED
  foreach (fw_opcodes[i]) begin
    sqe_init(sqe, fw_opcodes[i], 1);
    sqe[10] = 'h5A00 + i;
    submit(fw_queues[i], sqe, key);
    opcodes[key] = fw_opcodes[i];
    marks[key] = 'h5A00 + i;
    io_command(1, pln_pkg::OPC_NVM_READ, 1, 8 * i, 8, key);
  end
  fw_wait_count(fw_opcodes.size());

  // The entries come in submission order per queue, and each names its own command.
  foreach (fw_opcodes[i]) begin
    fw_take(tag, dword0, cdw10);
    key = -1;
    foreach (opcodes[k]) if (marks[k] == cdw10) key = k;
    if (key == -1) tb_fail($sformatf("FWD_SQE CDW10 %h matches no forwarded command", cdw10));
    else if ((dword0 & 'hFF) != opcodes[key] || (dword0 >> 16) != cmds[key].cid)
      tb_fail($sformatf("FWD_SQE dword 0 %h, expected opcode %02h CID %0h", dword0, opcodes[key],
                        cmds[key].cid));
    tags.push_back(tag);
  end
  fw_read('h044, value);
  if (value != 0) tb_fail($sformatf("FWD_HEAD %h on an empty queue", value));

  // Completions in reverse order, then one repeated.
  for (int i = tags.size() - 1; i >= 0; i--) fw_complete(tags[i], FwInvalidOpcode, 0);
  wait_idle();
  fw_write('h008, 32'h8);
  fw_complete(tags[0], FwInvalidOpcode, 0);
  fw_read('h008, value);
  if (!value[3]) tb_fail("a repeated completion did not set IRQ_STATUS.DROP");
  wait_cycles(200);
  if (outstanding != 0) tb_fail("commands still outstanding");

  // RESET WITH A HELD COMMAND
  sqe_init(sqe, 8'h06, 0);
  submit(0, sqe, key);
  fw_wait_count(1);
  fw_take(tag, dword0, cdw10);
  fw_write('h014, 32'h7);
  controller_disable();
  forget_outstanding();
  fw_read('h014, value);
  if (value[0] != 1'b1) tb_fail($sformatf("RESET_CAUSE %h after CC.EN cleared", value));
  fw_write('h008, 32'h8);
  fw_complete(tag, FwInvalidOpcode, 0);
  fw_read('h008, value);
  if (!value[3]) tb_fail("a completion after the reset did not set IRQ_STATUS.DROP");
  fw_read('h040, value);
  if (value != 0) tb_fail($sformatf("FWD_COUNT %0d after the reset", value));

  controller_enable();
  fw_read('h010, value);
  if (value != 2) tb_fail($sformatf("EPOCH %0d after the second enable", value));
  final_checks();
endtask

// TRANSFERS
// The buffer of a forwarded command is a PRP list over scattered pages. Host
// to region data is compared with host memory, and region to host data is
// written into the model's host memory as the expected contents.
longint unsigned xfer_prp1;
longint unsigned xfer_pages[$];
int unsigned     xfer_lead;  // bytes of the buffer in the first page

function automatic longint unsigned xfer_addr(int unsigned offset);
  if (offset < xfer_lead) return xfer_prp1 + offset;
  offset -= xfer_lead;
  return xfer_pages[1+offset/4096] + offset % 4096;
endfunction

task automatic fw_xfer(int unsigned tag, int unsigned epoch, int unsigned offset, int unsigned len,
                       int unsigned buflen, bit to_host, output int unsigned status);
  int unsigned polls;
  fw_write('h0D0, (epoch << 16) | tag);
  fw_write('h0D4, offset);
  fw_write('h0D8, len);
  fw_write('h0E4, buflen);
  fw_write('h0DC, to_host);
  polls = 0;
  do begin
    fw_read('h0E0, status);
    polls++;
  end while (status[0] && polls < 5000);
  if (status[0]) tb_fail("XFER_STATUS.BUSY stuck");
endtask

task automatic test_mbox_xfer();
  sqe_t            sqe;
  int unsigned     key;
  int unsigned     tag;
  int unsigned     dword0;
  int unsigned     cdw10;
  int unsigned     epoch;
  int unsigned     status;
  int unsigned     value;
  int unsigned     buflen;
  int unsigned     pattern [1024];
  longint unsigned prp2;
  int unsigned     cases   [][2] = '{'{5000, 4096}, '{0, 100}, '{3832, 8}, '{9996, 4}};

  bring_up();
  fw_lock();
  fw_write('h00C, 0);
  buflen = 10000;
  build_prp(buflen, 'h104, 0, xfer_prp1, prp2);
  xfer_pages = last_data_pages;
  xfer_lead = 4096 - 'h104;

  sqe_init(sqe, 8'hC1, 0);
  sqe_prp(sqe, xfer_prp1, prp2);
  submit(0, sqe, key);
  fw_wait_count(1);
  fw_take(tag, dword0, cdw10);
  fw_read('h010, epoch);

  // HOST TO REGION
  foreach (cases[i]) begin
    fw_xfer(tag, epoch, cases[i][0], cases[i][1], buflen, 0, status);
    if (status[2:1] != 0) tb_fail($sformatf("XFER_STATUS %h after a host read", status));
    for (int unsigned w = 0; w < cases[i][1] / 4; w++) begin
      fw_read('h1000 + 4 * w, value);
      if (value != host_read32(xfer_addr(cases[i][0] + 4 * w)))
        tb_fail($sformatf("region word %0d is %h, buffer byte %0d holds %h", w, value,
                          cases[i][0] + 4 * w, host_read32(xfer_addr(cases[i][0] + 4 * w))));
    end
  end

  // REGION TO HOST
  foreach (pattern[w]) begin
    pattern[w] = host_rng.next32();
    fw_write('h1000 + 4 * w, pattern[w]);
  end
  fw_xfer(tag, epoch, 3000, 2000, buflen, 1, status);
  if (status[2:1] != 0) tb_fail($sformatf("XFER_STATUS %h after a host write", status));
  for (int unsigned w = 0; w < 500; w++) pm_host_write32(xfer_addr(3000 + 4 * w), pattern[w]);
  fw_xfer(tag, epoch, 9996 - 4092, 4096, buflen, 1, status);
  for (int unsigned w = 0; w < 1024; w++) pm_host_write32(xfer_addr(9996 - 4092 + 4 * w), pattern[w]);

  // REFUSED STARTS
  fw_xfer(tag, epoch + 1, 0, 4, buflen, 1, status);
  if (!status[2]) tb_fail("a transfer with a stale epoch was not refused");
  fw_xfer(tag, epoch, 9000, 1004, buflen, 1, status);
  if (!status[2]) tb_fail("a transfer past the buffer was not refused");
  fw_xfer(tag ^ 1, epoch, 0, 4, buflen, 1, status);
  if (!status[2]) tb_fail("a transfer for a command not held was not refused");

  fw_complete(tag, FwInvalidOpcode, 0);
  wait_idle();
endtask
