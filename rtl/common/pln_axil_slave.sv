// AXI4-Lite slave front that holds one write and one read for a register decoder.
module pln_axil_slave #(
    parameter int unsigned AddrW = 14
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             s_awvalid,
    output logic             s_awready,
    // Address bits [1:0] are ignored, because every access is a dword with strobes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AddrW-1:0] s_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             s_wvalid,
    output logic             s_wready,
    input  logic [     31:0] s_wdata,
    input  logic [      3:0] s_wstrb,
    output logic             s_bvalid,
    input  logic             s_bready,
    output logic [      1:0] s_bresp,
    input  logic             s_arvalid,
    output logic             s_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AddrW-1:0] s_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             s_rvalid,
    input  logic             s_rready,
    output logic [     31:0] s_rdata,
    output logic [      1:0] s_rresp,
    output logic             wr_valid,
    input  logic             wr_ready,
    output logic [AddrW-1:2] wr_addr,
    output logic [     31:0] wr_data,
    output logic [      3:0] wr_strb,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [AddrW-1:2] rd_addr,
    input  logic [     31:0] rd_data
);

  logic        aw_take;
  logic        aw_full;
  logic        aw_full_next;
  logic        aw_ready;
  logic        w_take;
  logic        w_full;
  logic        w_full_next;
  logic        w_ready;
  logic        b_take;
  logic        b_valid;
  logic        ar_take;
  logic        ar_full;
  logic        ar_full_next;
  logic        ar_ready;
  logic        r_take;
  logic        r_valid;
  logic [31:0] r_data;

  assign aw_take = s_awvalid && aw_ready;
  assign w_take = s_wvalid && w_ready;
  assign b_take = b_valid && s_bready;
  assign ar_take = s_arvalid && ar_ready;
  assign r_take = r_valid && s_rready;

  // READY FLOPS
  // Each ready is a flop loaded with the next empty state of its holding
  // register. It is cleared by reset, so it is low in the release cycle too,
  // and no path runs from rst_n to the ports.
  assign aw_full_next = (aw_full || aw_take) && !b_take;
  assign w_full_next = (w_full || w_take) && !b_take;
  assign ar_full_next = (ar_full || ar_take) && !r_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      ar_ready <= 1'b0;
    end else begin
      aw_ready <= !aw_full_next;
      w_ready  <= !w_full_next;
      ar_ready <= !ar_full_next;
    end
  end

  // WRITE CHANNELS
  assign s_awready = aw_ready;
  assign s_wready  = w_ready;
  assign s_bvalid  = b_valid;
  assign s_bresp   = pln_pkg::AXI_RESP_OKAY;
  assign wr_valid  = aw_full && w_full && !b_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      aw_full <= aw_full_next;
      w_full  <= w_full_next;
      if (b_take) b_valid <= 1'b0;
      else if (wr_valid && wr_ready) b_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) wr_addr <= s_awaddr[AddrW-1:2];
    if (w_take) begin
      wr_data <= s_wdata;
      wr_strb <= s_wstrb;
    end
  end

  // READ CHANNELS
  assign s_arready = ar_ready;
  assign s_rvalid  = r_valid;
  assign s_rdata   = r_data;
  assign s_rresp   = pln_pkg::AXI_RESP_OKAY;
  assign rd_valid  = ar_full && !r_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      ar_full <= ar_full_next;
      if (r_take) r_valid <= 1'b0;
      else if (rd_valid && rd_ready) r_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) rd_addr <= s_araddr[AddrW-1:2];
    if (rd_valid && rd_ready) r_data <= rd_data;
  end

endmodule
