// Handshake rules of pln_axil_slave on both sides.
module pln_axil_slave_chk #(
    parameter int unsigned AddrW = 14
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_awvalid,
    input logic             s_awready,
    input logic [AddrW-1:0] s_awaddr,
    input logic             s_wvalid,
    input logic             s_wready,
    input logic [     31:0] s_wdata,
    input logic [      3:0] s_wstrb,
    input logic             s_bvalid,
    input logic             s_bready,
    input logic [      1:0] s_bresp,
    input logic             s_arvalid,
    input logic             s_arready,
    input logic [AddrW-1:0] s_araddr,
    input logic             s_rvalid,
    input logic             s_rready,
    input logic [     31:0] s_rdata,
    input logic [      1:0] s_rresp,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [AddrW-1:2] wr_addr,
    input logic [     31:0] wr_data,
    input logic [      3:0] wr_strb,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [AddrW-1:2] rd_addr
);

  default clocking cb @(posedge clk);
  endclocking

  // OPEN REQUESTS
  logic aw_open;
  logic w_open;
  logic ar_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (s_awvalid && s_awready) aw_open <= 1'b1;
      if (s_wvalid && s_wready) w_open <= 1'b1;
      if (s_arvalid && s_arready) ar_open <= 1'b1;
      if (s_bvalid && s_bready) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
      if (s_rvalid && s_rready) ar_open <= 1'b0;
    end
  end

  // RESET
  // The readies are flops, so they fall at the first edge that samples rst_n
  // low and stay low up to the edge after rst_n rises.
  a_no_ready_in_reset :
  assert property (!rst_n |=> !s_awready && !s_wready && !s_arready);
  a_no_ready_after_reset :
  assert property (!rst_n ##1 rst_n |-> !s_awready && !s_wready && !s_arready);

  // MASTER SIDE
  a_aw_hold :
  assert property (disable iff (!rst_n) s_awvalid && !s_awready |=> s_awvalid && $stable(s_awaddr));
  a_w_hold :
  assert property (disable iff (!rst_n) s_wvalid && !s_wready |=> s_wvalid && $stable(
      {s_wdata, s_wstrb}
  ));
  a_ar_hold :
  assert property (disable iff (!rst_n) s_arvalid && !s_arready |=> s_arvalid && $stable(s_araddr));

  // RESPONSES
  a_b_hold :
  assert property (disable iff (!rst_n) s_bvalid && !s_bready |=> s_bvalid);
  a_r_hold :
  assert property (disable iff (!rst_n) s_rvalid && !s_rready |=> s_rvalid && $stable(s_rdata));
  a_bresp_okay :
  assert property (disable iff (!rst_n) s_bvalid |-> s_bresp == 2'b00);
  a_rresp_okay :
  assert property (disable iff (!rst_n) s_rvalid |-> s_rresp == 2'b00);

  // ONE AT A TIME
  a_one_write :
  assert property (disable iff (!rst_n) s_bvalid |-> !s_awready && !s_wready);
  a_one_read :
  assert property (disable iff (!rst_n) s_rvalid |-> !s_arready);
  a_aw_once :
  assert property (disable iff (!rst_n) aw_open |-> !s_awready);
  a_w_once :
  assert property (disable iff (!rst_n) w_open |-> !s_wready);
  a_ar_once :
  assert property (disable iff (!rst_n) ar_open |-> !s_arready);
  a_b_after_write :
  assert property (disable iff (!rst_n) s_bvalid |-> aw_open && w_open);
  a_r_after_read :
  assert property (disable iff (!rst_n) s_rvalid |-> ar_open);

  // DECODER SIDE
  a_wr_hold :
  assert property (disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid && $stable(
      {wr_addr, wr_data, wr_strb}
  ));
  a_rd_hold :
  assert property (disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid && $stable(rd_addr));
  a_wr_open :
  assert property (disable iff (!rst_n) wr_valid |-> aw_open && w_open && !s_bvalid);
  a_rd_open :
  assert property (disable iff (!rst_n) rd_valid |-> ar_open && !s_rvalid);

endmodule

bind pln_axil_slave pln_axil_slave_chk #(.AddrW(AddrW)) u_pln_axil_slave_chk (.*);
