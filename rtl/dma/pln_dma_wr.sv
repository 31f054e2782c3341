// Write bursts: data and CQE arbitration, MPS split, AW issue and W realignment.
module pln_dma_wr
  import pln_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init,
    input  logic               halt,
    input  logic [        2:0] cfg_mps,
    // DATA WRITE REQUESTS
    input  logic               xwr_valid,
    output logic               xwr_ready,
    input  logic [  AddrW-1:0] xwr_addr,
    input  logic [   LenW-1:0] xwr_bytes,
    input  logic [   CtxW-1:0] xwr_ctx,
    input  logic [  ChanW-1:0] xwr_chan,
    input  logic               xwr_blk_last,
    input  logic               xwr_drop,
    // HOST STREAM
    input  logic               hw_valid,
    output logic               hw_ready,
    input  logic [  DataW-1:0] hw_data,
    // CQE WRITES
    input  logic               cwr_valid,
    output logic               cwr_ready,
    input  logic [  AddrW-1:0] cwr_addr,
    input  logic [   QidW-1:0] cwr_cqid,
    input  logic [  DataW-1:0] cwr_cqe,
    // RESPONSE TRACKING
    input  logic [NumChan-1:0] chan_space,
    input  logic               cqe_space,
    output logic               acc_valid,
    output logic [  ChanW-1:0] acc_chan,
    output logic [   CtxW-1:0] acc_ctx,
    output logic               push_valid,
    output logic [  ChanW-1:0] push_chan,
    output logic [        5:0] push_bursts,
    output logic               cqe_acc_valid,
    output logic [   QidW-1:0] cqe_acc_cqid,
    output logic               cqe_cancel,
    // AW AND W CHANNELS
    output logic               aw_valid,
    input  logic               aw_ready,
    output logic [ AxiIdW-1:0] aw_id,
    output logic [  AddrW-1:0] aw_addr,
    output logic [        7:0] aw_len,
    output logic               w_valid,
    input  logic               w_ready,
    output logic [  DataW-1:0] w_data,
    output logic [  StrbW-1:0] w_strb,
    output logic               w_last,
    output logic               idle
);

  localparam int unsigned PageNumW = AddrW - 12;
  localparam int unsigned PosW = 13;
  localparam int unsigned AwW = AxiIdW + AddrW + 8;
  localparam int unsigned DescW = 1 + 1 + DataW + 4 + 4 + 8 + 1;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned WW = DataW + StrbW + 1;
  localparam int unsigned Groups = StrbW / 4;

  // SPLIT ENGINE STATE
  logic                busy;
  logic [PageNumW-1:0] page;
  logic [    PosW-1:0] pos;
  logic [    PosW-1:0] end_pos;
  logic [    CtxW-1:0] ctx;
  logic [   ChanW-1:0] chan;
  logic                blk_last;
  logic                drop;  // no AW, W beats or B, the stream bytes are dropped
  logic [         5:0] bursts;
  logic [    PosW-1:0] mps_mask;
  logic [      PosW:0] boundary;
  logic                chunk_last;
  logic [    PosW-1:0] chunk_end;
  logic [         7:0] data_len;

  // AW ARBITRATION
  logic [         1:0] arb_req;
  logic [         1:0] arb_gnt;
  logic                arb_idx;
  logic                arb_any;
  logic                aw_in_ready;
  logic                desc_in_ready;
  logic                aw_ok;
  logic                issue;
  logic                issue_data;
  logic                issue_cqe;
  logic                load;
  logic [     AwW-1:0] aw_in;
  logic [     AwW-1:0] aw_out;
  logic [   DescW-1:0] desc_in;

  // XWR INTAKE
  assign load = xwr_valid && xwr_ready;
  assign xwr_ready = (!busy || (issue_data && chunk_last)) && chan_space[xwr_chan] && !halt && !init;
  assign acc_valid = load && !xwr_drop;
  assign acc_chan = xwr_chan;
  assign acc_ctx = xwr_ctx;

  // The MPS decode is registered so the port stays off the split path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mps_mask <= PosW'(127);
    end else begin
      unique case (cfg_mps)
        3'd0: mps_mask <= PosW'(127);
        3'd1: mps_mask <= PosW'(255);
        3'd2: mps_mask <= PosW'(511);
        3'd3: mps_mask <= PosW'(1023);
        3'd4: mps_mask <= PosW'(2047);
        default: mps_mask <= PosW'(4095);
      endcase
    end
  end

  assign boundary   = {1'b0, pos | mps_mask} + 1'b1;
  assign chunk_last = ({1'b0, end_pos} <= boundary);
  assign chunk_end  = chunk_last ? end_pos : boundary[PosW-1:0];
  assign data_len   = 8'((chunk_end[11:0] - 12'd1) >> 4) - pos[11:4];

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      busy <= 1'b0;
    end else if (load) begin
      busy <= 1'b1;
    end else if (halt || (issue_data && chunk_last)) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      page     <= xwr_addr[AddrW-1:12];
      pos      <= {1'b0, xwr_addr[11:0]};
      end_pos  <= {1'b0, xwr_addr[11:0]} + xwr_bytes;
      ctx      <= xwr_ctx;
      chan     <= xwr_chan;
      blk_last <= xwr_blk_last;
      drop     <= xwr_drop;
      bursts   <= '0;
    end else if (issue_data) begin
      pos    <= chunk_end;
      bursts <= bursts + 1'b1;
    end
  end

  assign push_valid = issue_data && chunk_last && !drop;
  assign push_chan = chan;
  assign push_bursts = bursts + 1'b1;

  // AW ISSUE
  // Data bursts and CQE writes take turns at burst boundaries.
  assign arb_req = {cwr_valid && cqe_space, busy} & {2{!halt && !init}};
  assign aw_ok = aw_in_ready && desc_in_ready;
  assign issue = arb_any && aw_ok;
  assign issue_data = issue && arb_gnt[0];
  assign issue_cqe = issue && arb_idx;
  assign cwr_ready = arb_gnt[1] && aw_ok;
  assign cqe_acc_valid = issue_cqe;
  assign cqe_acc_cqid = cwr_cqid;

  pln_rr_arb #(
      .Num(2)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (arb_req),
      .take     (issue),
      .gnt      (arb_gnt),
      .gnt_idx  (arb_idx),
      .gnt_valid(arb_any)
  );

  always_comb begin
    if (arb_idx) begin
      aw_in   = {AXI_CLS_CQE, AxiIdxW'(cwr_cqid), cwr_addr, 8'd0};
      desc_in = {1'b0, 1'b1, cwr_cqe, 4'd0, 4'd0, 8'd0, 1'b0};
    end else begin
      aw_in = {AXI_CLS_DATA, ctx, page, pos[11:0], data_len};
      desc_in = {drop, 1'b0, DataW'(0), pos[3:0], chunk_end[3:0], data_len, blk_last && chunk_last};
    end
  end

  logic aw_push;
  logic aw_drop;
  logic aw_last_cqe;  // the youngest AW in the slice is a CQE write
  logic aw_lost;  // an AW was dropped under halt, its descriptor is the youngest

  assign aw_push = issue && !(issue_data && drop);

  pln_dma_slice #(
      .Width(AwW)
  ) u_aw_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (init),
      .halt      (halt),
      .in_valid  (aw_push),
      .in_ready  (aw_in_ready),
      .in_data   (aw_in),
      .out_valid (aw_valid),
      .out_ready (aw_ready),
      .out_data  (aw_out),
      .spare_drop(aw_drop)
  );

  assign {aw_id, aw_addr, aw_len} = aw_out;

  // DROPPED AW
  // A CQE write dropped from the slice still ends with cdone, flagged as failed.
  always_ff @(posedge clk) begin
    if (aw_push) aw_last_cqe <= issue_cqe;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) aw_lost <= 1'b0;
    else if (aw_drop) aw_lost <= 1'b1;
  end

  assign cqe_cancel = aw_drop && aw_last_cqe;

  // BURST DESCRIPTORS
  logic             queue_valid;
  logic             queue_pop;
  logic [DescW-1:0] queue_out;
  logic             desc_valid;
  logic             desc_pop;
  logic [DescW-1:0] desc_out;
  logic             d_drop;
  logic             d_cqe;
  logic [DataW-1:0] d_data;
  // The first lane is taken from the FIFO as the head loads.
  // verilator lint_off UNUSEDSIGNAL
  logic [      3:0] d_lo;
  // verilator lint_on UNUSEDSIGNAL
  logic [      3:0] d_hend;
  logic [      7:0] d_len;
  logic             d_blk_end;

  // The occupancy is not needed, in_ready gates the issue.
  /* verilator lint_off PINCONNECTEMPTY */
  pln_fifo #(
      .Width(DescW),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (issue),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DESCRIPTOR HEAD
  // The W stage works from a register behind the FIFO, so the FIFO's read
  // multiplexer stays off the realignment path. The head is refilled in the
  // cycle it is used up, which keeps one beat a cycle across bursts.
  assign queue_pop = queue_valid && (!desc_valid || desc_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      desc_valid <= 1'b0;
    end else if (!desc_valid || desc_pop) begin
      desc_valid <= queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!desc_valid || desc_pop) desc_out <= queue_out;
  end

  assign {d_drop, d_cqe, d_data, d_lo, d_hend, d_len, d_blk_end} = desc_out;

  // AW CREDIT
  // A burst's W beats start only after its AW handshake.
  logic [2:0] aw_credit;
  logic       w_start;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      aw_credit <= '0;
    end else begin
      aw_credit <= aw_credit + 3'(aw_valid && aw_ready) - 3'(w_start);
    end
  end

  // W BEAT
  logic [      7:0] beat;
  logic             first;
  logic             last;
  logic [      3:0] lane_lo;
  logic [      4:0] lane_hi;
  logic             head_load;
  logic             next_last;
  logic [      3:0] next_lo;
  logic [      4:0] next_hi;
  logic [      3:0] q_lo;
  logic [      3:0] q_hend;
  logic [      7:0] q_len;
  logic [      3:0] sp_next;
  logic [      4:0] lane_count;  // lane_hi less lane_lo
  logic [      4:0] next_count;
  logic [      3:0] sp;  // stream lane of the next unused byte in cur
  logic             cur_valid;
  logic [DataW-1:0] cur;
  logic [      4:0] sum;
  logic             need_next;
  logic             data_ok;
  logic             may_start;
  logic             fire_data;
  logic             fire_dummy;
  logic             fire;
  logic             advance;  // a data beat moves the stream position
  logic             w_in_ready;
  logic             w_room;  // the beat can leave: W has room or the beat is dropped
  logic             blk_end;
  logic             pop_next;
  logic             cur_done;
  logic             refill;
  logic             broken;
  logic             lost_head;  // the head burst's AW was dropped

  assign sum = {1'b0, sp} + lane_count;
  assign need_next = (sum > 5'd16);
  assign blk_end = last && d_blk_end;

  assign data_ok = d_cqe || (cur_valid && (!need_next || hw_valid));
  assign may_start = desc_valid && (!first || d_drop || (aw_credit != '0));

  // Once the slice is empty, every AW before the dropped one has been taken,
  // so a burst still waiting for its credit is the dropped one. It leaves
  // without a beat.
  assign lost_head = aw_lost && desc_valid && first && !d_drop && (aw_credit == '0) && !aw_valid;
  assign w_room = w_in_ready || d_drop;

  // Under halt a started burst is completed with empty strobes when the
  // pipe has nothing to give, so that the write channel drains. After the
  // first such beat the stream position is lost, so every later data beat
  // until init is sent empty as well.
  assign fire_data = may_start && data_ok && (d_cqe || !broken) && w_room;
  assign fire_dummy = may_start && !d_cqe && (broken || (!data_ok && halt)) && w_room;
  assign fire = fire_data || fire_dummy;
  assign advance = fire_data && !d_cqe;
  assign w_start = fire && first && !d_drop;
  assign desc_pop = (fire && last) || lost_head;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      broken <= 1'b0;
    end else if (fire_dummy) begin
      broken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      beat <= '0;
    end else if (fire) begin
      beat <= last ? 8'd0 : beat + 1'b1;
    end
  end

  // NEXT BEAT FLAGS
  // The flags and lanes of the coming beat are registered beside beat, so the
  // realignment below starts from flops. A new head always starts at beat 0.
  assign head_load = !desc_valid || desc_pop;
  assign {q_lo, q_hend, q_len} = queue_out[16:1];

  always_comb begin
    next_last  = last;
    next_lo    = lane_lo;
    next_hi    = lane_hi;
    next_count = lane_count;
    if (head_load) begin
      next_last  = (q_len == 8'd0);
      next_lo    = q_lo;
      next_hi    = (next_last && (q_hend != 4'd0)) ? {1'b0, q_hend} : 5'd16;
      next_count = next_hi - {1'b0, q_lo};
    end else if (fire) begin
      next_last  = (beat + 1'b1 == d_len);
      next_lo    = 4'd0;
      next_hi    = (next_last && (d_hend != 4'd0)) ? {1'b0, d_hend} : 5'd16;
      next_count = next_hi;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) first <= 1'b1;
    else if (fire) first <= 1'b0;
    last       <= next_last;
    lane_lo    <= next_lo;
    lane_hi    <= next_hi;
    lane_count <= next_count;
  end

  // STREAM REALIGNMENT
  // The output lane h takes stream byte h + sp - lane_lo of the window
  // {next, cur}; when sp < lane_lo every byte comes from cur. The rotation
  // and the lanes taken from next are registered from the next sp and lane_lo.
  typedef struct packed {
    logic [3:0]       hi;     // one-hot, rotation by 4 lanes
    logic [3:0]       lo;     // one-hot, rotation by 1 lane
    logic [StrbW-1:0] lanes;  // lanes taken from hw_data
  } rotation_t;

  function automatic rotation_t rotation_of(input logic [3:0] position,
                                            input logic [3:0] first_lane);
    logic [3:0] shift;
    shift = position - first_lane;
    rotation_of.hi = 4'b1 << shift[3:2];
    rotation_of.lo = 4'b1 << shift[1:0];
    rotation_of.lanes = (position >= first_lane) ? ~(StrbW'('1) >> shift) : '0;
  endfunction

  logic      [       3:0]      sp_advanced;
  logic      [       3:0]      head_lo;
  rotation_t                   rotation_keep;
  rotation_t                   rotation_move;
  rotation_t                   rotation_next;
  logic      [Groups-1:0][3:0] hi_sel;  // one-hot, rotation by 4 lanes
  logic      [Groups-1:0][3:0] lo_sel;  // one-hot, rotation by 1 lane
  logic      [ StrbW-1:0]      next_lanes;  // lanes taken from hw_data
  logic      [ DataW-1:0]      mid_cur;
  logic      [ DataW-1:0]      mid_next;
  logic      [ DataW-1:0]      rot_cur;
  logic      [ DataW-1:0]      rot_next;
  logic      [ StrbW-1:0]      strb;
  logic      [ DataW-1:0]      aligned;
  logic      [    WW-1:0]      w_in;
  logic      [    WW-1:0]      w_out;

  // The next rotation is formed for both outcomes of a beat, sp held and sp
  // advanced, and the late fire only picks one, so the subtract and the lane
  // decode stay ahead of it. The registers hold while no beat fires, as sp
  // and lane_lo change only at a beat or a head load.
  assign sp_advanced = blk_end ? 4'd0 : sum[3:0];
  assign head_lo = (!desc_valid || last) ? q_lo : 4'd0;
  assign rotation_keep = rotation_of(sp, head_lo);
  assign rotation_move = rotation_of(sp_advanced, head_lo);

  always_comb begin
    rotation_next = {hi_sel[0], lo_sel[0], next_lanes};
    if (!desc_valid || fire) rotation_next = advance ? rotation_move : rotation_keep;
  end

  // The rotation is kept as one-hot selects of two rotators in a row, with
  // a copy for every four output lanes. A single 4-bit register drove over
  // 250 select pins and the buffer tree and decode behind it missed the clock.
  always_ff @(posedge clk) begin
    hi_sel     <= {Groups{rotation_next.hi}};
    lo_sel     <= {Groups{rotation_next.lo}};
    next_lanes <= rotation_next.lanes;
  end

  // ROTATORS
  always_comb begin
    mid_cur  = '0;
    mid_next = '0;
    for (int b = 0; b < StrbW; b++) begin
      for (int i = 0; i < 4; i++) begin
        mid_cur[b*8+:8] |= {8{hi_sel[b/4][i]}} & cur[((b+4*i)%StrbW)*8+:8];
        mid_next[b*8+:8] |= {8{hi_sel[b/4][i]}} & hw_data[((b+4*i)%StrbW)*8+:8];
      end
    end
  end

  always_comb begin
    rot_cur  = '0;
    rot_next = '0;
    for (int b = 0; b < StrbW; b++) begin
      for (int i = 0; i < 4; i++) begin
        rot_cur[b*8+:8] |= {8{lo_sel[b/4][i]}} & mid_cur[((b+i)%StrbW)*8+:8];
        rot_next[b*8+:8] |= {8{lo_sel[b/4][i]}} & mid_next[((b+i)%StrbW)*8+:8];
      end
    end
  end

  assign strb = (StrbW'('1) << lane_lo) & ~(StrbW'('1) << lane_hi);

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      aligned[b*8+:8] = next_lanes[b] ? rot_next[b*8+:8] : rot_cur[b*8+:8];
    end
  end

  assign w_in = d_cqe ? {d_data, StrbW'('1), 1'b1} : {aligned, fire_dummy ? '0 : strb, last};

  pln_skid #(
      .Width(WW)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (fire && !d_drop),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_out)
  );

  assign {w_data, w_strb, w_last} = w_out;

  // STREAM CONSUMPTION
  // At a block end the rest of the block's last stream beat is dropped.
  assign pop_next = fire_data && !d_cqe && need_next;
  assign cur_done = fire_data && !d_cqe && !need_next && ((sum == 5'd16) || blk_end);
  assign refill = hw_valid && !init && !pop_next && (!cur_valid || cur_done);
  assign hw_ready = pop_next || refill;

  // A beat that ends the stream beat exactly leaves sum[3:0] at 0, so every
  // data beat moves sp to sp_advanced.
  assign sp_next = advance ? sp_advanced : sp;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      cur_valid <= 1'b0;
      sp        <= '0;
    end else begin
      sp <= sp_next;
      if (pop_next) cur_valid <= !blk_end;
      else if (refill) cur_valid <= 1'b1;
      else if (cur_done) cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if ((pop_next && !blk_end) || refill) begin
      cur <= hw_data;
    end
  end

  assign idle = !busy && !aw_valid && !queue_valid && !desc_valid && !w_valid;

endmodule
