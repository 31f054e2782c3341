// HOST CALLS
// A call of a module task is expanded in place by Verilator, so a helper that
// the tests call hundreds of times would be compiled hundreds of times. The
// large helpers are static methods of this class instead, built once, and the
// module tasks of the same names forward to them.
class host_calls;

  static task automatic access (bit fw, bit write, int unsigned addr, inout int unsigned data);
    access_t request;
    request.write  = write;
    request.addr   = addr;
    request.data   = data;
    request.ticket = access_tickets++;
    if (fw) fw_requests.push_back(request);
    else bar_requests.push_back(request);
    while (!access_data.exists(request.ticket)) @(posedge clk);
    data = access_data[request.ticket];
    access_data.delete(request.ticket);
  endtask

  static task automatic set_namespace(int unsigned nsid, longint unsigned nsze, bit lba4k,
                                      int unsigned ms, bit ext, int unsigned pit, bit pi_first,
                                      bit active = 1, int unsigned pif = 0, int unsigned sts = 0,
                                      longint unsigned lbstm = 0);
    int unsigned n;
    int unsigned fmt;
    n = nsid - 1;
    fmt = (sts << 24) | (pif << 20) | (pi_first << 19) | (pit << 17) | (ext << 16) | (ms << 8) |
        (lba4k << 1) | active;
    if (pm_ns_fmt_readback(ns_fmt[n], fmt) != fmt)
      tb_fail($sformatf("set_namespace: FMT %h of ns %0d is not a valid format", fmt, nsid));

    // a released format leaves LBSTM alone unless an earlier one set it
    if (pif != 0 || lbstm != 0 || ns_lbstm[n] != 0) begin
      fw_write(MbNsLbstm + 8 * n, lbstm[31:0]);
      fw_write(MbNsLbstm + 8 * n + 4, lbstm[47:32]);
    end
    fw_write('h100 + 16 * n, nsze[31:0]);
    fw_write('h104 + 16 * n, nsze[63:32]);
    fw_write('h108 + 16 * n, fmt);
    pm_set_ns(nsid, nsze, lba4k, ms, ext, pit, pi_first, active);
    pm_set_ns_pi(nsid, pif, sts, lbstm);
    u_be.set_format(n, lba4k, ms, pit, pi_first, pif == 2, sts);
    u_be.set_size(n, nsze);
    ns_pif[n] = pif;
    ns_sts[n] = sts;
    ns_lbstm[n] = lbstm & 64'hFFFF_FFFF_FFFF;
    ns_fmt[n] = fmt;
    ns_lba4k[n] = lba4k;
    ns_ms[n] = ms;
    ns_ext[n] = ext;
    ns_pit[n] = pit;
    ns_pi_first[n] = pi_first;
    ns_nsze[n] = nsze;
    fw_ns_active[n] = active;
  endtask

  static task automatic controller_enable(int unsigned asq_entries = 32,
                                          int unsigned acq_entries = 32);
    int unsigned csts;
    int unsigned waited;
    sq_base[0] = alloc_pages((asq_entries * 64 + 4095) / 4096);
    cq_base[0] = alloc_pages((acq_entries * 16 + 4095) / 4096);
    fill_zero(cq_base[0], acq_entries * 16);
    reg_write(RegAqa, ((acq_entries - 1) << 16) | (asq_entries - 1));
    reg_write(RegAsq, sq_base[0][31:0]);
    reg_write(RegAsq + 4, sq_base[0][63:32]);
    reg_write(RegAcq, cq_base[0][31:0]);
    reg_write(RegAcq + 4, cq_base[0][63:32]);
    pm_admin_queues(asq_entries - 1, acq_entries - 1, sq_base[0], cq_base[0]);
    queue_state_init(0, asq_entries, 0, acq_entries, 0, 1);
    reg_write(RegCc, (4 << 20) | (6 << 16) | (cc_ams << 11) | 1);
    waited = 0;
    do begin
      reg_read(RegCsts, csts);
      waited++;
    end while (!csts[0] && waited < 2000);
    if (!csts[0]) tb_fail($sformatf("CSTS.RDY not set after enable, CSTS %h", csts));
    if (csts[1]) tb_fail("CSTS.CFS set after enable");
  endtask

  static task automatic submit(int unsigned sqid, inout sqe_t sqe, output int unsigned key,
                               input bit ring = 1);
    int unsigned     cid;
    int              status;
    int              dw0;
    cmd_rec_t        rec;
    longint unsigned entry;
    if (!sq_has_room(sqid)) sq_full_waits[sqid]++;
    while (!sq_has_room(sqid)) @(posedge clk);
    do begin
      cid = sq_next_cid[sqid];
      sq_next_cid[sqid] = (sq_next_cid[sqid] + 1) & 'hFFFF;
    end while (cmds.exists(
        cmd_key(sqid, cid)
    ));
    sqe[0] = (sqe[0] & 'hFFFF) | (cid << 16);
    entry  = sq_base[sqid] + sq_tail[sqid] * 64;
    for (int i = 0; i < 16; i++) host_write32(entry + 4 * i, sqe[i]);
    pm_submit(sqid, sqe, status, dw0);
    cover_submit(sqid, sqe);
    key = cmd_key(sqid, cid);
    rec = '{default: 0};
    rec.sqid = sqid;
    rec.cid = cid;
    rec.opcode = sqe[0] & 'hFF;
    rec.slot = sq_tail[sqid];
    rec.seq = sq_seq_tail[sqid];
    sq_seq_tail[sqid]++;
    rec.expect_status = status & 'h7FFF;
    rec.alt_status = pm_alt_status();
    rec.expect_dw0 = dw0;
    rec.submit_cycle = cycle;
    cmds[key] = rec;
    outstanding++;
    if (verbose)
      $display(
          "%0d submit SQ %0d slot %0d CID %0h opcode %02h expect %s dw0 %h",
          cycle,
          sqid,
          sq_tail[sqid],
          cid,
          rec.opcode,
          status_text(
              rec.expect_status
          ),
          rec.expect_dw0
      );
    sq_tail[sqid] = (sq_tail[sqid] + 1) % sq_size[sqid];
    if (sq_tail[sqid] == 0) cover_wrap.sample(0, sqid != 0, sq_size[sqid]);
    if (ring) ring_sq(sqid);
  endtask

  static task automatic reap(int unsigned cqid);
    int unsigned     dw    [4];
    int unsigned     count;
    longint unsigned entry;
    count = 0;
    drain_cqe_log();
    forever begin
      entry = cq_base[cqid] + cq_head[cqid] * 16;
      for (int i = 0; i < 4; i++) dw[i] = host_read32(entry + 4 * i);
      if (dw[3][16] != cq_phase[cqid]) break;
      check_cqe(cqid, dw);
      count++;
      cq_reaped[cqid]++;
      cq_head[cqid]++;
      if (cq_head[cqid] == cq_size[cqid]) begin
        cq_head[cqid]  = 0;
        cq_phase[cqid] = ~cq_phase[cqid];
        cover_wrap.sample(1, cqid != 0, cq_size[cqid]);
      end
    end
    if (count != 0) reg_write(RegDoorbell + 8 * cqid + 4, cq_head[cqid]);
  endtask

  static task automatic admin(inout sqe_t sqe, output int unsigned status, output int unsigned dw0);
    int unsigned key;
    submit(0, sqe, key);
    wait_cmd(key);
    status = cmds[key].status;
    dw0 = cmds[key].dw0;
    cmds.delete(key);
  endtask

  static task automatic create_pair(int unsigned qid, int unsigned entries, bit ien = 1);
    int unsigned status;
    int unsigned vector;
    vector = qid % NumVec;
    if (ien) msix_program(vector);
    create_cq(qid, entries, vector, ien, status);
    if (status != StSuccess) tb_fail($sformatf("Create I/O CQ %0d failed", qid));
    create_sq(qid, entries, qid, 0, status);
    if (status != StSuccess) tb_fail($sformatf("Create I/O SQ %0d failed", qid));
  endtask

  static task automatic bring_up(int unsigned admin_entries = 32);
    reset_all();
    pm_reset();
    pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
    fw_image.delete();
    fork
      firmware_loop();
    join_none
    msix_program(0);
    controller_enable(admin_entries, admin_entries);
    fork
      cq_reaper(0);
    join_none
  endtask

  static task automatic build_prp(int unsigned len, int unsigned offset, bit chain,
                                  output longint unsigned prp1, output longint unsigned prp2);
    longint unsigned pages     [$];
    int unsigned     remaining;
    int unsigned     entries;
    longint unsigned list;
    int unsigned     slot;
    last_list_pages.delete();
    last_data_pages.delete();
    prp1 = data_page() + offset;
    last_data_pages.push_back(prp1 - offset);
    remaining = (len > 4096 - offset) ? len - (4096 - offset) : 0;
    while (remaining != 0) begin
      pages.push_back(data_page());
      remaining = (remaining > 4096) ? remaining - 4096 : 0;
    end
    entries = pages.size();
    foreach (pages[i]) last_data_pages.push_back(pages[i]);
    if (entries == 0) prp2 = 0;
    else if (entries == 1) prp2 = pages[0];
    else begin
      list = alloc_pages(1);
      fill_random(list, 4096);
      check_pages.push_back(list);
      last_list_pages.push_back(list);
      if (chain && entries > 2) slot = 512 - host_rng.range(1, entries - 1);
      else slot = host_rng.range(0, 512 - entries);
      prp2 = list + slot * 8;
      foreach (pages[i]) begin
        if (slot == 511 && i != entries - 1) begin
          longint unsigned next;
          next = alloc_pages(1);
          fill_random(next, 4096);
          check_pages.push_back(next);
          last_list_pages.push_back(next);
          host_write32(list + 4088, next[31:0]);
          host_write32(list + 4092, next[63:32]);
          list = next;
          slot = 0;
        end
        host_write32(list + slot * 8, pages[i][31:0]);
        host_write32(list + slot * 8 + 4, pages[i][63:32]);
        slot++;
      end
    end
  endtask

  static task automatic io_command(
      int unsigned sqid, int unsigned opcode, int unsigned nsid, longint unsigned slba,
      int unsigned blocks, output int unsigned key, input int unsigned offset = 'hFFFF_FFFF,
      input bit chain = 0, input int unsigned cdw12_extra = 0, input bit ring = 1,
      input int unsigned cdw14 = 0, input int unsigned cdw15 = 0, input bit host_pi = 0,
      input int unsigned err_target = ErrNone, input int unsigned cdw3 = 0);
    sqe_t            sqe;
    longint unsigned prp1;
    longint unsigned prp2;
    int unsigned     len;
    bit              pract;
    bit              valid_ns;
    if (offset == 'hFFFF_FFFF) offset = host_rng.range(0, 1023) * 4;
    pract = cdw12_extra[29];
    valid_ns = nsid >= 1 && nsid <= NumNs;
    sqe_init(sqe, opcode, nsid);
    if (opcode != pln_pkg::OPC_NVM_FLUSH) begin
      sqe_lba(sqe, slba, blocks);
      sqe[3] = cdw3;
      sqe[12] |= cdw12_extra;
      sqe[14] = cdw14;
      sqe[15] = cdw15;
      if (valid_ns) begin
        media_check_ns.push_back(nsid);
        media_check_lba.push_back(slba);
        media_check_count.push_back(blocks);
      end
    end
    if (opcode != pln_pkg::OPC_NVM_FLUSH && opcode != pln_pkg::OPC_NVM_WRITE_ZEROES && valid_ns) begin
      len = blocks * host_block_bytes(nsid, pract);
      if (len <= 131072 + 8192) begin
        build_prp(len, offset, chain, prp1, prp2);
        sqe_prp(sqe, prp1, prp2);
        cover_layout(opcode, prp1);
        if (host_pi && ns_ext[nsid-1] && ns_pit[nsid-1] != 0)
          host_stream_pi(nsid, blocks, offset, {cdw3[15:0], cdw14}, cdw15 & 'hFFFF);
        place_err_window(err_target);
      end
      if (needs_mptr(nsid, pract) && blocks * ns_ms[nsid-1] <= 65536) begin
        longint unsigned meta;
        int unsigned     pages;
        pages = (blocks * ns_ms[nsid-1] + 4096 + 4095) / 4096;
        meta  = alloc_pages(pages);
        fill_random(meta, pages * 4096);
        for (int unsigned p = 0; p < pages; p++) check_pages.push_back(meta + p * 4096);
        sqe_mptr(sqe, meta + host_rng.range(0, 1023) * 4);
      end
    end
    submit(sqid, sqe, key, ring);
  endtask

  static function automatic longint unsigned sgl_arena(int unsigned len, int unsigned align = 1);
    longint unsigned addr;
    int unsigned     pages;
    addr = sgl_arena_next + host_rng.range(0, 48);
    addr = (addr + align - 1) / align * align;
    if (sgl_arena_next == 0 || addr + len > sgl_arena_end) begin
      pages = (len + 64 + 4095) / 4096 + 1;
      sgl_arena_next = alloc_pages(pages);
      sgl_arena_end = sgl_arena_next + pages * 4096;
      fill_random(sgl_arena_next, pages * 4096);
      for (int unsigned p = 0; p < pages; p++) check_pages.push_back(sgl_arena_next + p * 4096);
      addr = sgl_arena_next + host_rng.range(0, 64);
      addr = (addr + align - 1) / align * align;
    end
    sgl_arena_next = addr + len;
    return addr;
  endfunction

  static function automatic bit [127:0] sgl_build(int unsigned junk_after = 0);
    sgl_desc_t       link;
    longint unsigned base  [$];
    int unsigned     first;
    longint unsigned pos;
    sgl_piece_addr.delete();
    sgl_segment_addr.delete();
    sgl_segment_len.delete();
    sgl_link_addr.delete();
    sgl_piece_start.delete();
    pos = 0;
    foreach (sgl_pieces[i]) begin
      sgl_piece_start.push_back(pos);
      pos += sgl_pieces[i].len;
    end

    if (sgl_counts.size() == 0) begin
      sgl_piece_addr.push_back(0);
      sgl_first = {8'(sgl_pieces[0].kind), 24'h0, sgl_pieces[0].len, sgl_pieces[0].addr};
      return sgl_first;
    end

    // place every segment first, so each link knows where the next one is
    foreach (sgl_counts[s]) begin
      int unsigned len;
      len = 16 * (sgl_counts[s] + ((s + 1 < sgl_counts.size()) ? 1 : junk_after));
      sgl_segment_len.push_back(len);
      base.push_back(sgl_segment_place(len));
      sgl_segment_addr.push_back(base[s]);
    end

    first = 0;
    foreach (sgl_counts[s]) begin
      for (int unsigned j = 0; j < sgl_counts[s]; j++) begin
        sgl_piece_addr.push_back(base[s] + 16 * j);
        sgl_write_desc(base[s] + 16 * j, sgl_pieces[first+j]);
      end
      first += sgl_counts[s];
      if (s + 1 < sgl_counts.size()) begin
        link = sgl_desc(
            base[s+1],
            sgl_segment_len[s+1],
            (s + 2 == sgl_counts.size()) ? SglLastSegment : SglSegment
        );
        sgl_link_addr.push_back(base[s] + 16 * sgl_counts[s]);
        sgl_write_desc(sgl_link_addr[$], link);
      end else begin
        // never reached, so even bad types must not fail the command
        for (int unsigned j = 0; j < junk_after; j++)
        sgl_write_desc(base[s] + 16 * (sgl_counts[s] + j), sgl_junk());
      end
    end
    sgl_first = {
      8'((sgl_counts.size() == 1) ? SglLastSegment : SglSegment), 24'h0, sgl_segment_len[0], base[0]
    };
    return sgl_first;
  endfunction

  static task automatic sgl_io(
      int unsigned sqid, int unsigned opcode, int unsigned nsid, longint unsigned slba,
      int unsigned blocks, output int unsigned key, input int unsigned psdt = PsdtSglBuffer,
      input bit random_layout = 1, input int unsigned cdw12_extra = 0, input int unsigned cdw14 = 0,
      input int unsigned cdw15 = 0, input bit host_pi = 0, input bit ring = 1,
      input int unsigned cdw3 = 0);
    int unsigned     bytes;
    longint unsigned mptr;
    bit              pract;
    pract = cdw12_extra[29];
    bytes = blocks * host_block_bytes(nsid, pract);
    if (random_layout) sgl_plan_random(bytes, opcode == pln_pkg::OPC_NVM_READ, host_pi ? 0 : 15);
    void'(sgl_build(host_rng.chance(30) ? host_rng.range(1, 3) : 0));
    mptr = 0;
    if (needs_mptr(nsid, pract)) mptr = sgl_meta(psdt, blocks * ns_ms[nsid-1]);
    if (host_pi && ns_pit[nsid-1] != 0)
      sgl_host_pi(nsid, blocks, {cdw3[15:0], cdw14}, cdw15 & 'hFFFF);
    sgl_submit(sqid, opcode, nsid, slba, blocks, psdt, key, mptr, cdw12_extra, cdw14, cdw15, ring,
               cdw3);
  endtask

endclass
