// MSI-X unit: vector table and PBA window, pending events and message writes.
module pln_intr
  import pln_pkg::*;
#(
    parameter int unsigned NumVec   = 65,
    parameter int unsigned CoalTick = 53300  // cycles in 100 us
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          cfg_msix_en,
    input  logic                          cfg_msix_fmask,
    output logic                          m_msix_awvalid,
    input  logic                          m_msix_awready,
    output logic              [AddrW-1:0] m_msix_awaddr,
    output logic                          m_msix_wvalid,
    input  logic                          m_msix_wready,
    output logic              [     31:0] m_msix_wdata,
    output logic              [      3:0] m_msix_wstrb,
    input  logic                          m_msix_bvalid,
    output logic                          m_msix_bready,
    input  logic              [      1:0] m_msix_bresp,
           pln_ctrl_if.intr               ctrl_if,
           pln_intr_if.intr               intr_if,
           pln_decode_if.intr             decode_if
);

  localparam int unsigned VW = (NumVec > 1) ? $clog2(NumVec) : 1;
  localparam int unsigned EntryW = 96;  // address low, address high, data
  localparam int unsigned VecRows = 1 << VW;
  localparam int unsigned PbaWords = (NumVec + 31) / 32;
  localparam int unsigned PadVec = PbaWords * 32;
  localparam logic [12:0] TableBytes = 13'(16 * NumVec);
  localparam logic [12:0] PbaBase = 13'h1000;
  localparam int unsigned PbaWordW = (PbaWords > 1) ? $clog2(PbaWords) : 1;

  logic clear;
  assign clear = ctrl_if.init_req;

  localparam int unsigned TickW = (CoalTick > 1) ? $clog2(CoalTick) : 1;

  // MESSAGE RESPONSE
  // A failed message write has no status to go to, so its response code is dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] bresp;
  // verilator lint_on UNUSEDSIGNAL
  assign bresp = m_msix_bresp;

  // TABLE INIT
  // The table is PCI function state, so only rst_n clears it and a controller reset keeps it.
  logic          walk_active;
  logic [VW-1:0] walk_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b1;
      walk_idx    <= '0;
    end else if (walk_active) begin
      walk_idx <= walk_idx + 1'b1;
      if (walk_idx == VW'(NumVec - 1)) walk_active <= 1'b0;
    end
  end

  // WINDOW DECODE
  logic          win_fire;
  logic          win_busy;
  logic          win_rd_fire;
  logic          win_tbl_rd;  // a window read of a table entry
  logic          win_wr_fire;
  logic          win_table;
  logic          win_pba;
  logic [VW-1:0] win_vec;
  logic [   1:0] win_dword;

  assign win_table = intr_if.win_addr < TableBytes;
  assign win_pba = (intr_if.win_addr >= PbaBase) && (intr_if.win_addr[11:2] < 10'(PbaWords));
  assign win_vec = VW'(intr_if.win_addr[12:4]);
  assign win_dword = intr_if.win_addr[3:2];
  assign intr_if.win_ready = !walk_active && !win_busy;
  assign win_fire = intr_if.win_valid && intr_if.win_ready;
  assign win_rd_fire = win_fire && !intr_if.win_write;
  assign win_tbl_rd = win_rd_fire && win_table;
  assign win_wr_fire = win_fire && intr_if.win_write;

  // TABLE WRITE
  logic [EntryW-1:0] tbl_wr_mask;
  logic [EntryW-1:0] tbl_wr_data;
  logic              tbl_wr_en;
  logic [    VW-1:0] tbl_wr_addr;
  logic [      31:0] byte_mask;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{intr_if.win_wstrb[b]}};
    // Message address bits 1:0 are kept at zero.
    if (win_dword == 2'd0) byte_mask[1:0] = 2'b00;
  end

  always_comb begin
    tbl_wr_en   = walk_active || (win_wr_fire && win_table && (win_dword != 2'd3));
    tbl_wr_addr = walk_active ? walk_idx : win_vec;
    tbl_wr_mask = '1;
    tbl_wr_data = '0;
    if (!walk_active) begin
      tbl_wr_mask = EntryW'(byte_mask) << {win_dword, 5'd0};
      tbl_wr_data = EntryW'(intr_if.win_wdata) << {win_dword, 5'd0};
    end
  end

  // VECTOR STATE
  logic [NumVec-1:0] vmask;
  logic [NumVec-1:0] vmask_next;
  logic [NumVec-1:0] pend;
  logic [NumVec-1:0] pend_set;
  logic [NumVec-1:0] pend_clr;
  logic [NumVec-1:0] coal_dis;
  logic              fn_open;

  // A vector index has spare codes, so per-vector bits are read through a
  // copy padded with zeros to a power of two.
  function automatic logic vec_bit(input logic [NumVec-1:0] bits, input logic [VW-1:0] vec);
    logic [VecRows-1:0] rows;
    rows = VecRows'(bits);
    return rows[vec];
  endfunction

  // The function mask and enable come from configuration space and are
  // registered before the pick. A message armed in the cycle they change still
  // sees the old value, and every later one sees the new value.
  always_ff @(posedge clk) begin
    if (!rst_n) fn_open <= 1'b0;
    else fn_open <= cfg_msix_en && !cfg_msix_fmask;
  end

  always_comb begin
    vmask_next = vmask;
    if (win_wr_fire && win_table && (win_dword == 2'd3) && intr_if.win_wstrb[0]) begin
      vmask_next[win_vec] = intr_if.win_wdata[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vmask <= '1;
    end else begin
      vmask <= vmask_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pend <= '0;
    end else begin
      pend <= (pend & ~pend_clr) | pend_set;
    end
  end

  // EVENTS
  logic [NumVec-1:0] ev_hit;
  logic [NumVec-1:0] ev_direct;
  logic [NumVec-1:0] ev_agg;

  assign intr_if.ev_ready = 1'b1;

  always_comb begin
    ev_hit = '0;
    for (int unsigned v = 0; v < NumVec; v++) begin
      if (intr_if.ev_valid && (intr_if.ev_vec == VecW'(v))) ev_hit[v] = 1'b1;
    end
  end

  // AGGREGATION
  // TIME of zero means no delay, so coalescing needs both fields non-zero.
  // Admin CQ events and vectors with CD set always go straight to pending.
  logic                   tick;
  logic [ TickW-1:0]      tick_count;
  logic                   coal_on;
  logic [       7:0]      time_last;
  logic [NumVec-1:0]      vec_coal;
  logic [NumVec-1:0]      agg_on;
  logic [NumVec-1:0]      agg_fire;
  logic [NumVec-1:0][7:0] agg_count;
  logic [NumVec-1:0][7:0] agg_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      tick       <= 1'b0;
    end else begin
      tick <= (tick_count == TickW'(CoalTick - 1));
      if (tick_count == TickW'(CoalTick - 1)) tick_count <= '0;
      else tick_count <= tick_count + 1'b1;
    end
  end

  assign coal_on   = (decode_if.coal_thr != '0) && (decode_if.coal_time != '0);
  assign time_last = decode_if.coal_time - 1'b1;
  assign vec_coal  = {NumVec{coal_on}} & ~coal_dis;
  assign ev_direct = ev_hit & ~(vec_coal & {NumVec{!intr_if.ev_admin}});
  assign ev_agg    = ev_hit & ~ev_direct;

  // The age is counted in whole ticks from the first held event, so the
  // delay is between TIME-1 and TIME periods of 100 us. Held events are let
  // go at once when coalescing is turned off for their vector.
  for (genvar v = 0; v < NumVec; v++) begin : g_agg
    assign agg_on[v] = (agg_count[v] != '0);
    assign agg_fire[v] = (ev_agg[v] && (agg_count[v] >= decode_if.coal_thr))
                       || (agg_on[v] && !vec_coal[v])
                       || (agg_on[v] && tick && (agg_age[v] >= time_last));

    always_ff @(posedge clk) begin
      if (!rst_n || clear) agg_count[v] <= '0;
      else if (agg_fire[v] || ev_direct[v]) agg_count[v] <= '0;
      else if (ev_agg[v]) agg_count[v] <= agg_count[v] + 1'b1;
    end

    // The age has no reset, which keeps rst_n out of its enable logic. It
    // is read only while events are held and is cleared while none are.
    always_ff @(posedge clk) begin
      if (agg_fire[v] || ev_direct[v] || !agg_on[v]) agg_age[v] <= '0;
      else if (tick) agg_age[v] <= agg_age[v] + 1'b1;
    end
  end


  // MESSAGE PICK
  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_ARM,
    SEND_BUS,
    SEND_RESP
  } send_e;

  send_e              send_state;
  logic  [NumVec-1:0] ready_vec;
  logic               offer_valid;
  logic  [    VW-1:0] offer_vec;
  logic               take;
  logic  [    VW-1:0] send_vec;
  logic               send_ok;

  assign ready_vec = pend & ~vmask & {NumVec{fn_open}};

  // The window has the RAM first, so a table write is never read stale.
  assign take = offer_valid && vec_bit(
      ready_vec, offer_vec
  ) && (send_state == SEND_IDLE) && !win_fire && !ctrl_if.halt;

  pln_group_pick #(
      .Num(NumVec)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (clear),
      .req        (ready_vec),
      .offer_valid(offer_valid),
      .offer_idx  (offer_vec),
      .take       (take)
  );

  // A message is started only when AWVALID rises. A mask written up to that
  // cycle still returns the event to its pending bit. The write in flight is
  // compared with send_vec rather than read back through vmask_next, which
  // keeps the window decode out of the vector select ahead of pend.
  logic send_mask_hit;
  logic send_masked;

  assign send_mask_hit = win_wr_fire && win_table && (win_dword == 2'd3) && intr_if.win_wstrb[0]
                       && (win_vec == send_vec);
  assign send_masked = send_mask_hit ? intr_if.win_wdata[0] : vec_bit(vmask, send_vec);
  assign send_ok = fn_open && !send_masked;

  always_comb begin
    pend_set = '0;
    pend_clr = '0;
    pend_set = ev_direct | agg_fire;
    if ((send_state == SEND_ARM) && !send_ok) pend_set[send_vec] = 1'b1;
    if (take) pend_clr[offer_vec] = 1'b1;
  end

  // TABLE RAM
  logic [EntryW-1:0] tbl_rd_data;

  pln_ram_1r1w #(
      .Depth(NumVec),
      .Width(EntryW)
  ) u_table_ram (
      .clk    (clk),
      .rd_en  (take || win_tbl_rd),
      .rd_addr(win_tbl_rd ? win_vec : offer_vec),
      .rd_data(tbl_rd_data),
      .wr_en  (tbl_wr_en),
      .wr_addr(tbl_wr_addr),
      .wr_mask(tbl_wr_mask),
      .wr_data(tbl_wr_data)
  );

  // MESSAGE WRITE
  logic aw_done;
  logic w_done;
  logic aw_fire;
  logic w_fire;

  assign aw_fire = m_msix_awvalid && m_msix_awready;
  assign w_fire  = m_msix_wvalid && m_msix_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_state <= SEND_IDLE;
      aw_done    <= 1'b0;
      w_done     <= 1'b0;
    end else begin
      unique case (send_state)
        SEND_IDLE: begin
          if (take) send_state <= SEND_ARM;
        end
        SEND_ARM: begin
          send_state <= send_ok ? SEND_BUS : SEND_IDLE;
          aw_done    <= 1'b0;
          w_done     <= 1'b0;
        end
        SEND_BUS: begin
          if (aw_fire) aw_done <= 1'b1;
          if (w_fire) w_done <= 1'b1;
          if ((aw_done || aw_fire) && (w_done || w_fire)) send_state <= SEND_RESP;
        end
        SEND_RESP: begin
          if (m_msix_bvalid) send_state <= SEND_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) send_vec <= offer_vec;
    if (send_state == SEND_ARM) begin
      m_msix_awaddr <= {tbl_rd_data[63:32], tbl_rd_data[31:2], 2'b00};
      m_msix_wdata  <= tbl_rd_data[95:64];
    end
  end

  assign m_msix_awvalid = (send_state == SEND_BUS) && !aw_done;
  assign m_msix_wvalid  = (send_state == SEND_BUS) && !w_done;
  assign m_msix_wstrb   = 4'b1111;
  assign m_msix_bready  = (send_state == SEND_RESP);

  // WINDOW READ
  typedef enum logic [1:0] {
    RD_ZERO,
    RD_TABLE,
    RD_PBA
  } rd_kind_e;

  rd_kind_e                      rd_kind;
  logic                          rd_pending;
  logic                          rd_out_valid;
  logic     [        31:0]       rd_out_data;
  logic     [      VW-1:0]       rd_vec;
  logic     [         1:0]       rd_dword;
  logic     [PbaWordW-1:0]       rd_word;
  logic     [  NumVec-1:0]       pba_bits;
  logic     [PbaWords-1:0][31:0] pba_view;
  logic     [  PadVec-1:0]       pba_flat;
  logic     [        31:0]       rd_value;
  logic     [         3:0][31:0] tbl_words;

  assign pba_bits = pend & (vmask | {NumVec{!fn_open}});  // pending and not deliverable now
  assign pba_flat = PadVec'(pba_bits);

  always_comb begin
    for (int unsigned w = 0; w < PbaWords; w++) pba_view[w] = pba_flat[32*w+:32];
  end
  assign win_busy = rd_pending || rd_out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending   <= 1'b0;
      rd_out_valid <= 1'b0;
      rd_kind      <= RD_ZERO;
    end else begin
      if (win_rd_fire) rd_kind <= win_table ? RD_TABLE : (win_pba ? RD_PBA : RD_ZERO);
      rd_pending   <= win_rd_fire;
      rd_out_valid <= rd_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (win_rd_fire) begin
      rd_vec   <= win_vec;
      rd_dword <= win_dword;
      rd_word  <= PbaWordW'(intr_if.win_addr[11:2]);
    end
  end

  assign tbl_words[0] = tbl_rd_data[31:0];
  assign tbl_words[1] = tbl_rd_data[63:32];
  assign tbl_words[2] = tbl_rd_data[95:64];
  assign tbl_words[3] = {31'd0, vec_bit(vmask, rd_vec)};

  always_comb begin
    rd_value = '0;
    if (rd_kind == RD_TABLE) begin
      rd_value = tbl_words[rd_dword];
    end else if (rd_kind == RD_PBA) begin
      for (int unsigned w = 0; w < PbaWords; w++) begin
        if (32'(rd_word) == w) rd_value = pba_view[w];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending) rd_out_data <= rd_value;
  end

  assign intr_if.win_rvalid = rd_out_valid;
  assign intr_if.win_rdata  = rd_out_data;

  // VECTOR CONFIGURATION
  logic ivc_rvalid;
  logic ivc_ok;
  logic ivc_cd;
  logic ivc_hit;

  assign intr_if.ivc_ready = 1'b1;
  assign ivc_hit = intr_if.ivc_vec < 16'(NumVec);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      coal_dis   <= '0;
      ivc_rvalid <= 1'b0;
    end else begin
      ivc_rvalid <= intr_if.ivc_valid;
      if (intr_if.ivc_valid && intr_if.ivc_write && ivc_hit) begin
        coal_dis[VW'(intr_if.ivc_vec)] <= intr_if.ivc_cd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intr_if.ivc_valid) begin
      ivc_ok <= ivc_hit;
      ivc_cd <= intr_if.ivc_write ? intr_if.ivc_cd : (ivc_hit && vec_bit(
          coal_dis, VW'(intr_if.ivc_vec)
      ));
    end
  end

  assign intr_if.ivc_rvalid = ivc_rvalid;
  assign intr_if.ivc_rsp_ok = ivc_ok;
  assign intr_if.ivc_rsp_cd = ivc_cd;

  // STATUS
  logic init_done;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      init_done <= 1'b0;
    end else begin
      init_done <= !walk_active;
    end
  end

  assign ctrl_if.intr_init_done = init_done;
  assign ctrl_if.intr_idle      = (send_state == SEND_IDLE);

endmodule
