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
    // Address bits [1:0] are ignored, because every access is a dword with strobes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [13:0] s_bar_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_bar_wvalid,
    output logic                   s_bar_wready,
    input  logic            [31:0] s_bar_wdata,
    input  logic            [ 3:0] s_bar_wstrb,
    output logic                   s_bar_bvalid,
    input  logic                   s_bar_bready,
    output logic            [ 1:0] s_bar_bresp,
    input  logic                   s_bar_arvalid,
    output logic                   s_bar_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [13:0] s_bar_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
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
    WR_WIN,
    WR_RESP
  } wr_state_e;

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_REG,
    RD_WIN,
    RD_WAIT,
    RD_RESP
  } rd_state_e;

  logic             aw_full;
  logic             aw_full_next;
  logic             aw_ready;
  logic      [13:2] aw_addr;
  logic             w_full;
  logic             w_full_next;
  logic             w_ready;
  logic      [31:0] w_data;
  logic      [ 3:0] w_strb;
  wr_state_e        wr_state;
  logic             ar_full;
  logic             ar_full_next;
  logic             ar_ready;
  logic      [13:2] ar_addr;
  rd_state_e        rd_state;
  logic      [31:0] rd_data;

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
  logic             wr_wants_win;
  logic             rd_wants_win;

  logic             wr_start;
  area_e            wr_area;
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

  // READY FLOPS
  // Each ready is a flop loaded with the next empty state of its holding
  // register. It is cleared by reset, so it is low in the release cycle too,
  // and no path runs from rst_n to the ports.
  assign aw_full_next = (aw_full || (s_bar_awvalid && s_bar_awready)) &&
      !(wr_state == WR_RESP && s_bar_bready);
  assign w_full_next = (w_full || (s_bar_wvalid && s_bar_wready)) &&
      !(wr_state == WR_RESP && s_bar_bready);
  assign ar_full_next = (ar_full || (s_bar_arvalid && s_bar_arready)) &&
      !(rd_state == RD_RESP && s_bar_rready);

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

  // WRITE ADDRESS AND DATA
  assign s_bar_awready = aw_ready;
  assign s_bar_wready  = w_ready;
  assign s_bar_bvalid  = (wr_state == WR_RESP);
  assign s_bar_bresp   = AXI_RESP_OKAY;

  assign wr_start      = (wr_state == WR_IDLE) && aw_full && w_full;
  assign wr_area       = area_of(aw_addr[13:10]);
  assign byte_mask     = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full  <= 1'b0;
      w_full   <= 1'b0;
      wr_state <= WR_IDLE;
    end else begin
      if (s_bar_awvalid && s_bar_awready) aw_full <= 1'b1;
      if (s_bar_wvalid && s_bar_wready) w_full <= 1'b1;

      case (wr_state)
        WR_IDLE: begin
          if (wr_start) begin
            if (wr_area == AREA_DB && w_strb == 4'hF) wr_state <= WR_DB;
            else if (wr_area == AREA_WIN) wr_state <= WR_WIN;
            else wr_state <= WR_RESP;
          end
        end
        WR_DB: begin
          if (queue_if.db_ready) wr_state <= WR_RESP;
        end
        WR_WIN: begin
          if (win_fire && win_is_write) wr_state <= WR_RESP;
        end
        WR_RESP: begin
          if (s_bar_bready) begin
            wr_state <= WR_IDLE;
            aw_full  <= 1'b0;
            w_full   <= 1'b0;
          end
        end
        default: wr_state <= WR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s_bar_awvalid && s_bar_awready) aw_addr <= s_bar_awaddr[13:2];
    if (s_bar_wvalid && s_bar_wready) begin
      w_data <= s_bar_wdata;
      w_strb <= s_bar_wstrb;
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
        aw_addr[11:2], 2'b00
      })
        OffCc: cc_reg <= merge(cc_reg, w_data, byte_mask);
        OffAqa: aqa_reg <= merge(aqa_reg, w_data, byte_mask);
        OffAsqLow: asq_low <= merge(asq_low, w_data, byte_mask & QueueBaseMask);
        OffAsqHigh: asq_high <= merge(asq_high, w_data, byte_mask);
        OffAcqLow: acq_low <= merge(acq_low, w_data, byte_mask & QueueBaseMask);
        OffAcqHigh: acq_high <= merge(acq_high, w_data, byte_mask);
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
  assign queue_if.db_qid = aw_addr[9:3];
  assign queue_if.db_cq = aw_addr[2];
  assign queue_if.db_value = w_data[15:0];

  // READS
  assign s_bar_arready = ar_ready;
  assign s_bar_rvalid = (rd_state == RD_RESP);
  assign s_bar_rdata = rd_data;
  assign s_bar_rresp = AXI_RESP_OKAY;

  always_comb begin
    reg_rdata = '0;
    if (area_of(ar_addr[13:10]) == AREA_REG) begin
      case ({
        ar_addr[11:2], 2'b00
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
    if (!rst_n) begin
      ar_full  <= 1'b0;
      rd_state <= RD_IDLE;
    end else begin
      case (rd_state)
        RD_IDLE: begin
          if (s_bar_arvalid && s_bar_arready) begin
            ar_full  <= 1'b1;
            rd_state <= (area_of(s_bar_araddr[13:10]) == AREA_WIN) ? RD_WIN : RD_REG;
          end
        end
        RD_REG:  rd_state <= RD_RESP;
        RD_WIN: begin
          if (win_fire && !win_is_write) rd_state <= RD_WAIT;
        end
        RD_WAIT: begin
          if (intr_if.win_rvalid) rd_state <= RD_RESP;
        end
        RD_RESP: begin
          if (s_bar_rready) begin
            rd_state <= RD_IDLE;
            ar_full  <= 1'b0;
          end
        end
        default: rd_state <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s_bar_arvalid && s_bar_arready) ar_addr <= s_bar_araddr[13:2];
    if (rd_state == RD_REG) rd_data <= reg_rdata;
    else if (rd_state == RD_WAIT && intr_if.win_rvalid) rd_data <= intr_if.win_rdata;
  end

  // MSI-X WINDOW
  // Reads and writes share one request channel. The side that did not go last
  // wins a tie, and a presented request is held until it is taken.
  assign wr_wants_win = (wr_state == WR_WIN);
  assign rd_wants_win = (rd_state == RD_WIN);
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

  assign intr_if.win_valid = win_busy;
  assign intr_if.win_write = win_is_write;
  assign intr_if.win_addr  = win_is_write ? {aw_addr[12:2], 2'b00} : {ar_addr[12:2], 2'b00};
  assign intr_if.win_wdata = w_data;
  assign intr_if.win_wstrb = win_is_write ? w_strb : 4'h0;

endmodule
