// Mailbox transfer registers, start checks and the job handed to pln_xfer.
module pln_mbox_xfer
  import pln_pkg::*;
#(
    parameter int unsigned NumCtx = 264
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clr,
    // REGISTER WRITES
    input  logic                         wr_tag,
    input  logic                         wr_offset,
    input  logic                         wr_len,
    input  logic                         wr_buflen,
    input  logic            [      31:0] wr_data,
    input  logic            [      31:0] wr_mask,
    input  logic                         start,          // XFER_CTRL write
    input  logic                         start_to_host,
    // REGISTER VALUES
    output logic            [      31:0] tag_reg,
    output logic            [      31:0] offset_reg,
    output logic            [      31:0] len_reg,
    output logic            [      31:0] buflen_reg,
    output logic            [      31:0] status_reg,
    // CHECKS
    input  logic            [       7:0] epoch,
    input  logic                         accept_ok,      // ready and no reset started
    input  logic                         halt,
    input  logic            [NumCtx-1:0] held,
    output logic                         busy,
    output logic                         refused,        // pulse
    output logic                         ended,          // pulse
           pln_mbox_if.mbox              mbox_if
);

  localparam int unsigned CtxAddrW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam logic [31:0] TagBits = 32'h00FF_01FF;
  localparam logic [31:0] OffsetBits = 32'h0001_FFFF;
  localparam logic [31:0] LenBits = 32'h0000_1FFF;
  localparam logic [31:0] BufLenBits = 32'h0003_FFFF;
  localparam logic [17:0] MaxBuf = 18'd131072;

  logic [CtxW-1:0] tag;
  logic [     7:0] tag_epoch;
  logic [    16:0] offset;
  logic [    12:0] len;
  logic [    17:0] buflen;
  logic [    17:0] reach;
  logic            tag_held;
  logic            args_ok;
  logic            go;
  logic            job_pending;
  logic            to_host;
  logic            error;
  logic            was_refused;
  logic [CtxW-1:0] job_ctx;
  logic [    16:0] job_skip;
  logic [    12:0] job_len;
  logic [    17:0] job_buflen;

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_reg    <= '0;
      offset_reg <= '0;
      len_reg    <= '0;
      buflen_reg <= '0;
    end else begin
      if (wr_tag) tag_reg <= ((tag_reg & ~wr_mask) | (wr_data & wr_mask)) & TagBits;
      if (wr_offset) offset_reg <= ((offset_reg & ~wr_mask) | (wr_data & wr_mask)) & OffsetBits;
      if (wr_len) len_reg <= ((len_reg & ~wr_mask) | (wr_data & wr_mask)) & LenBits;
      if (wr_buflen) buflen_reg <= ((buflen_reg & ~wr_mask) | (wr_data & wr_mask)) & BufLenBits;
    end
  end

  assign tag = tag_reg[CtxW-1:0];
  assign tag_epoch = tag_reg[23:16];
  assign offset = offset_reg[16:0];
  assign len = len_reg[12:0];
  assign buflen = buflen_reg[17:0];

  // START CHECKS
  assign reach = 18'(offset) + 18'(len);
  assign tag_held = (32'(tag) < NumCtx) && held[CtxAddrW'(tag)];
  assign args_ok = (len >= 13'd4) && (len <= 13'd4096) && (len[1:0] == 2'b00) &&
      (offset[1:0] == 2'b00) && (buflen != '0) && (buflen <= MaxBuf) && (reach <= buflen);
  assign go = start && !busy && accept_ok && tag_held && (tag_epoch == epoch) && args_ok;
  assign refused = start && !go;

  // JOB STATE
  // A job that pln_xfer has not taken when halt rises is withdrawn, because
  // no channel is bound during a reset. A taken job reports its end, or is
  // ended by init_req once the reset has drained it. A result in the cycle
  // of init_req is ignored, so a job that the reset meets always ends with
  // ERROR set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      job_pending <= 1'b0;
      error       <= 1'b0;
      was_refused <= 1'b0;
      to_host     <= 1'b0;
    end else begin
      if (go) begin
        busy        <= 1'b1;
        job_pending <= 1'b1;
        error       <= 1'b0;
        was_refused <= 1'b0;
        to_host     <= start_to_host;
      end else if (refused) begin
        was_refused <= 1'b1;
      end

      if (job_pending && halt) begin
        busy        <= 1'b0;
        job_pending <= 1'b0;
        error       <= 1'b1;
      end else if (mbox_if.xjob_valid && mbox_if.xjob_ready) begin
        job_pending <= 1'b0;
      end

      if (clr && busy) begin
        busy  <= 1'b0;
        error <= 1'b1;
      end else if (mbox_if.xres_valid) begin
        busy  <= 1'b0;
        error <= mbox_if.xres_err;
      end
    end
  end

  // Later register writes must not change a running job.
  always_ff @(posedge clk) begin
    if (go) begin
      job_ctx    <= tag;
      job_skip   <= offset;
      job_len    <= len;
      job_buflen <= buflen;
    end
  end

  assign ended = (job_pending && halt) || mbox_if.xres_valid || (clr && busy && !job_pending);
  assign status_reg = {29'd0, was_refused, error, busy};

  // JOB
  assign mbox_if.xjob_valid = job_pending && !halt;
  assign mbox_if.xjob_ctx = job_ctx;
  assign mbox_if.xjob_to_host = to_host;
  assign mbox_if.xjob_skip = job_skip;
  assign mbox_if.xjob_len = job_len;
  assign mbox_if.xjob_buflen = job_buflen;

endmodule
