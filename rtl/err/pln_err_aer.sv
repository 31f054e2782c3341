// Outstanding Asynchronous Event Requests, pending events and the per-type event mask.
module pln_err_aer
  import pln_pkg::*;
#(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clr,
    input  logic              hold,          // report nothing, events stay pending
    // REQUESTS
    input  logic              req_valid,
    input  logic [  CtxW-1:0] req_ctx,
    input  logic [      15:0] req_cid,
    output logic              full,
    output logic [CountW-1:0] count,
    // EVENTS
    input  logic              db_valid,
    input  logic              db_value,
    input  logic              fw_valid,
    // Only the type, information and log page of an injected event are kept.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [      31:0] fw_dw0,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              unmask_valid,
    input  logic [       2:0] unmask_type,
    // REPORT
    output logic              rep_valid,
    input  logic              rep_take,
    output logic [  CtxW-1:0] rep_ctx,
    output logic [      15:0] rep_cid,
    output logic [      31:0] rep_dw0
);

  localparam int unsigned Types = 8;
  localparam logic [7:0] LogErrorInfo = 8'h01;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [15:0]     cid;
  } req_t;

  typedef struct packed {
    logic [7:0] info;
    logic [7:0] page;
  } event_t;

  // OUTSTANDING REQUESTS
  req_t req_in;
  req_t req_head;
  logic req_any;
  /* verilator lint_off UNUSEDSIGNAL */
  logic req_ready;  // checker only
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_in = '{ctx: req_ctx, cid: req_cid};
  assign full   = (count == CountW'(Depth));

  pln_fifo #(
      .Width($bits(req_t)),
      .Depth(Depth)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .in_valid (req_valid),
      .in_ready (req_ready),
      .in_data  (req_in),
      .out_valid(req_any),
      .out_ready(rep_take),
      .out_data (req_head),
      .count    (count)
  );

  // PENDING EVENTS AND MASK
  logic   [Types-1:0] pending;
  logic   [Types-1:0] masked;
  event_t [Types-1:0] detail;
  logic   [Types-1:0] ready_types;
  logic   [Types-1:0] pick;
  logic   [      2:0] pick_type;
  logic   [Types-1:0] left;  // pending after this cycle's report
  logic   [      2:0] fw_type;

  assign ready_types = pending & ~masked;
  assign pick = ready_types & (~ready_types + 1'b1);
  assign fw_type = fw_dw0[2:0];

  always_comb begin
    pick_type = '0;
    for (int unsigned t = 0; t < Types; t++) begin
      if (pick[t]) pick_type = 3'(t);
    end
  end

  assign rep_valid = !hold && req_any && (ready_types != '0);
  assign rep_ctx = req_head.ctx;
  assign rep_cid = req_head.cid;
  assign rep_dw0 = {8'd0, detail[pick_type].page, detail[pick_type].info, 5'd0, pick_type};

  assign left = pending & ~(rep_take ? pick : '0);

  // A doorbell event comes first when both arrive in one cycle, and an event
  // finding its type already pending is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      pending <= '0;
      masked  <= '0;
    end else begin
      pending <= left;
      if (db_valid && !left[0]) pending[0] <= 1'b1;
      if (fw_valid && !left[fw_type] && !(db_valid && (fw_type == 3'd0))) begin
        pending[fw_type] <= 1'b1;
      end
      if (unmask_valid) masked[unmask_type] <= 1'b0;
      if (rep_take) masked[pick_type] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fw_valid && !left[fw_type]) begin
      detail[fw_type] <= '{info: fw_dw0[15:8], page: fw_dw0[23:16]};
    end
    if (db_valid && !left[0]) detail[0] <= '{info: {7'd0, db_value}, page: LogErrorInfo};
  end

endmodule
