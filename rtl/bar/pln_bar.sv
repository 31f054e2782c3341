// BAR0 register file, doorbell decoder and MSI-X window bridge on an AXI4-Lite slave.
module pln_bar
  import pln_pkg::*;
#(
    parameter int unsigned NumIoq = 64
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_bar_awvalid,
    output logic                   s_bar_awready,
    input  logic            [13:0] s_bar_awaddr,
    input  logic                   s_bar_wvalid,
    output logic                   s_bar_wready,
    input  logic            [31:0] s_bar_wdata,
    input  logic            [ 3:0] s_bar_wstrb,
    output logic                   s_bar_bvalid,
    input  logic                   s_bar_bready,
    output logic            [ 1:0] s_bar_bresp,
    input  logic                   s_bar_arvalid,
    output logic                   s_bar_arready,
    input  logic            [13:0] s_bar_araddr,
    output logic                   s_bar_rvalid,
    input  logic                   s_bar_rready,
    output logic            [31:0] s_bar_rdata,
    output logic            [ 1:0] s_bar_rresp,
           pln_bar_if.bar          bar_if,
           pln_queue_if.bar        queue_if,
           pln_intr_if.bar         intr_if
);

  // Doorbell ids 0 to 127 are decoded, which must cover every queue.
  if (NumIoq > 127) begin : g_too_many_queues
    $error("pln_bar decodes doorbells of queues 0 to 127 only");
  end

  // REGISTER OFFSETS
  localparam logic [11:0] OffCapLow = 12'h000;
  localparam logic [11:0] OffCapHigh = 12'h004;
  localparam logic [11:0] OffVs = 12'h008;
  localparam logic [11:0] OffCc = 12'h014;
  localparam logic [11:0] OffCsts = 12'h01C;
  localparam logic [11:0] OffAqa = 12'h024;
  localparam logic [11:0] OffAsqLow = 12'h028;
  localparam logic [11:0] OffAsqHigh = 12'h02C;
  localparam logic [11:0] OffAcqLow = 12'h030;
  localparam logic [11:0] OffAcqHigh = 12'h034;

  // CAP: MQES 0FFFh, CQR, AMS 01b, TO 14h, CSS 01h, page sizes 4 KiB only
  localparam logic [31:0] CapLow = 32'h1403_0FFF;
  localparam logic [31:0] CapHigh = 32'h0000_0020;
  localparam logic [31:0] VsValue = 32'h0001_0300;

  // Bits [11:0] of ASQ and ACQ are reserved.
  localparam logic [31:0] QueueBaseMask = 32'hFFFF_F000;

  typedef enum logic [1:0] {
    AREA_REG,
    AREA_DB,
    AREA_NONE,
    AREA_WIN
  } area_e;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_DB,
    WR_WIN
  } wr_state_e;

  logic             wr_valid;
  logic             wr_ready;
  logic      [13:2] wr_addr;
  logic      [31:0] wr_data;
  logic      [ 3:0] wr_strb;
  wr_state_e        wr_state;
  logic             rd_valid;
  logic             rd_ready;
  logic      [13:2] rd_addr;
  logic      [31:0] rd_data;
  area_e            rd_area;
  logic             rd_win_wait;

  logic      [31:0] cc_reg;
  logic      [31:0] aqa_reg;
  logic      [31:0] asq_low;
  logic      [31:0] asq_high;
  logic      [31:0] acq_low;
  logic      [31:0] acq_high;

  logic             win_busy;
  logic             win_is_write;
  logic             win_last_write;
  logic             win_fire;
  logic      [12:2] win_addr;
  logic             wr_wants_win;
  logic             rd_wants_win;

  logic             wr_start;
  area_e            wr_area;
  logic             wr_db;
  logic             wr_win;
  logic      [31:0] byte_mask;
  logic      [31:0] reg_rdata;

  function automatic area_e area_of(input logic [13:10] addr);
    if (addr[13]) return AREA_WIN;
    if (!addr[12]) return AREA_REG;
    if (addr[11:10] == 2'b00) return AREA_DB;
    return AREA_NONE;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // AXI4-LITE SLAVE
  pln_axil_slave #(
      .AddrW(14)
  ) u_slave (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_awvalid(s_bar_awvalid),
      .s_awready(s_bar_awready),
      .s_awaddr (s_bar_awaddr),
      .s_wvalid (s_bar_wvalid),
      .s_wready (s_bar_wready),
      .s_wdata  (s_bar_wdata),
      .s_wstrb  (s_bar_wstrb),
      .s_bvalid (s_bar_bvalid),
      .s_bready (s_bar_bready),
      .s_bresp  (s_bar_bresp),
      .s_arvalid(s_bar_arvalid),
      .s_arready(s_bar_arready),
      .s_araddr (s_bar_araddr),
      .s_rvalid (s_bar_rvalid),
      .s_rready (s_bar_rready),
      .s_rdata  (s_bar_rdata),
      .s_rresp  (s_bar_rresp),
      .wr_valid (wr_valid),
      .wr_ready (wr_ready),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .wr_strb  (wr_strb),
      .rd_valid (rd_valid),
      .rd_ready (rd_ready),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data)
  );

  // WRITES
  // Register writes are answered at once, doorbells and window writes once
  // their request is taken.
  assign wr_start  = (wr_state == WR_IDLE) && wr_valid;
  assign wr_area   = area_of(wr_addr[13:10]);
  assign wr_db     = (wr_area == AREA_DB) && (wr_strb == 4'hF);
  assign wr_win    = (wr_area == AREA_WIN);
  assign byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  always_comb begin
    case (wr_state)
      WR_IDLE: wr_ready = !wr_db && !wr_win;
      WR_DB:   wr_ready = queue_if.db_ready;
      WR_WIN:  wr_ready = win_fire && win_is_write;
      default: wr_ready = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state <= WR_IDLE;
    end else begin
      case (wr_state)
        WR_IDLE: begin
          if (wr_start) begin
            if (wr_db) wr_state <= WR_DB;
            else if (wr_win) wr_state <= WR_WIN;
          end
        end
        WR_DB: begin
          if (queue_if.db_ready) wr_state <= WR_IDLE;
        end
        WR_WIN: begin
          if (win_fire && win_is_write) wr_state <= WR_IDLE;
        end
        default: wr_state <= WR_IDLE;
      endcase
    end
  end

  // CONTROLLER REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cc_reg   <= '0;
      aqa_reg  <= '0;
      asq_low  <= '0;
      asq_high <= '0;
      acq_low  <= '0;
      acq_high <= '0;
    end else if (wr_start && wr_area == AREA_REG) begin
      case ({
        wr_addr[11:2], 2'b00
      })
        OffCc: cc_reg <= merge(cc_reg, wr_data, byte_mask);
        OffAqa: aqa_reg <= merge(aqa_reg, wr_data, byte_mask);
        OffAsqLow: asq_low <= merge(asq_low, wr_data, byte_mask & QueueBaseMask);
        OffAsqHigh: asq_high <= merge(asq_high, wr_data, byte_mask);
        OffAcqLow: acq_low <= merge(acq_low, wr_data, byte_mask & QueueBaseMask);
        OffAcqHigh: acq_high <= merge(acq_high, wr_data, byte_mask);
        default: ;
      endcase
    end
  end

  assign bar_if.cc = '{
          iocqes: cc_reg[23:20],
          iosqes: cc_reg[19:16],
          shn: cc_reg[15:14],
          ams: cc_reg[13:11],
          mps: cc_reg[10:7],
          css: cc_reg[6:4],
          en: cc_reg[0]
      };
  assign bar_if.aqa_asqs = aqa_reg[11:0];
  assign bar_if.aqa_acqs = aqa_reg[27:16];
  assign bar_if.asq = {asq_high, asq_low};
  assign bar_if.acq = {acq_high, acq_low};

  // DOORBELLS
  assign queue_if.db_valid = (wr_state == WR_DB);
  assign queue_if.db_qid = wr_addr[9:3];
  assign queue_if.db_cq = wr_addr[2];
  assign queue_if.db_value = wr_data[15:0];

  // READS
  // Register reads are answered in the first cycle, window reads when the
  // read data comes back.
  assign rd_area = area_of(rd_addr[13:10]);
  assign rd_ready = (rd_area != AREA_WIN) || (rd_win_wait && intr_if.win_rvalid);
  assign rd_data = rd_win_wait ? intr_if.win_rdata : reg_rdata;

  always_comb begin
    reg_rdata = '0;
    if (rd_area == AREA_REG) begin
      case ({
        rd_addr[11:2], 2'b00
      })
        OffCapLow: reg_rdata = CapLow;
        OffCapHigh: reg_rdata = CapHigh;
        OffVs: reg_rdata = VsValue;
        OffCc: reg_rdata = cc_reg & 32'h00FF_FFF1;
        OffCsts: begin
          reg_rdata = {
            28'd0,
            bar_if.csts.shst_complete,
            bar_if.csts.shst_busy,
            bar_if.csts.cfs,
            bar_if.csts.rdy
          };
        end
        OffAqa: reg_rdata = aqa_reg & 32'h0FFF_0FFF;
        OffAsqLow: reg_rdata = asq_low;
        OffAsqHigh: reg_rdata = asq_high;
        OffAcqLow: reg_rdata = acq_low;
        OffAcqHigh: reg_rdata = acq_high;
        default: reg_rdata = '0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rd_win_wait <= 1'b0;
    else if (win_fire && !win_is_write) rd_win_wait <= 1'b1;
    else if (intr_if.win_rvalid) rd_win_wait <= 1'b0;
  end

  // MSI-X WINDOW
  // Reads and writes share one request channel. The side that did not go last
  // wins a tie, and a presented request is held until it is taken.
  assign wr_wants_win = (wr_state == WR_WIN);
  assign rd_wants_win = rd_valid && (rd_area == AREA_WIN) && !rd_win_wait;
  assign win_fire = intr_if.win_valid && intr_if.win_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_busy       <= 1'b0;
      win_is_write   <= 1'b0;
      win_last_write <= 1'b0;
    end else if (win_busy) begin
      if (intr_if.win_ready) win_busy <= 1'b0;
    end else if (wr_wants_win && (!rd_wants_win || !win_last_write)) begin
      win_busy       <= 1'b1;
      win_is_write   <= 1'b1;
      win_last_write <= 1'b1;
    end else if (rd_wants_win) begin
      win_busy       <= 1'b1;
      win_is_write   <= 1'b0;
      win_last_write <= 1'b0;
    end
  end

  // The address is copied when the request is granted, so the window decode
  // starts from a flop and not from the read or write select. Both holding
  // registers of the slave keep their address until the request is answered.
  always_ff @(posedge clk) begin
    if (!win_busy) begin
      if (wr_wants_win && (!rd_wants_win || !win_last_write)) win_addr <= wr_addr[12:2];
      else if (rd_wants_win) win_addr <= rd_addr[12:2];
    end
  end

  assign intr_if.win_valid = win_busy;
  assign intr_if.win_write = win_is_write;
  assign intr_if.win_addr  = {win_addr, 2'b00};
  assign intr_if.win_wdata = wr_data;
  assign intr_if.win_wstrb = win_is_write ? wr_strb : 4'h0;

endmodule
