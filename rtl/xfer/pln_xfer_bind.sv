// Wait queue of dispatched I/O contexts and their binding to free DMA channels.
module pln_xfer_bind
  import pln_pkg::*;
#(
    parameter  int unsigned NumIoCtx = 256,
    localparam int unsigned EntW     = 20
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     init,
    input  logic                     halt,
    // DISPATCH
    input  logic                     cmd_valid,
    output logic                     cmd_ready,
    input  logic     [     CtxW-1:0] cmd_ctx,
    // MAILBOX JOB, bound ahead of the wait queue
    input  logic                     mjob_valid,
    output logic                     mjob_ready,
    input  logic     [     CtxW-1:0] mjob_ctx,
    input  logic                     mjob_to_host,
    input  logic     [         16:0] mjob_skip,
    input  logic     [         12:0] mjob_len,
    input  logic     [         17:0] mjob_buflen,
    // ENTRY READ
    output logic                     xrd_valid,
    input  logic                     xrd_ready,
    output logic     [     CtxW-1:0] xrd_ctx,
    input  logic                     xrd_rvalid,
    // Only the fields of a data command are taken from the entry.
    // verilator lint_off UNUSEDSIGNAL
    input  sqe_t                     xrd_sqe,
    // verilator lint_on UNUSEDSIGNAL
    input  ns_fmt_t  [    MaxNs-1:0] ns_fmt,
    // CHANNEL LOAD
    input  logic     [  NumChan-1:0] busy,
    output logic     [  NumChan-1:0] load,
    output logic     [     CtxW-1:0] ld_ctx,
    output logic                     ld_write,
    output logic     [     BlkW-1:0] ld_nblk,
    output ns_fmt_t                  ld_fmt,
    output pi_op_e                   ld_op,
    output pi_tags_t                 ld_tags,
    output logic     [BlkPagesW-1:0] ld_pages,
    output logic     [    AddrW-1:0] ld_prp1,
    output logic     [    AddrW-1:0] ld_prp2,
    output logic     [    AddrW-1:0] ld_mptr,
    output logic     [          1:0] ld_psdt,
    output logic     [     EntW-1:0] ld_entries,
    output logic     [     LenW-1:0] ld_prp_bytes,
    output logic     [          6:0] ld_meta_bytes,
    output logic                     ld_mbox,
    output logic     [         16:0] ld_skip,
    output logic                     idle
);

  localparam int unsigned TotW = 30;
  localparam int unsigned MetaProdW = BlkW + 1 + 5;

  typedef enum logic [3:0] {
    B_IDLE,
    B_REQ,
    B_WAIT,
    B_DERIVE,
    B_SIZE,
    B_META,
    B_SUM,
    B_PAGES,
    B_LOAD
  } bind_state_e;

  bind_state_e                 state;
  logic                        q_valid;
  logic                        q_pop;
  logic        [     CtxW-1:0] q_ctx;
  logic                        free_any;
  logic        [  NumChan-1:0] free_one;
  logic        [          7:0] opc;
  logic        [     BlkW-1:0] nlb;
  logic        [          3:0] prinfo;  // PRACT, then PRCHK
  logic        [         31:0] cdw14;
  logic        [         31:0] cdw15;
  logic        [    AddrW-1:0] dptr1;
  logic        [    AddrW-1:0] dptr2;
  logic        [    AddrW-1:0] mptr;
  logic        [          1:0] psdt;
  ns_fmt_t                     fmt;
  logic                        mbox;  // the bind in progress is a mailbox job

  // DERIVED FIELDS
  logic                        pi_on;
  logic                        pract;
  logic                        host_meta;
  logic        [          6:0] ms_host;
  logic        [         12:0] data_bytes;
  logic        [         12:0] host_bytes;
  logic        [         12:0] media_bytes;
  logic        [         12:0] stage_bytes;
  logic                        is_write;
  pi_op_e                      op_next;
  logic        [       BlkW:0] nblocks;
  logic        [          6:2] ext_meta;  // host metadata bytes in the PRP stream
  logic        [     TotW-1:0] data_total;
  logic        [     TotW-1:0] meta_total;
  logic        [MetaProdW-1:0] meta_low;
  logic        [MetaProdW-1:0] meta_high;
  logic        [     TotW-1:0] total;

  // WAIT QUEUE
  pln_fifo #(
      .Width(CtxW),
      .Depth(NumIoCtx)
  ) u_wait_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (cmd_valid),
      .in_ready (cmd_ready),
      .in_data  (cmd_ctx),
      .out_valid(q_valid),
      .out_ready(q_pop),
      .out_data (q_ctx),
      // The FIFO's unused outputs are left open.
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign free_any  = (busy != '1);
  assign free_one  = ~busy & (busy + 1'b1);
  assign q_pop      = (state == B_LOAD) && !mbox;
  assign mjob_ready = (state == B_LOAD) && mbox;
  assign load       = (state == B_LOAD) ? free_one : '0;
  assign xrd_valid  = (state == B_REQ);
  assign xrd_ctx    = mbox ? mjob_ctx : q_ctx;
  assign idle       = (state == B_IDLE) && ((!q_valid && !mjob_valid) || halt);

  // BINDING SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      state <= B_IDLE;
    end else begin
      unique case (state)
        B_IDLE:   if ((q_valid || mjob_valid) && free_any && !halt) state <= B_REQ;
        B_REQ:    if (xrd_ready) state <= B_WAIT;
        B_WAIT:   if (xrd_rvalid) state <= B_DERIVE;
        B_DERIVE: state <= B_SIZE;
        B_SIZE:   state <= B_META;
        B_META:   state <= B_SUM;
        B_SUM:    state <= B_PAGES;
        B_PAGES:  state <= B_LOAD;
        B_LOAD:   state <= B_IDLE;
        default:  state <= B_IDLE;
      endcase
    end
  end

  // A mailbox job goes ahead of the wait queue. Its fields stay presented
  // until the load takes it.
  always_ff @(posedge clk) begin
    if (!rst_n || init) mbox <= 1'b0;
    else if (state == B_IDLE) mbox <= mjob_valid;
  end

  // ENTRY AND FORMAT
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      opc   <= '0;
      nlb    <= '0;
      prinfo <= '0;
      cdw14 <= '0;
      cdw15 <= '0;
      dptr1 <= '0;
      dptr2 <= '0;
      mptr  <= '0;
      psdt  <= '0;
      fmt   <= '0;
    end else if (state == B_WAIT && xrd_rvalid) begin
      opc   <= xrd_sqe.opc;
      nlb    <= xrd_sqe.cdw12[BlkW-1:0];
      prinfo <= xrd_sqe.cdw12[29:26];
      cdw14 <= xrd_sqe.cdw14;
      cdw15 <= xrd_sqe.cdw15;
      dptr1 <= xrd_sqe.dptr1;
      dptr2 <= xrd_sqe.dptr2;
      mptr  <= xrd_sqe.mptr;
      psdt  <= xrd_sqe.psdt;
      fmt   <= ns_fmt[xrd_sqe.nsid[NsW-1:0]-1'b1];
    end
  end

  // PROTECTION AND SIZES
  assign is_write = (opc == OPC_NVM_WRITE) || (opc == OPC_NVM_COMPARE);
  assign pi_on = (fmt.pit != 2'd0) && (fmt.ms != '0);
  assign pract = prinfo[3];

  always_comb begin
    op_next = PI_OP_NONE;
    if (pi_on) begin
      if (!pract) op_next = PI_OP_CHECK;
      else if (is_write) op_next = (fmt.ms == 7'd8) ? PI_OP_INSERT : PI_OP_OVWR;
      else op_next = (fmt.ms == 7'd8) ? PI_OP_STRIP : PI_OP_CHECK;
    end
  end

  assign host_meta   = (op_next != PI_OP_INSERT) && (op_next != PI_OP_STRIP);
  assign ms_host     = host_meta ? fmt.ms : '0;
  assign data_bytes  = blk_data_bytes(fmt.lba4k);
  assign host_bytes  = data_bytes + 13'(ms_host);
  assign media_bytes = data_bytes + 13'(fmt.ms);
  assign stage_bytes = is_write ? host_bytes : media_bytes;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      ld_ctx        <= '0;
      ld_write      <= 1'b0;
      ld_nblk       <= '0;
      ld_fmt        <= '0;
      ld_op         <= PI_OP_NONE;
      ld_tags       <= '0;
      ld_pages      <= '0;
      ld_prp1       <= '0;
      ld_prp2       <= '0;
      ld_mptr       <= '0;
      ld_psdt       <= '0;
      ld_prp_bytes  <= '0;
      ld_meta_bytes <= '0;
      nblocks       <= '0;
      ext_meta      <= '0;
      ld_mbox       <= 1'b0;
      ld_skip       <= '0;
    end else if (state == B_DERIVE && mbox) begin
      // A mailbox block is the byte range of the job, with no protection
      // information and no staging reservation.
      ld_ctx        <= mjob_ctx;
      ld_write      <= !mjob_to_host;
      ld_nblk       <= '0;
      ld_fmt        <= '0;
      ld_op         <= PI_OP_NONE;
      ld_tags       <= '0;
      ld_pages      <= '0;
      ld_prp1       <= dptr1;
      ld_prp2       <= dptr2;
      ld_mptr       <= '0;
      ld_psdt       <= psdt;
      ld_prp_bytes  <= mjob_len;
      ld_meta_bytes <= '0;
      nblocks       <= '0;
      ext_meta      <= '0;
      ld_mbox       <= 1'b1;
      ld_skip       <= mjob_skip;
    end else if (state == B_DERIVE) begin
      ld_ctx        <= q_ctx;
      ld_write      <= is_write;
      ld_nblk       <= nlb;
      ld_fmt        <= fmt;
      ld_op         <= op_next;
      ld_tags.prchk <= pi_on ? prinfo[2:0] : 3'b000;
      ld_tags.ilbrt <= cdw14;
      ld_tags.lbat  <= cdw15[15:0];
      ld_tags.lbatm <= cdw15[31:16];
      ld_pages      <= BlkPagesW'((stage_bytes + 13'd255) >> 8);
      ld_prp1       <= dptr1;
      ld_prp2       <= dptr2;
      ld_mptr       <= mptr;
      ld_psdt       <= psdt;
      ld_prp_bytes  <= (fmt.ext || !host_meta) ? host_bytes : data_bytes;
      ld_meta_bytes <= (fmt.ext || !host_meta) ? 7'd0 : ms_host;
      nblocks       <= (BlkW + 1)'(nlb) + 1'b1;
      ext_meta      <= fmt.ext ? ms_host[6:2] : '0;
      ld_mbox       <= 1'b0;
      ld_skip       <= '0;
    end
  end

  // PRP PAGE COUNT
  // The metadata product is split in two partial products with a cycle of
  // their own, and the sum and the page count take one cycle each.
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      data_total <= '0;
      meta_low   <= '0;
      meta_high  <= '0;
      meta_total <= '0;
      total      <= '0;
      ld_entries <= '0;
    end else begin
      if (state == B_SIZE) begin
        if (ld_mbox) data_total <= TotW'(mjob_buflen);
        else data_total <= ld_fmt.lba4k ? (TotW'(nblocks) << 12) : (TotW'(nblocks) << 9);
        meta_low   <= MetaProdW'(nblocks) * MetaProdW'(ext_meta[3:2]);
        meta_high  <= MetaProdW'(nblocks) * MetaProdW'(ext_meta[6:4]);
      end
      if (state == B_META) begin
        meta_total <= TotW'({meta_low, 2'b00}) + TotW'({meta_high, 4'b0000});
      end
      if (state == B_SUM) total <= data_total + meta_total + TotW'(ld_prp1[11:0]);
      if (state == B_PAGES) begin
        ld_entries <= EntW'(total[TotW-1:12]) - EntW'(total[11:0] == '0);
      end
    end
  end

endmodule
