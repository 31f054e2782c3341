// Read request arbitration and the split of client requests into AXI reads.
module pln_dma_rd_issue
  import pln_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              init,
    input  logic              halt,
    input  logic [       2:0] cfg_mrrs,
    // FETCH READS
    input  logic              frd_valid,
    output logic              frd_ready,
    input  logic [ AddrW-1:0] frd_addr,
    input  logic [  LenW-1:0] frd_bytes,
    input  logic [  QidW-1:0] frd_sqid,
    input  logic [       1:0] frd_tag,
    // DATA AND LIST READS
    input  logic              xrd_valid,
    output logic              xrd_ready,
    input  logic              xrd_list,
    input  logic [ AddrW-1:0] xrd_addr,
    input  logic [  LenW-1:0] xrd_bytes,
    input  logic [  CtxW-1:0] xrd_ctx,
    input  logic [ ChanW-1:0] xrd_chan,
    input  logic              xrd_blk_last,
    // TRACKER ENTRY
    output logic              alloc_valid,
    input  logic              alloc_ready,
    output logic [AxiIdW-1:0] alloc_id,
    output logic [ ChanW-1:0] alloc_sub,
    output logic [       3:0] alloc_lo,
    output logic [       3:0] alloc_hi,
    output logic              alloc_req_last,
    output logic              alloc_blk_last,
    output logic              alloc_cancel,
    // AR CHANNEL
    output logic              ar_valid,
    input  logic              ar_ready,
    output logic [AxiIdW-1:0] ar_id,
    output logic [ AddrW-1:0] ar_addr,
    output logic [       7:0] ar_len,
    output logic              idle
);

  localparam int unsigned PageNumW = AddrW - 12;
  localparam int unsigned PageLowW = PageNumW / 2;
  localparam int unsigned PosW = 13;
  localparam int unsigned ArW = AxiIdW + AddrW + 8;

  // ARBITRATION
  logic [         1:0] arb_req;
  logic [         1:0] arb_gnt;
  logic                arb_idx;
  logic                arb_any;
  logic                load;
  logic                engine_free;
  logic [   AddrW-1:0] sel_addr;
  logic [    LenW-1:0] sel_bytes;
  logic [  AxiIdW-1:0] sel_id;
  logic [   ChanW-1:0] sel_sub;
  logic                sel_blk_last;

  // SPLIT ENGINE
  logic                mrrs_small;
  logic                busy;
  logic [PageNumW-1:0] page;
  logic [PageNumW-1:0] page_inc;
  logic [  PageLowW:0] page_low_inc;  // low half plus one, with its carry
  logic [  PageLowW:0] frd_low_inc;
  logic [  PageLowW:0] xrd_low_inc;
  logic [    PosW-1:0] pos;
  logic [    PosW-1:0] end_pos;
  logic [  AxiIdW-1:0] id;
  logic [   ChanW-1:0] sub;
  logic                blk_last;
  logic [      PosW:0] boundary;
  logic [    PosW-1:0] chunk_end;
  logic [         3:0] len_beats;
  logic                chunk_last;
  logic                last_small;  // the next chunk ends the request at a 128-byte limit
  logic                last_large;  // the same at a 256-byte limit
  logic                frd_last_small;
  logic                frd_last_large;
  logic                xrd_last_small;
  logic                xrd_last_large;
  logic                next_last_small;
  logic                next_last_large;
  logic                issue;

  // AR SLICE
  logic                ar_in_ready;
  logic [     ArW-1:0] ar_in;
  logic [     ArW-1:0] ar_out;

  // REQUEST ARBITRATION
  assign arb_req = {xrd_valid, frd_valid} & {2{!halt && !init}};
  assign engine_free = !busy || (issue && chunk_last);
  assign load = arb_any && engine_free;
  assign frd_ready = arb_gnt[0] && engine_free;
  assign xrd_ready = arb_gnt[1] && engine_free;

  pln_rr_arb #(
      .Num(2)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (arb_req),
      .take     (load),
      .gnt      (arb_gnt),
      .gnt_idx  (arb_idx),
      .gnt_valid(arb_any)
  );

  always_comb begin
    if (arb_idx) begin
      sel_addr     = xrd_addr;
      sel_bytes    = xrd_bytes;
      sel_sub      = xrd_chan;
      sel_blk_last = xrd_blk_last && !xrd_list;
      if (xrd_list) sel_id = {AXI_CLS_LIST, AxiIdxW'(xrd_chan)};
      else sel_id = {AXI_CLS_DATA, xrd_ctx};
    end else begin
      sel_addr     = frd_addr;
      sel_bytes    = frd_bytes;
      sel_sub      = ChanW'(frd_tag);
      sel_blk_last = 1'b0;
      sel_id       = {AXI_CLS_FETCH, AxiIdxW'(frd_sqid)};
    end
  end

  // READ SIZE LIMIT
  // The MRRS decode is registered so the port stays off the split path.
  always_ff @(posedge clk) begin
    if (!rst_n) mrrs_small <= 1'b1;
    else mrrs_small <= (cfg_mrrs == 3'd0);
  end

  // The fetch address settles late, so each low half is stepped as two
  // quarters side by side, and the carry of the lower quarter selects the
  // upper one.
  localparam int unsigned QuarterW = PageLowW / 2;

  function automatic logic [PageLowW:0] low_inc(input logic [PageLowW-1:0] low);
    logic [QuarterW:0] lower;
    logic [PageLowW-QuarterW:0] upper;
    lower = {1'b0, low[QuarterW-1:0]} + 1'b1;
    upper = {1'b0, low[PageLowW-1:QuarterW]} + 1'b1;
    return lower[QuarterW] ? {upper, lower[QuarterW-1:0]} :
        {1'b0, low[PageLowW-1:QuarterW], lower[QuarterW-1:0]};
  endfunction

  // CHUNK
  // Positions count bytes from the start of the request's first page. A fetch
  // that runs into the next page sets bit 12 and takes page_inc, which is
  // valid one cycle after the load and so before any chunk can need it. The
  // increment is split in halves: the low half is added at the load and the
  // high half takes its carry in the next cycle. Both clients' low halves are
  // incremented ahead of the arbitration.
  assign frd_low_inc = low_inc(frd_addr[12+:PageLowW]);
  assign xrd_low_inc = low_inc(xrd_addr[12+:PageLowW]);

  always_comb begin
    if (mrrs_small) boundary = {({1'b0, pos[PosW-1:7]} + 7'd1), 7'd0};
    else boundary = {({1'b0, pos[PosW-1:8]} + 6'd1), 8'd0};
  end

  assign chunk_last = mrrs_small ? last_small : last_large;
  assign chunk_end = chunk_last ? end_pos : boundary[PosW-1:0];
  assign len_beats = 4'((chunk_end[7:0] - 8'd1) >> 4) - pos[7:4];

  // LAST CHUNK
  // Whether the next chunk ends the request is registered for both limits,
  // so frd_ready and xrd_ready do not wait for the position compare. At the
  // load it comes from each client ahead of the arbitration, and at an issue
  // from the boundary that becomes the new position.
  assign frd_last_small = (PosW'(frd_addr[6:0]) + frd_bytes) <= 13'd128;
  assign frd_last_large = (PosW'(frd_addr[7:0]) + frd_bytes) <= 13'd256;
  assign xrd_last_small = (PosW'(xrd_addr[6:0]) + xrd_bytes) <= 13'd128;
  assign xrd_last_large = (PosW'(xrd_addr[7:0]) + xrd_bytes) <= 13'd256;
  assign next_last_small = ({2'b0, end_pos} <= {({1'b0, boundary[PosW:7]} + 8'd1), 7'd0});
  assign next_last_large = ({2'b0, end_pos} <= {({1'b0, boundary[PosW:8]} + 7'd1), 8'd0});

  always_ff @(posedge clk) begin
    if (load) begin
      last_small <= arb_idx ? xrd_last_small : frd_last_small;
      last_large <= arb_idx ? xrd_last_large : frd_last_large;
    end else if (issue) begin
      last_small <= next_last_small;
      last_large <= next_last_large;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      busy <= 1'b0;
    end else if (load) begin
      busy <= 1'b1;
    end else if (halt || (issue && chunk_last)) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    page_inc <= {
      page[PageNumW-1:PageLowW] + (PageNumW - PageLowW)'(page_low_inc[PageLowW]),
      page_low_inc[PageLowW-1:0]
    };
    if (load) begin
      page         <= sel_addr[AddrW-1:12];
      page_low_inc <= arb_idx ? xrd_low_inc : frd_low_inc;
      pos          <= {1'b0, sel_addr[11:0]};
      end_pos      <= {1'b0, sel_addr[11:0]} + sel_bytes;
      id           <= sel_id;
      sub          <= sel_sub;
      blk_last     <= sel_blk_last;
    end else if (issue) begin
      pos <= chunk_end;
    end
  end

  // TRACKER ENTRY
  assign alloc_valid = busy && !halt && ar_in_ready;
  assign issue = alloc_valid && alloc_ready;
  assign alloc_id = id;
  assign alloc_sub = sub;
  assign alloc_lo = pos[3:0];
  assign alloc_hi = chunk_end[3:0];
  assign alloc_req_last = chunk_last;
  assign alloc_blk_last = blk_last && chunk_last;

  // AR SLICE
  assign ar_in = {id, (pos[12] ? page_inc : page), pos[11:0], 4'd0, len_beats};
  assign {ar_id, ar_addr, ar_len} = ar_out;

  // A read dropped from the slice under halt is the youngest tracker entry,
  // which the tracker then frees.
  pln_dma_slice #(
      .Width(ArW)
  ) u_ar_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (init),
      .halt      (halt),
      .in_valid  (issue),
      .in_ready  (ar_in_ready),
      .in_data   (ar_in),
      .out_valid (ar_valid),
      .out_ready (ar_ready),
      .out_data  (ar_out),
      .spare_drop(alloc_cancel)
  );

  assign idle = !busy && !ar_valid;

endmodule
