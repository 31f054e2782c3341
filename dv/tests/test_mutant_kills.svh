// QUEUES ACROSS A 16 MIB BOUNDARY
// The queue block keeps the low 12 bits of a queue's page number apart from
// the rest, so an entry address past a 16 MiB boundary needs a carry.
task automatic create_cq_at(int unsigned cqid, int unsigned entries, int unsigned vector,
                            longint unsigned base);
  sqe_t        sqe;
  int unsigned status;
  int unsigned dw0;
  fill_zero(base, entries * 16);
  sqe_init(sqe, pln_pkg::OPC_ADM_CREATE_CQ, 0);
  sqe_prp(sqe, base, 0);
  sqe[10] = ((entries - 1) << 16) | cqid;
  sqe[11] = (vector << 16) | (1 << 1) | 1;
  cq_base[cqid] = base;
  cq_state_init(cqid, entries, vector, 1);
  cq_live[cqid] = 0;
  admin(sqe, status, dw0);
  if (status != StSuccess) tb_fail($sformatf("Create I/O CQ %0d at %h failed", cqid, base));
  cq_live[cqid] = 1;
  fork
    cq_reaper(cqid);
  join_none
endtask

task automatic create_sq_at(int unsigned sqid, int unsigned entries, int unsigned cqid,
                            longint unsigned base);
  sqe_t        sqe;
  int unsigned status;
  int unsigned dw0;
  sqe_init(sqe, pln_pkg::OPC_ADM_CREATE_SQ, 0);
  sqe_prp(sqe, base, 0);
  sqe[10] = ((entries - 1) << 16) | sqid;
  sqe[11] = (cqid << 16) | 1;
  admin(sqe, status, dw0);
  if (status != StSuccess) tb_fail($sformatf("Create I/O SQ %0d at %h failed", sqid, base));
  sq_base[sqid] = base;
  sq_size[sqid] = entries;
  sq_tail[sqid] = 0;
  sq_head[sqid] = 0;
  sq_seq_tail[sqid] = 0;
  sq_seq_head[sqid] = 0;
  sq_cqid[sqid] = cqid;
  sq_live[sqid] = 1;
endtask

