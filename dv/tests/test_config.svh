// Link settings and the firmware's namespace table.
task automatic test_payload_sizes();
  int unsigned key;
  int unsigned nsid;
  int unsigned blocks;
  longint unsigned slba;
  bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 8192, 1, 8, 1, 0, 0);

  // every MPS and MRRS, each set while the controller is disabled
  for (int unsigned i = 0; i < 6; i++) begin
    controller_disable();
    cfg_mps  = 3'(i);
    cfg_mrrs = 3'(5 - i);
    cmds.delete();
    controller_enable(8, 8);
    cq_live[0] = 1;
    fork
      cq_reaper(0);
    join_none
    create_pair(1, 16);
    for (int unsigned j = 0; j < 4; j++) begin
      nsid   = 1 + j % 2;
      blocks = (nsid == 1) ? 1 + host_rng.range(0, 40) : 1 + host_rng.range(0, 6);
      slba   = 200 * (4 * i + j);
      media_fill(nsid, slba, blocks);
      io_command(1, pln_pkg::OPC_NVM_READ, nsid, slba, blocks, key);
      io_command(1, pln_pkg::OPC_NVM_WRITE, nsid, slba + 100, blocks, key);
    end
    wait_idle();
  end
endtask

task automatic test_ns_table();
  int unsigned key;
  longint unsigned nsze;
  int unsigned fmt;
  int unsigned ms;
  bring_up();

  // NSZE and FMT read back
  for (int unsigned n = 0; n < NumNs; n++) begin
    nsze = {host_rng.next32(), host_rng.next32()};
    ms = 4 * host_rng.range(2, 16);
    fmt = (host_rng.range(0, 1) << 19) | (host_rng.range(0, 3) << 17) | (host_rng.range(0, 1) << 16) |
        (ms << 8) | (host_rng.range(0, 1) << 1) | host_rng.range(0, 1);
    fw_write('h100 + 16 * n, nsze[31:0]);
    fw_write('h104 + 16 * n, nsze[63:32]);
    fw_write('h108 + 16 * n, fmt);
    expect_fw('h100 + 16 * n, nsze[31:0], $sformatf("NS %0d NSZE low", n));
    expect_fw('h104 + 16 * n, nsze[63:32], $sformatf("NS %0d NSZE high", n));
    expect_fw('h108 + 16 * n, fmt, $sformatf("NS %0d FMT", n));

    // MS not 0 nor a multiple of 4 from 8 to 64, or PI without room for it
    fw_write('h108 + 16 * n, 1 | (4 << 8));
    expect_fw('h108 + 16 * n, fmt, $sformatf("NS %0d FMT after MS 4", n));
    fw_write('h108 + 16 * n, 1 | (13 << 8));
    expect_fw('h108 + 16 * n, fmt, $sformatf("NS %0d FMT after MS 13", n));
    fw_write('h108 + 16 * n, 1 | (68 << 8));
    expect_fw('h108 + 16 * n, fmt, $sformatf("NS %0d FMT after MS 68", n));
    fw_write('h108 + 16 * n, 1 | (1 << 17));
    expect_fw('h108 + 16 * n, fmt, $sformatf("NS %0d FMT after PIT 1 with MS 0", n));

    fw_write('h100 + 16 * n, 0);
    fw_write('h104 + 16 * n, 0);
    fw_write('h108 + 16 * n, 0);
  end

  // commands keep the format from before an ignored write
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  fw_write('h108, 1 | (6 << 8));
  media_fill(1, 0, 16);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 0, 16, key);
  io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 100, 16, key);
  wait_idle();
  expect_fw('h108, 1, "NS 0 FMT after MS 6");
endtask
