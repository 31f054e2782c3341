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
  int unsigned fw_opcodes  [] = '{8'h06, 8'hC0, 8'h09, 8'h7F, 8'h0D};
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
