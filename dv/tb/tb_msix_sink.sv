module tb_msix_sink #(
    parameter int unsigned NumVec = 65
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        awvalid,
    output logic        awready,
    input  logic [63:0] awaddr,
    input  logic        wvalid,
    output logic        wready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 1:0] bresp,
    input  logic        cfg_msix_en,
    input  logic        cfg_msix_fmask,
    input  logic        flush_req,
    output logic        flush_ack
);
  import tb_pkg::*;

  // TABLE AS THE HOST PROGRAMMED IT
  // The host driver updates these after the BAR write has its response.
  longint unsigned table_addr[NumVec];
  int unsigned table_data[NumVec];
  bit table_mask[NumVec];
  longint unsigned mask_cycle[NumVec];  // when the mask was last set
  longint unsigned fmask_cycle;

  // OBSERVATION
  int unsigned count[NumVec];
  longint unsigned last_cycle[NumVec];
  longint unsigned last_issue[NumVec];  // testbench cycle at which the last message's AW rose
  int unsigned total;
  int unsigned errors;
  int unsigned ready_percent = 80;
  longint unsigned quiet_cycle = 64'hFFFF_FFFF_FFFF_FFFF;  // set by a test
  int loose_vector = -1;  // a test that checks this vector's entries itself
  bit flush_hold;  // a test keeps flush_ack low while set
  bit aw_pending;

  longint unsigned addr_queue[$];
  longint unsigned issue_queue[$];
  longint unsigned rise_queue[$];  // the sink's own cycle at each AW rise
  longint unsigned aw_rise;
  longint unsigned en_off_cycle;
  bit en_off_seen;
  int unsigned data_queue[$];
  int unsigned pending_b;
  longint unsigned cycle;
  bit fmask_seen;
  tb_rng rng;

  initial begin
    rng = new(plusarg_int("seed", 1), 31);
    foreach (table_addr[v]) begin
      table_addr[v] = 0;
      table_data[v] = 0;
      table_mask[v] = 1;
      mask_cycle[v] = 0;
      count[v] = 0;
      last_cycle[v] = 0;
      last_issue[v] = 0;
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("msix: %s", text);
  endfunction

  // A message is matched by its data, which the host makes unique per vector.
  function automatic void deliver(longint unsigned addr, int unsigned data, longint unsigned issued,
                                  longint unsigned rise);
    int vector;
    vector = -1;
    foreach (table_data[v]) if (table_data[v] == data && table_addr[v] == addr) vector = v;
    if (vector < 0 && loose_vector >= 0 && addr == table_addr[loose_vector]) vector = loose_vector;
    total++;
    if (vector < 0) begin
      fail($sformatf("message address %h data %h matches no vector", addr, data));
      return;
    end
    // The mask takes effect a few cycles after its BAR write response, and a
    // message whose AW rose before that completes however long it waits.
    if (table_mask[vector] && rise > mask_cycle[vector] + 4 && vector != loose_vector)
      fail($sformatf("message on masked vector %0d", vector));
    count[vector]++;
    last_cycle[vector] = cycle;
    last_issue[vector] = issued;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) flush_ack <= 1'b0;
    else flush_ack <= flush_req && !flush_hold;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
      addr_queue.delete();
      issue_queue.delete();
      rise_queue.delete();
      data_queue.delete();
      pending_b = 0;
      cycle = 0;
    end else if (flush_req) begin
      cycle++;
      addr_queue.delete();
      issue_queue.delete();
      rise_queue.delete();
      data_queue.delete();
      pending_b = 0;
      bvalid <= 1'b0;
      if ((awvalid || wvalid) && !flush_ack) fail("message during the flush");
    end else begin
      cycle++;
      if (!cfg_msix_fmask) fmask_seen = 0;
      else if (!fmask_seen) begin
        fmask_seen  = 1;
        fmask_cycle = cycle;
      end
      if (cfg_msix_en) en_off_seen = 0;
      else if (!en_off_seen) begin
        en_off_seen  = 1;
        en_off_cycle = cycle;
      end
      if (awvalid && !aw_pending && cycle > quiet_cycle)
        fail($sformatf("message to %h started after the controller reset began", awaddr));
      // Both inputs act one cycle after they change, and an AW already
      // driven from the old value may rise one cycle later still.
      if (awvalid && !aw_pending) begin
        aw_rise = tb.cycle;
        rise_queue.push_back(cycle);
        if (en_off_seen && cycle >= en_off_cycle + 2) fail("message with MSI-X disabled");
        if (fmask_seen && cycle >= fmask_cycle + 2) fail("message under function mask");
      end
      aw_pending = awvalid && !awready;
      if (awvalid && awready) begin
        addr_queue.push_back(awaddr);
        issue_queue.push_back(aw_rise);
      end
      if (wvalid && wready) begin
        if (wstrb != 4'hF) fail($sformatf("message strobes %b", wstrb));
        data_queue.push_back(wdata);
      end
      while (addr_queue.size() != 0 && data_queue.size() != 0) begin
        deliver(addr_queue.pop_front(), data_queue.pop_front(), issue_queue.pop_front(),
                rise_queue.pop_front());
        pending_b++;
      end
      if (bvalid && bready) pending_b--;
      if (!bvalid || bready) bvalid <= (pending_b != 0) && rng.chance(80);
      awready <= rng.chance(ready_percent);
      wready  <= rng.chance(ready_percent);
    end
  end

endmodule
