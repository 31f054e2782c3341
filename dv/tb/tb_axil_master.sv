module tb_axil_master #(
    parameter int unsigned AddrW = 14,
    parameter int unsigned Salt  = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             awvalid,
    input  logic             awready,
    output logic [AddrW-1:0] awaddr,
    output logic             wvalid,
    input  logic             wready,
    output logic [     31:0] wdata,
    output logic [      3:0] wstrb,
    input  logic             bvalid,
    output logic             bready,
    input  logic [      1:0] bresp,
    output logic             arvalid,
    input  logic             arready,
    output logic [AddrW-1:0] araddr,
    input  logic             rvalid,
    output logic             rready,
    input  logic [     31:0] rdata,
    input  logic [      1:0] rresp
);
  import tb_pkg::*;

  int unsigned delay_percent = 30;  // chance of an idle cycle before each channel
  longint unsigned cycle;
  longint unsigned w_accept_cycle;  // when both halves of the last write were taken
  longint unsigned b_cycle;  // when the response of the last write_now was taken

  always @(posedge clk) cycle <= cycle + 1;
  bit    busy;
  tb_rng rng;

  initial begin
    rng = new(plusarg_int("seed", 1), 20 + Salt);
    busy = 0;
    cycle = 0;
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
  end

  task automatic lock();
    while (busy) @(posedge clk);
    busy = 1;
  endtask

  task automatic idle_cycles();
    while (rng.chance(delay_percent)) @(posedge clk);
  endtask

  // Address and data go out in either order with random gaps, as AXI4-Lite
  // allows, to catch a slave that waits for both together.
  task automatic write(input int unsigned addr, input int unsigned data, input bit [3:0] strb,
                       output bit [1:0] resp);
    bit aw_done;
    bit w_done;
    bit aw_first;
    lock();
    @(posedge clk);
    aw_first = rng.chance(50);
    aw_done  = 0;
    w_done   = 0;
    if (aw_first || rng.chance(50)) begin
      awvalid <= 1'b1;
      awaddr  <= addr[AddrW-1:0];
    end
    if (!aw_first || rng.chance(50)) begin
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strb;
    end
    bready <= rng.chance(70);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (aw_done && w_done) w_accept_cycle = cycle;
      if (!aw_done && !awvalid && rng.chance(60)) begin
        awvalid <= 1'b1;
        awaddr  <= addr[AddrW-1:0];
      end
      if (!w_done && !wvalid && rng.chance(60)) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
      end
      if (bvalid && bready) $error("axil: B before the write finished");
      bready <= rng.chance(70);
    end
    bready <= 1'b1;
    do @(posedge clk); while (!(bvalid && bready));
    resp = bresp;
    bready <= 1'b0;
    busy = 0;
  endtask

  task automatic read(input int unsigned addr, output int unsigned data, output bit [1:0] resp);
    lock();
    @(posedge clk);
    idle_cycles();
    arvalid <= 1'b1;
    araddr  <= addr[AddrW-1:0];
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
    busy = 0;
  endtask

  // Both accesses start at once in the current cycle. The caller holds the
  // port (lock) and releases it afterwards.
  task automatic read_now(input int unsigned addr, output int unsigned data,
                          output int unsigned accept_cycles);
    arvalid <= 1'b1;
    araddr <= addr[AddrW-1:0];
    accept_cycles = 0;
    do begin
      @(posedge clk);
      accept_cycles++;
    end while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    if (rresp != 0) $error("axil: read %h got response %0d", addr, rresp);
    rready <= 1'b0;
  endtask

  task automatic write_now(input int unsigned addr, input int unsigned data);
    bit aw_done;
    bit w_done;
    awvalid <= 1'b1;
    awaddr  <= addr[AddrW-1:0];
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    bready  <= 1'b1;
    aw_done = 0;
    w_done  = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
    end
    do @(posedge clk); while (!bvalid);
    b_cycle = cycle;
    if (bresp != 0) $error("axil: write %h = %h got response %0d", addr, data, bresp);
    bready <= 1'b0;
  endtask

  task automatic write32(input int unsigned addr, input int unsigned data);
    bit [1:0] resp;
    write(addr, data, 4'hF, resp);
    if (resp != 0) $error("axil: write %h = %h got response %0d", addr, data, resp);
  endtask

  task automatic read32(input int unsigned addr, output int unsigned data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != 0) $error("axil: read %h got response %0d", addr, resp);
  endtask

endmodule
