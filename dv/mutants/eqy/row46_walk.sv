// The walk engine with every input free, for the proof of mutant row 46.
module row46_walk
  import pln_pkg::*;
#(
    localparam int unsigned RingRows = 8,
    localparam int unsigned SegDepth = 8,
    localparam int unsigned RowW     = $clog2(RingRows),
    localparam int unsigned SegCntW  = $clog2(SegDepth + 1),
    localparam int unsigned QueW     = AddrW + LenW + 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init,
    input logic [NumChan-1:0]              load,
    input logic                            ld_write,
    input logic [   BlkW-1:0]              ld_nblk,
    input logic [  AddrW-1:0]              ld_prp1,
    input logic [  AddrW-1:0]              ld_prp2,
    input logic [  AddrW-1:0]              ld_mptr,
    input logic [        1:0]              ld_psdt,
    input logic [       16:0]              ld_skip,
    input logic [       19:0]              ld_entries,
    input logic [   LenW-1:0]              ld_prp_bytes,
    input logic [        6:0]              ld_meta_bytes,
    input logic [NumChan-1:0]              release_chan,
    input logic [NumChan-1:0]              list_stop,
    input logic [NumChan-1:0]              sgl_stop,
    input logic [NumChan-1:0]              lrd_take,
    input logic [NumChan-1:0]              lrsp_valid,
    input logic [  ChanW-1:0]              lrsp_chan,
    input logic [  DataW-1:0]              lrsp_data,
    input logic                            lrsp_err,
    input logic [  DataW-1:0]              ring_rd_data,
    input logic [NumChan-1:0][SegCntW-1:0] seg_count
);

  // verilator lint_off PINCONNECTEMPTY
  pln_xfer_walk #(
      .RingRows(RingRows),
      .SegDepth(SegDepth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (init),
      .load         (load),
      .ld_write     (ld_write),
      .ld_nblk      (ld_nblk),
      .ld_prp1      (ld_prp1),
      .ld_prp2      (ld_prp2),
      .ld_mptr      (ld_mptr),
      .ld_psdt      (ld_psdt),
      .ld_skip      (ld_skip),
      .ld_entries   (ld_entries),
      .ld_prp_bytes (ld_prp_bytes),
      .ld_meta_bytes(ld_meta_bytes),
      .release_chan (release_chan),
      .list_stop    (list_stop),
      .sgl_stop     (sgl_stop),
      .list_quiet   (),
      .seg_open     (),
      .seg_blk      (),
      .list_fail    (),
      .list_partial (),
      .list_status  (),
      .lrd_req      (),
      .lrd_take     (lrd_take),
      .lrd_addr     (),
      .lrd_bytes    (),
      .lrsp_valid   (lrsp_valid),
      .lrsp_chan    (lrsp_chan),
      .lrsp_data    (lrsp_data),
      .lrsp_err     (lrsp_err),
      .ring_rd_en   (),
      .ring_rd_addr (),
      .ring_rd_data (ring_rd_data),
      .ring_wr_en   (),
      .ring_wr_addr (),
      .ring_wr_sel  (),
      .ring_wr_data (),
      .seg_count    (seg_count),
      .emit         (),
      .wq_valid     (),
      .wq_chan      (),
      .wq_data      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // START IN RESET
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // BINDER
  // A channel is loaded only after its release, and the release empties the
  // pipeline of that channel, so no load meets a pick in flight.
  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (load[c]) assume (!u_dut.in_pipe[c]);
    end
  end

  // LOAD VALUE TRACE
  // A row's last_len holds the value of its load until a data step writes
  // it, and the cut and write stages carry the mark of the row they copied.
  logic [NumChan-1:0] from_load;
  logic               cut_from_load;
  logic               write_from_load;
  logic [NumChan-1:0] wb_here;

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      wb_here[c] = u_dut.wb_valid && (u_dut.wb_chan == ChanW'(c));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (!started || load[c]) from_load[c] <= 1'b1;
      else if (wb_here[c]) from_load[c] <= write_from_load && !(u_dut.w_data && !u_dut.w_skip);
    end
    cut_from_load   <= from_load[u_dut.rd_chan];
    write_from_load <= cut_from_load;
  end

  // PROPERTIES
  // Only filler steps read last_len, for the filler address in the state
  // read and for the filler size in the cut. A row, or a valid cut or write
  // stage, that still holds the load value has no open block, filler or
  // metadata part, which makes the reader rules inductive.
  always_comb begin
    if (started && rst_n) begin
      if (u_dut.rd_valid && u_dut.row[u_dut.rd_chan].fill) assert (!from_load[u_dut.rd_chan]);
      if (u_dut.cut_valid && u_dut.c_row.fill) assert (!cut_from_load);
      for (int unsigned c = 0; c < NumChan; c++) begin
        if (from_load[c])
          assert (!u_dut.row[c].open && !u_dut.row[c].fill && !u_dut.row[c].in_meta);
      end
      if (u_dut.cut_valid && cut_from_load) begin
        assert (!u_dut.c_row.open && !u_dut.c_row.fill && !u_dut.c_row.in_meta);
      end
      if (u_dut.wb_valid && write_from_load) begin
        assert (!u_dut.w_old.open && !u_dut.w_old.fill && !u_dut.w_old.in_meta);
      end
    end
  end

endmodule