task automatic test_queue_16m_cross();
  int unsigned key;
  longint unsigned boundary;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  msix_program(1);

  // The last page below the boundary holds 64 SQEs or 256 CQEs.
  boundary = (next_page | 64'hFF_FFFF) + 1;
  create_cq_at(1, 512, 1, boundary - 4096);
  create_sq_at(1, 128, 1, boundary + 64'h100_0000 - 4096);
  next_page = boundary + 64'h110_0000;

  for (int unsigned i = 0; i < 300; i++) begin
    if (i % 2 == 0) io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
    else io_command(1, pln_pkg::OPC_NVM_READ, 1, i % 4096, 1, key);
  end
  wait_idle();
endtask

// ROUND ROBIN INSIDE ONE GROUP
// SQ 2 and SQ 6 share the first group of eight. Once SQ 2 has been served,
// SQ 6 is next in turn and must not wait until SQ 2 runs dry.
task automatic test_fetch_rr_group();
  int unsigned key;
  longint unsigned last_entry;
  longint unsigned sq6_cycle;
  longint unsigned sq2_last_cycle;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(2, 128);
  create_pair(6, 8);
  u_mem.read_latency_min = 300;
  u_mem.read_latency_max = 300;

  last_entry = sq_base[2] + 99 * 64;
  sq6_cycle = 0;
  sq2_last_cycle = 0;
  fork
    forever begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_arready) begin
        longint unsigned first;
        longint unsigned past;
        first = m_axi_araddr;
        past  = m_axi_araddr + (m_axi_arlen + 1) * 16;
        if (sq6_cycle == 0 && first <= sq_base[6] && sq_base[6] < past) sq6_cycle = cycle;
        if (first <= last_entry && last_entry < past) sq2_last_cycle = cycle;
      end
    end
  join_none

  for (int unsigned i = 0; i < 100; i++)
    io_command(2, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key, .ring(0));
  ring_sq(2);
  io_command(6, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  wait_idle();

  if (sq6_cycle == 0 || sq2_last_cycle == 0)
    tb_fail($sformatf(
            "SQ entry reads not seen: SQ 6 at %0d, last of SQ 2 at %0d", sq6_cycle, sq2_last_cycle
            ));
  else if (sq6_cycle > sq2_last_cycle)
    tb_fail(
        $sformatf(
        "SQ 6 fetched at cycle %0d, after the last entry of SQ 2 at %0d", sq6_cycle, sq2_last_cycle
        ));
endtask

// UNUSED DESCRIPTOR FIELDS
// A Flush descriptor carries its operation, tag and namespace, and every other
// field must be 0.
task automatic test_be_flush_fields();
  int unsigned key;
  int unsigned flushes_seen;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  set_namespace(2, 4096, 1, 8, 0, 0, 0);
  create_pair(1, 16);
  flushes_seen = 0;
  fork
    forever begin
      @(posedge clk);
      if (be_desc_valid && be_desc_ready && be_desc_op == 3'(pln_pkg::BE_OP_FLUSH)) begin
        flushes_seen++;
        if (be_desc_slba != '0 || be_desc_nlb != '0 || be_desc_fua || be_desc_pract ||
            be_desc_prchk != '0 || be_desc_srtag != '0 || be_desc_pif != '0 ||
            be_desc_sts != '0 || be_desc_lbat != '0 || be_desc_lbatm != '0)
          tb_fail($sformatf("Flush descriptor of tag %0h with fields that are not 0", be_desc_tag));
      end
    end
  join_none

  // reads and writes between the flushes leave their fields in the pipeline
  for (int unsigned i = 0; i < 24; i++) begin
    case (i % 3)
      0: io_command(1, pln_pkg::OPC_NVM_FLUSH, 1 + i % 2, 0, 1, key);
      1: io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 100 + i, 2, key, .cdw12_extra(32'h4000_0000));
      default: io_command(1, pln_pkg::OPC_NVM_READ, 2, 7 + i, 1, key);
    endcase
  end
  wait_idle();
  if (flushes_seen != 8) tb_fail($sformatf("%0d Flush descriptors seen, expected 8", flushes_seen));
endtask

// DESCRIPTOR FIELDS OF DATA COMMANDS
// A descriptor carries FUA, PRACT, PRCHK, SLBA and NLB of its command as the
// entry holds them. Each command runs alone, so the last descriptor seen is
// its own.
task automatic test_be_io_fields();
  int unsigned     key;
  int unsigned     seen;
  int unsigned     want_seen;
  bit              fua;
  bit              pract;
  bit        [2:0] prchk;
  longint unsigned slba;
  int unsigned     blocks;
  int unsigned     opcode;
  logic      [4:0] got_flags;
  logic     [63:0] got_slba;
  logic     [15:0] got_nlb;
  bring_up();
  set_namespace(1, 4096, 0, 8, 1, 3, 0);
  create_pair(1, 16);
  seen = 0;
  fork
    forever begin
      @(posedge clk);
      if (be_desc_valid && be_desc_ready && be_desc_op != 3'(pln_pkg::BE_OP_CANCEL)) begin
        seen++;
        got_flags = {be_desc_fua, be_desc_pract, be_desc_prchk};
        got_slba  = be_desc_slba;
        got_nlb   = be_desc_nlb;
      end
    end
  join_none

  want_seen = 0;
  for (int unsigned i = 0; i < 32; i++) begin
    fua    = i[0];
    pract  = i[1];
    prchk  = (i[2] ? 3'b100 : 3'b000) | (i[3] ? 3'b010 : 3'b000);
    slba   = 64 + 8 * i;
    blocks = 1 + i % 4;
    case (i[4])
      1'b0: opcode = pln_pkg::OPC_NVM_WRITE;
      default: opcode = pln_pkg::OPC_NVM_READ;
    endcase
    io_command(1, opcode, 1, slba, blocks, key, .cdw12_extra((32'(fua) << 30) | (32'(pract) << 29) |
                                                            (32'(prchk) << 26)),
               .cdw15(32'hFFFF_0000), .host_pi(opcode == pln_pkg::OPC_NVM_WRITE));
    wait_cmd(key);
    want_seen++;
    if (seen != want_seen)
      tb_fail($sformatf("command %0d: %0d descriptors seen, expected %0d", i, seen, want_seen));
    else if (got_flags != {fua, pract, prchk} || got_slba != slba || got_nlb != 16'(blocks - 1))
      tb_fail($sformatf({"command %0d: descriptor FUA, PRACT, PRCHK %b, SLBA %0d, NLB %0d, ",
                         "expected %b, %0d, %0d"}, i, got_flags, got_slba, got_nlb,
                        {fua, pract, prchk}, slba, blocks - 1));
  end
  wait_idle();
endtask

// CHANNEL LOADED IN THE CYCLE AFTER ITS RELEASE
// A read on SQ 1 takes channel 0, and a read on SQ 2 is rung after a delay
// that grows by one cycle each round. In some rounds the binder gives channel
// 0 to the second read in the cycle after the first one released it, while
// the walkers of the channel come out of their clear. Fixed latencies keep
// the sweep close to one cycle a step.
task automatic test_chan_reload();
  int unsigned key;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  create_pair(2, 16);
  u_mem.read_latency_min  = 40;
  u_mem.read_latency_max  = 40;
  u_mem.write_latency_min = 10;
  u_mem.write_latency_max = 10;
  u_be.latency_min        = 20;
  u_be.latency_max        = 20;
  u_bar.delay_percent     = 0;
  media_fill(1, 0, 64);

  for (int unsigned blocks = 1; blocks <= 4; blocks++) begin
    for (int unsigned gap = 0; gap < 400; gap++) begin
      io_command(1, pln_pkg::OPC_NVM_READ, 1, gap % 32, blocks, key);
      wait_cycles(gap);
      io_command(2, pln_pkg::OPC_NVM_READ, 1, 32 + gap % 32, 1, key);
      wait_idle();
    end
  end
endtask

// SGL METADATA THAT ENDS A PAGE WITH A BLOCK
// The separate metadata buffer is placed so that the metadata of block k ends
// exactly at a 4 KiB boundary, where the walker must close the block and the
// page together.
task automatic test_sgl_meta_page_end();
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 4096, 0, 8, 0, 0, 0);
  set_namespace(2, 4096, 0, 16, 0, 0, 0);
  create_pair(1, 16);
  lba = 0;

  for (int unsigned nsid = 1; nsid <= 2; nsid++) begin
    for (int unsigned psdt = PsdtSglBuffer; psdt <= PsdtSglDesc; psdt++) begin
      for (int unsigned k = 1; k < 6; k++) begin
        for (int unsigned pass = 0; pass < 2; pass++) begin
          int unsigned     key;
          int unsigned     opcode;
          int unsigned     blocks;
          int unsigned     ms;
          longint unsigned pages;
          longint unsigned meta;
          longint unsigned mptr;
          opcode = pass == 0 ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ;
          blocks = 6;
          ms     = ns_ms[nsid-1];

          // metadata buffer across two checked pages
          pages  = alloc_pages(2);
          fill_random(pages, 8192);
          check_pages.push_back(pages);
          check_pages.push_back(pages + 4096);
          meta = pages + 4096 - k * ms;

          sgl_plan_random(blocks * host_block_bytes(nsid, 0), opcode == pln_pkg::OPC_NVM_READ);
          void'(sgl_build());
          mptr = meta;
          if (psdt == PsdtSglDesc) begin
            mptr = sgl_arena(16, 8);
            sgl_write_desc(mptr, sgl_desc(meta, blocks * ms, SglDataBlock));
          end
          sgl_submit(1, opcode, nsid, lba, blocks, psdt, key, mptr);
          wait_cmd(key);
        end
        lba += 6;
      end
    end
  end
  wait_idle();
endtask
