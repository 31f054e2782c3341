// Error log: a ring of 16 error information entries, their count and the firmware read port.
module pln_err_log
  import pln_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // COMMAND ERRORS (pln_cpl)
    input  logic               cmd_valid,
    input  logic    [QidW-1:0] cmd_sqid,
    input  logic    [    15:0] cmd_cid,
    input  status_t            cmd_status,
    input  logic               cmd_phase,
    // INVALID DOORBELLS (pln_queue)
    input  logic               db_valid,
    input  logic               db_value,
    input  logic               db_cq,
    input  logic    [QidW-1:0] db_qid,
    // FIRMWARE READS
    input  logic               rd_valid,
    input  logic    [     7:0] rd_addr,
    output logic               rvalid,
    output logic    [    31:0] rdata,
    output logic    [    31:0] count
);

  localparam int unsigned Entries = 16;

  typedef struct packed {
    logic [31:0]     count;
    logic            doorbell;
    logic [QidW-1:0] qid;       // SQID of the command, or the doorbell's queue
    logic [15:0]     cid;
    status_t         status;
    logic            phase;
    logic            db_cq;
    logic            db_value;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef struct packed {
    logic            value;
    logic            cq;
    logic [QidW-1:0] qid;
  } dbev_t;

  // DOORBELL EVENTS
  // Command errors have no back pressure, so a doorbell entry that meets one
  // waits here for a free write cycle.
  logic        db_out_valid;
  logic        db_take;
  dbev_t       db_in;
  dbev_t       db_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        db_in_ready;  // checker only
  logic  [1:0] db_count;  // checker only
  /* verilator lint_on UNUSEDSIGNAL */

  assign db_in = '{value: db_value, cq: db_cq, qid: db_qid};

  pln_fifo #(
      .Width($bits(dbev_t)),
      .Depth(2)
  ) u_db_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (db_valid),
      .in_ready (db_in_ready),
      .in_data  (db_in),
      .out_valid(db_out_valid),
      .out_ready(db_take),
      .out_data (db_out),
      .count    (db_count)
  );

  assign db_take = db_out_valid && !cmd_valid;

  // ENTRY WRITE
  logic                 wr_en;
  logic   [       31:0] count_next;
  logic   [        3:0] wr_slot;
  entry_t               wr_entry;
  logic   [Entries-1:0] written;

  // The count skips 0, which marks an empty log.
  assign count_next = (count == '1) ? 32'd1 : count + 32'd1;
  assign wr_en = cmd_valid || db_take;
  assign wr_slot = count_next[3:0] - 4'd1;

  always_comb begin
    wr_entry       = '0;
    wr_entry.count = count_next;
    if (cmd_valid) begin
      wr_entry.qid    = cmd_sqid;
      wr_entry.cid    = cmd_cid;
      wr_entry.status = cmd_status;
      wr_entry.phase  = cmd_phase;
    end else begin
      wr_entry.doorbell = 1'b1;
      wr_entry.qid      = db_out.qid;
      wr_entry.db_cq    = db_out.cq;
      wr_entry.db_value = db_out.value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count   <= '0;
      written <= '0;
    end else if (wr_en) begin
      count            <= count_next;
      written[wr_slot] <= 1'b1;
    end
  end

  // LOG RAM
  entry_t rd_entry;

  pln_ram_1r1w #(
      .Depth(Entries),
      .Width(EntryW)
  ) u_log_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_addr[7:4]),
      .rd_data(rd_entry),
      .wr_en  (wr_en),
      .wr_addr(wr_slot),
      .wr_mask('1),
      .wr_data(wr_entry)
  );

  // DWORD BUILD
  // Only the fields that vary are stored, and the rest of the 64-byte entry is built here.
  logic        rd_q;
  logic [ 3:0] rd_dword;
  logic        rd_written;
  logic [15:0] sqid_field;
  logic [15:0] cid_field;
  logic [15:0] status_field;
  logic [31:0] dword;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_q   <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      rd_q   <= rd_valid;
      rvalid <= rd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_dword   <= rd_addr[3:0];
      rd_written <= written[rd_addr[7:4]];
    end
  end

  assign sqid_field = rd_entry.doorbell ? 16'hFFFF : 16'(rd_entry.qid);
  assign cid_field = rd_entry.doorbell ? 16'hFFFF : rd_entry.cid;
  assign status_field = rd_entry.doorbell ? 16'h0000 : {
    rd_entry.status.dnr,
    rd_entry.status.more,
    2'b00,
    rd_entry.status.sct,
    rd_entry.status.sc,
    rd_entry.phase
  };

  always_comb begin
    dword = '0;
    case (rd_dword)
      4'd0: dword = rd_entry.count;
      4'd2: dword = {cid_field, sqid_field};
      4'd3: dword = {16'hFFFF, status_field};
      4'd8: begin
        if (rd_entry.doorbell)
          dword = {14'd0, rd_entry.db_value, rd_entry.db_cq, 16'(rd_entry.qid)};
      end
      default: dword = '0;
    endcase
    if (!rd_written) dword = '0;
  end

  always_ff @(posedge clk) begin
    if (rd_q) rdata <= dword;
  end

endmodule
