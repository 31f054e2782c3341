// Firmware mailbox: AXI4-Lite register slave, namespace table and forwarded command completion.
module pln_mbox
  import pln_pkg::*;
#(
    parameter int unsigned NumNs  = 16,
    parameter int unsigned NumIoq = 64,  // reported in MB_CFG
    parameter int unsigned NumVec = 65   // reported in MB_CFG
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    s_fw_awvalid,
    output logic                    s_fw_awready,
    input  logic             [13:0] s_fw_awaddr,
    input  logic                    s_fw_wvalid,
    output logic                    s_fw_wready,
    input  logic             [31:0] s_fw_wdata,
    input  logic             [ 3:0] s_fw_wstrb,
    output logic                    s_fw_bvalid,
    input  logic                    s_fw_bready,
    output logic             [ 1:0] s_fw_bresp,
    input  logic                    s_fw_arvalid,
    output logic                    s_fw_arready,
    input  logic             [13:0] s_fw_araddr,
    output logic                    s_fw_rvalid,
    input  logic                    s_fw_rready,
    output logic             [31:0] s_fw_rdata,
    output logic             [ 1:0] s_fw_rresp,
    output logic                    fw_irq,
           pln_ctrl_if.mbox         ctrl_if,
           pln_mbox_if.mbox         mbox_if,
           pln_ctx_if.mbox          ctx_if,
           pln_cpl_if.mbox          cpl_if,
           pln_stage_if.mbox        stage_if,
           pln_err_if.mbox          err_if
);

  localparam logic [31:0] MbId = 32'h504C_4E01;
  localparam logic [13:0] RegId = 14'h000;
  localparam logic [13:0] RegCfg = 14'h004;
  localparam logic [5:0] NsPage = 6'h01;  // 0x100 to 0x1FF
  localparam logic [1:0] NsSzeLow = 2'd0;
  localparam logic [1:0] NsSzeHigh = 2'd1;
  localparam logic [1:0] NsFmt = 2'd2;
  localparam int unsigned NsIdxW = (NumNs > 1) ? $clog2(NumNs) : 1;

  // UNBUILT SERVICES
  // The mailbox data window, entry reads, the firmware interrupt and the
  // controller state are for the forwarded command queue, which is not built.
  // verilator lint_off UNUSEDSIGNAL
  logic        mb_ready;
  logic        mb_rvalid;
  logic [31:0] mb_rdata;
  logic        mrd_ready;
  logic        mrd_rvalid;
  sqe_t        mrd_sqe;
  logic        run;
  logic        halt;
  // verilator lint_on UNUSEDSIGNAL

  assign mb_ready          = stage_if.mb_ready;
  assign mb_rvalid         = stage_if.mb_rvalid;
  assign mb_rdata          = stage_if.mb_rdata;
  assign mrd_ready         = ctx_if.mrd_ready;
  assign mrd_rvalid        = ctx_if.mrd_rvalid;
  assign mrd_sqe           = ctx_if.mrd_sqe;
  assign run               = ctrl_if.run;
  assign halt              = ctrl_if.halt;

  assign stage_if.mb_valid = 1'b0;
  assign stage_if.mb_write = 1'b0;
  assign stage_if.mb_addr  = '0;
  assign stage_if.mb_wdata = '0;
  assign ctx_if.mrd_valid  = 1'b0;
  assign ctx_if.mrd_ctx    = '0;
  assign fw_irq            = 1'b0;

  // AXI4-LITE SLAVE
  logic        wr_go;
  logic [13:2] wr_addr;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  logic [13:2] rd_addr;
  logic [31:0] rd_value;
  logic        log_ready;  // an error log read has its answer
  logic        rd_go;

  pln_axil_slave #(
      .AddrW(14)
  ) u_slave (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_awvalid(s_fw_awvalid),
      .s_awready(s_fw_awready),
      .s_awaddr (s_fw_awaddr),
      .s_wvalid (s_fw_wvalid),
      .s_wready (s_fw_wready),
      .s_wdata  (s_fw_wdata),
      .s_wstrb  (s_fw_wstrb),
      .s_bvalid (s_fw_bvalid),
      .s_bready (s_fw_bready),
      .s_bresp  (s_fw_bresp),
      .s_arvalid(s_fw_arvalid),
      .s_arready(s_fw_arready),
      .s_araddr (s_fw_araddr),
      .s_rvalid (s_fw_rvalid),
      .s_rready (s_fw_rready),
      .s_rdata  (s_fw_rdata),
      .s_rresp  (s_fw_rresp),
      .wr_valid (wr_go),
      .wr_ready (err_if.fw_ev_ready),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .wr_strb  (wr_strb),
      .rd_valid (rd_go),
      .rd_ready (log_ready),
      .rd_addr  (rd_addr),
      .rd_data  (rd_value)
  );

  // NAMESPACE TABLE
  logic [ NumNs-1:0][63:0] nsze;
  logic [ NumNs-1:0][31:0] fmt_reg;
  logic [      31:0]       wr_mask;
  logic [      31:0]       fmt_old;
  logic [      31:0]       fmt_new;
  logic [       6:0]       ms_new;
  logic                    fmt_ok;
  logic                    wr_ns;
  logic [NsIdxW-1:0]       wr_idx;

  localparam logic [31:0] FmtBits = 32'h000F_7F03;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) wr_mask[8*b+:8] = {8{wr_strb[b]}};
  end

  assign wr_ns = (wr_addr[13:8] == NsPage) && (32'(wr_addr[7:4]) < NumNs);
  assign wr_idx = NsIdxW'(wr_addr[7:4]);
  assign fmt_old = fmt_reg[wr_idx];
  assign fmt_new = ((fmt_old & ~wr_mask) | (wr_data & wr_mask)) & FmtBits;
  assign ms_new = fmt_new[14:8];

  // Metadata must be 0 or 8 to 64 bytes in steps of 4, and PI needs at least 8 bytes.
  assign fmt_ok  = ((ms_new == '0) || ((ms_new >= 7'd8) && (ms_new <= 7'd64) && (ms_new[1:0] == 2'b00)))
                 && ((fmt_new[18:17] == 2'b00) || (ms_new >= 7'd8));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nsze    <= '0;
      fmt_reg <= '0;
    end else if (wr_go && wr_ns) begin
      case (wr_addr[3:2])
        NsSzeLow:  nsze[wr_idx][31:0] <= (nsze[wr_idx][31:0] & ~wr_mask) | (wr_data & wr_mask);
        NsSzeHigh: nsze[wr_idx][63:32] <= (nsze[wr_idx][63:32] & ~wr_mask) | (wr_data & wr_mask);
        NsFmt: begin
          if (fmt_ok) fmt_reg[wr_idx] <= fmt_new;
        end
        default:   ;
      endcase
    end
  end

  always_comb begin
    mbox_if.ns_fmt = '0;
    for (int unsigned n = 0; n < NumNs; n++) begin
      mbox_if.ns_fmt[n] = '{
          active: fmt_reg[n][0],
          nsze: nsze[n],
          lba4k: fmt_reg[n][1],
          ms: fmt_reg[n][14:8],
          ext: fmt_reg[n][16],
          pit: fmt_reg[n][18:17],
          pi_first: fmt_reg[n][19]
      };
    end
  end

  // ERROR UNIT REGISTERS
  localparam logic [13:0] RegAerEvent = 14'h200;
  localparam logic [13:0] RegAerUnmask = 14'h204;
  localparam logic [13:0] RegErrorCount = 14'h208;
  localparam logic [3:0] LogPage = 4'h1;  // 0x400 to 0x7FF

  logic rd_log;
  logic log_wait;

  assign err_if.fw_ev_valid     = wr_go && (wr_addr == RegAerEvent[13:2]);
  assign err_if.fw_ev_dw0       = wr_data;
  assign err_if.fw_unmask_valid = wr_go && (wr_addr == RegAerUnmask[13:2]);
  assign err_if.fw_unmask_type  = wr_data[2:0];

  // An error log read is sent once and the slave waits for its answer.
  assign rd_log                 = (rd_addr[13:10] == LogPage);
  assign err_if.fw_log_rd_valid = rd_go && rd_log && !log_wait;
  assign err_if.fw_log_rd_addr  = rd_addr[9:2];
  assign log_ready              = !rd_log || err_if.fw_log_rvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_wait <= 1'b0;
    end else if (err_if.fw_log_rvalid) begin
      log_wait <= 1'b0;
    end else if (err_if.fw_log_rd_valid) begin
      log_wait <= 1'b1;
    end
  end

  // REGISTER READS
  logic              rd_ns;
  logic [NsIdxW-1:0] rd_idx;

  assign rd_ns  = (rd_addr[13:8] == NsPage) && (32'(rd_addr[7:4]) < NumNs);
  assign rd_idx = NsIdxW'(rd_addr[7:4]);

  always_comb begin
    rd_value = '0;
    if (rd_addr == RegId[13:2]) begin
      rd_value = MbId;
    end else if (rd_addr == RegCfg[13:2]) begin
      rd_value = {8'd0, 8'(NumVec), 8'(NumNs), 8'(NumIoq)};
    end else if (rd_addr == RegErrorCount[13:2]) begin
      rd_value = err_if.log_count;
    end else if (rd_log) begin
      rd_value = err_if.fw_log_rdata;
    end else if (rd_ns) begin
      case (rd_addr[3:2])
        NsSzeLow:  rd_value = nsze[rd_idx][31:0];
        NsSzeHigh: rd_value = nsze[rd_idx][63:32];
        NsFmt:     rd_value = fmt_reg[rd_idx];
        default:   rd_value = '0;
      endcase
    end
  end

  // FORWARDED COMMANDS
  // Until the firmware queue is built, every forwarded command completes at
  // once with Invalid Command Opcode.
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [QidW-1:0] sqid;
    logic [15:0]     cid;
  } fwd_t;

  fwd_t fwd_in;
  fwd_t fwd_out;

  assign fwd_in = '{ctx: mbox_if.fwd_ctx, sqid: mbox_if.fwd_sqid, cid: mbox_if.fwd_cid};

  pln_skid #(
      .Width($bits(fwd_t))
  ) u_fwd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (ctrl_if.init_req),
      .in_valid (mbox_if.fwd_valid),
      .in_ready (mbox_if.fwd_ready),
      .in_data  (fwd_in),
      .out_valid(cpl_if.mbx_valid),
      .out_ready(cpl_if.mbx_ready),
      .out_data (fwd_out)
  );

  assign cpl_if.mbx_req = '{
          ctx: fwd_out.ctx,
          sqid: fwd_out.sqid,
          cid: fwd_out.cid,
          status: ST_INVALID_OPCODE,
          dw0: 32'd0
      };

  // Forwarded commands complete at once, so nothing is left to drop until the forward queue exists.
  assign ctrl_if.fw_reset_ack = 1'b1;

endmodule
