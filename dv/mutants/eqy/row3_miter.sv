// Gold and mutated PRP walker side by side for the proof of mutant row 3.
module row3_miter (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic load,
    input logic [63:0] prp1,
    input logic [63:0] prp2,
    input logic [63:0] mptr,
    input logic [19:0] entries,
    input logic [12:0] prp_bytes,
    input logic [6:0] meta_bytes,
    input logic [15:0] nblk,
    input logic stop,
    input logic [16:0] start_skip,
    input logic lrd_take,
    input logic lrsp_valid,
    input logic [63:0] lrsp_chain,
    input logic lrsp_err,
    input logic ring_rd_gnt,
    input logic [127:0] ring_rd_data,
    input logic seg_ready
);

  // OUTPUTS AND STATE OF BOTH COPIES
  logic gold_lrd_req;
  logic [63:0] gold_lrd_addr;
  logic [12:0] gold_lrd_bytes;
  logic gold_quiet;
  logic gold_ring_rd_req;
  logic [2:0] gold_ring_rd_row;
  logic gold_ring_wr;
  logic [2:0] gold_ring_wr_row;
  logic [1:0] gold_ring_wr_qw;
  logic gold_seg_blk;
  logic gold_list_fail;
  logic gold_seg_valid;
  logic [77:0] gold_seg_data;
  logic [12:0] gold_g_room;
  logic gold_g_active;
  logic gold_g_meta;
  logic gold_g_page_ok;
  logic [15:0] gold_g_blk;
  logic [12:0] gold_g_rem;
  logic [12:0] gold_m_rem;
  logic [51:0] gold_g_page;
  logic [11:0] gold_g_off;
  logic [51:0] gold_m_page;
  logic gold_m_carry;
  logic [11:0] gold_m_off;
  logic gold_m_inc;
  logic [12:0] gold_m_room;
  logic [19:0] gold_c_entries;
  logic [12:0] gold_c_prp_bytes;
  logic [6:0] gold_c_meta_bytes;
  logic [15:0] gold_c_nblk;
  logic [51:0] gold_c_prp2_page;
  logic gold_c_list;
  logic gold_np_valid;
  logic [51:0] gold_np_page;
  logic [19:0] gold_pg_cnt;
  logic gold_rd_busy;
  logic [3:0] gold_rd_q;
  logic gold_failed;
  logic [1:0] gold_pg_state;
  logic [51:0] gold_f_page;
  logic [8:0] gold_f_off;
  logic [19:0] gold_f_left;
  logic [7:0] gold_f_beat;
  logic gold_pg_chain;
  logic [8:0] gold_pg_end;
  logic [20:0] gold_pg_sum;
  logic gold_lr_valid;
  logic [63:0] gold_lr_addr;
  logic [2:0] gold_lr_beats;
  logic [11:0] gold_r_off;
  logic [19:0] gold_r_left;
  logic gold_r_skip_low;
  logic [16:0] gold_g_skip;
  logic gold_lerr;
  logic [15:0] gold_q_full;
  logic [15:0] gold_q_entry;
  logic [2:0] gold_wr_row;
  logic [3:0] gold_rows_used;
  logic [3:0] gold_outstanding;
  logic gate_lrd_req;
  logic [63:0] gate_lrd_addr;
  logic [12:0] gate_lrd_bytes;
  logic gate_quiet;
  logic gate_ring_rd_req;
  logic [2:0] gate_ring_rd_row;
  logic gate_ring_wr;
  logic [2:0] gate_ring_wr_row;
  logic [1:0] gate_ring_wr_qw;
  logic gate_seg_blk;
  logic gate_list_fail;
  logic gate_seg_valid;
  logic [77:0] gate_seg_data;
  logic [12:0] gate_g_room;
  logic gate_g_active;
  logic gate_g_meta;
  logic gate_g_page_ok;
  logic [15:0] gate_g_blk;
  logic [12:0] gate_g_rem;
  logic [12:0] gate_m_rem;
  logic [51:0] gate_g_page;
  logic [11:0] gate_g_off;
  logic [51:0] gate_m_page;
  logic gate_m_carry;
  logic [11:0] gate_m_off;
  logic gate_m_inc;
  logic [12:0] gate_m_room;
  logic [19:0] gate_c_entries;
  logic [12:0] gate_c_prp_bytes;
  logic [6:0] gate_c_meta_bytes;
  logic [15:0] gate_c_nblk;
  logic [51:0] gate_c_prp2_page;
  logic gate_c_list;
  logic gate_np_valid;
  logic [51:0] gate_np_page;
  logic [19:0] gate_pg_cnt;
  logic gate_rd_busy;
  logic [3:0] gate_rd_q;
  logic gate_failed;
  logic [1:0] gate_pg_state;
  logic [51:0] gate_f_page;
  logic [8:0] gate_f_off;
  logic [19:0] gate_f_left;
  logic [7:0] gate_f_beat;
  logic gate_pg_chain;
  logic [8:0] gate_pg_end;
  logic [20:0] gate_pg_sum;
  logic gate_lr_valid;
  logic [63:0] gate_lr_addr;
  logic [2:0] gate_lr_beats;
  logic [11:0] gate_r_off;
  logic [19:0] gate_r_left;
  logic gate_r_skip_low;
  logic [16:0] gate_g_skip;
  logic gate_lerr;
  logic [15:0] gate_q_full;
  logic [15:0] gate_q_entry;
  logic [2:0] gate_wr_row;
  logic [3:0] gate_rows_used;
  logic [3:0] gate_outstanding;

  gold_prp u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .clr(clr),
      .load(load),
      .prp1(prp1),
      .prp2(prp2),
      .mptr(mptr),
      .entries(entries),
      .prp_bytes(prp_bytes),
      .meta_bytes(meta_bytes),
      .nblk(nblk),
      .stop(stop),
      .start_skip(start_skip),
      .lrd_take(lrd_take),
      .lrsp_valid(lrsp_valid),
      .lrsp_chain(lrsp_chain),
      .lrsp_err(lrsp_err),
      .ring_rd_gnt(ring_rd_gnt),
      .ring_rd_data(ring_rd_data),
      .seg_ready(seg_ready),
      .lrd_req(gold_lrd_req),
      .lrd_addr(gold_lrd_addr),
      .lrd_bytes(gold_lrd_bytes),
      .quiet(gold_quiet),
      .ring_rd_req(gold_ring_rd_req),
      .ring_rd_row(gold_ring_rd_row),
      .ring_wr(gold_ring_wr),
      .ring_wr_row(gold_ring_wr_row),
      .ring_wr_qw(gold_ring_wr_qw),
      .seg_blk(gold_seg_blk),
      .list_fail(gold_list_fail),
      .seg_valid(gold_seg_valid),
      .seg_data(gold_seg_data),
      .g_room(gold_g_room),
      .g_active(gold_g_active),
      .g_meta(gold_g_meta),
      .g_page_ok(gold_g_page_ok),
      .g_blk(gold_g_blk),
      .g_rem(gold_g_rem),
      .m_rem(gold_m_rem),
      .g_page(gold_g_page),
      .g_off(gold_g_off),
      .m_page(gold_m_page),
      .m_carry(gold_m_carry),
      .m_off(gold_m_off),
      .m_inc(gold_m_inc),
      .m_room(gold_m_room),
      .c_entries(gold_c_entries),
      .c_prp_bytes(gold_c_prp_bytes),
      .c_meta_bytes(gold_c_meta_bytes),
      .c_nblk(gold_c_nblk),
      .c_prp2_page(gold_c_prp2_page),
      .c_list(gold_c_list),
      .np_valid(gold_np_valid),
      .np_page(gold_np_page),
      .pg_cnt(gold_pg_cnt),
      .rd_busy(gold_rd_busy),
      .rd_q(gold_rd_q),
      .failed(gold_failed),
      .pg_state(gold_pg_state),
      .f_page(gold_f_page),
      .f_off(gold_f_off),
      .f_left(gold_f_left),
      .f_beat(gold_f_beat),
      .pg_chain(gold_pg_chain),
      .pg_end(gold_pg_end),
      .pg_sum(gold_pg_sum),
      .lr_valid(gold_lr_valid),
      .lr_addr(gold_lr_addr),
      .lr_beats(gold_lr_beats),
      .r_off(gold_r_off),
      .r_left(gold_r_left),
      .r_skip_low(gold_r_skip_low),
      .g_skip(gold_g_skip),
      .lerr(gold_lerr),
      .q_full(gold_q_full),
      .q_entry(gold_q_entry),
      .wr_row(gold_wr_row),
      .rows_used(gold_rows_used),
      .outstanding(gold_outstanding)
  );

  gate_prp u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .clr(clr),
      .load(load),
      .prp1(prp1),
      .prp2(prp2),
      .mptr(mptr),
      .entries(entries),
      .prp_bytes(prp_bytes),
      .meta_bytes(meta_bytes),
      .nblk(nblk),
      .stop(stop),
      .start_skip(start_skip),
      .lrd_take(lrd_take),
      .lrsp_valid(lrsp_valid),
      .lrsp_chain(lrsp_chain),
      .lrsp_err(lrsp_err),
      .ring_rd_gnt(ring_rd_gnt),
      .ring_rd_data(ring_rd_data),
      .seg_ready(seg_ready),
      .lrd_req(gate_lrd_req),
      .lrd_addr(gate_lrd_addr),
      .lrd_bytes(gate_lrd_bytes),
      .quiet(gate_quiet),
      .ring_rd_req(gate_ring_rd_req),
      .ring_rd_row(gate_ring_rd_row),
      .ring_wr(gate_ring_wr),
      .ring_wr_row(gate_ring_wr_row),
      .ring_wr_qw(gate_ring_wr_qw),
      .seg_blk(gate_seg_blk),
      .list_fail(gate_list_fail),
      .seg_valid(gate_seg_valid),
      .seg_data(gate_seg_data),
      .g_room(gate_g_room),
      .g_active(gate_g_active),
      .g_meta(gate_g_meta),
      .g_page_ok(gate_g_page_ok),
      .g_blk(gate_g_blk),
      .g_rem(gate_g_rem),
      .m_rem(gate_m_rem),
      .g_page(gate_g_page),
      .g_off(gate_g_off),
      .m_page(gate_m_page),
      .m_carry(gate_m_carry),
      .m_off(gate_m_off),
      .m_inc(gate_m_inc),
      .m_room(gate_m_room),
      .c_entries(gate_c_entries),
      .c_prp_bytes(gate_c_prp_bytes),
      .c_meta_bytes(gate_c_meta_bytes),
      .c_nblk(gate_c_nblk),
      .c_prp2_page(gate_c_prp2_page),
      .c_list(gate_c_list),
      .np_valid(gate_np_valid),
      .np_page(gate_np_page),
      .pg_cnt(gate_pg_cnt),
      .rd_busy(gate_rd_busy),
      .rd_q(gate_rd_q),
      .failed(gate_failed),
      .pg_state(gate_pg_state),
      .f_page(gate_f_page),
      .f_off(gate_f_off),
      .f_left(gate_f_left),
      .f_beat(gate_f_beat),
      .pg_chain(gate_pg_chain),
      .pg_end(gate_pg_end),
      .pg_sum(gate_pg_sum),
      .lr_valid(gate_lr_valid),
      .lr_addr(gate_lr_addr),
      .lr_beats(gate_lr_beats),
      .r_off(gate_r_off),
      .r_left(gate_r_left),
      .r_skip_low(gate_r_skip_low),
      .g_skip(gate_g_skip),
      .lerr(gate_lerr),
      .q_full(gate_q_full),
      .q_entry(gate_q_entry),
      .wr_row(gate_wr_row),
      .rows_used(gate_rows_used),
      .outstanding(gate_outstanding)
  );

  // Both copies start in reset, as the chip does.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // PORTS
  // pln_xfer reads seg_data only from a walker whose seg_valid is high.
  always_comb begin
    if (started) begin
      assert (gold_lrd_req == gate_lrd_req);
      assert (gold_lrd_addr == gate_lrd_addr);
      assert (gold_lrd_bytes == gate_lrd_bytes);
      assert (gold_quiet == gate_quiet);
      assert (gold_ring_rd_req == gate_ring_rd_req);
      assert (gold_ring_rd_row == gate_ring_rd_row);
      assert (gold_ring_wr == gate_ring_wr);
      assert (gold_ring_wr_row == gate_ring_wr_row);
      assert (gold_ring_wr_qw == gate_ring_wr_qw);
      assert (gold_seg_blk == gate_seg_blk);
      assert (gold_list_fail == gate_list_fail);
      assert (gold_seg_valid == gate_seg_valid);
      assert (!gold_seg_valid || (gold_seg_data == gate_seg_data));
    end
  end

  // STATE
  // Every register but g_room matches, and g_room matches while the generator
  // is active. These make the induction step hold.
  always_comb begin
    if (started) begin
      assert (gold_g_active == gate_g_active);
      assert (gold_g_meta == gate_g_meta);
      assert (gold_g_page_ok == gate_g_page_ok);
      assert (gold_g_blk == gate_g_blk);
      assert (gold_g_rem == gate_g_rem);
      assert (gold_m_rem == gate_m_rem);
      assert (gold_g_page == gate_g_page);
      assert (gold_g_off == gate_g_off);
      assert (gold_m_page == gate_m_page);
      assert (gold_m_carry == gate_m_carry);
      assert (gold_m_off == gate_m_off);
      assert (gold_m_inc == gate_m_inc);
      assert (gold_m_room == gate_m_room);
      assert (gold_c_entries == gate_c_entries);
      assert (gold_c_prp_bytes == gate_c_prp_bytes);
      assert (gold_c_meta_bytes == gate_c_meta_bytes);
      assert (gold_c_nblk == gate_c_nblk);
      assert (gold_c_prp2_page == gate_c_prp2_page);
      assert (gold_c_list == gate_c_list);
      assert (gold_np_valid == gate_np_valid);
      assert (gold_np_page == gate_np_page);
      assert (gold_pg_cnt == gate_pg_cnt);
      assert (gold_rd_busy == gate_rd_busy);
      assert (gold_rd_q == gate_rd_q);
      assert (gold_failed == gate_failed);
      assert (gold_pg_state == gate_pg_state);
      assert (gold_f_page == gate_f_page);
      assert (gold_f_off == gate_f_off);
      assert (gold_f_left == gate_f_left);
      assert (gold_f_beat == gate_f_beat);
      assert (gold_pg_chain == gate_pg_chain);
      assert (gold_pg_end == gate_pg_end);
      assert (gold_pg_sum == gate_pg_sum);
      assert (gold_lr_valid == gate_lr_valid);
      assert (gold_lr_addr == gate_lr_addr);
      assert (gold_lr_beats == gate_lr_beats);
      assert (gold_r_off == gate_r_off);
      assert (gold_r_left == gate_r_left);
      assert (gold_r_skip_low == gate_r_skip_low);
      assert (gold_g_skip == gate_g_skip);
      assert (gold_lerr == gate_lerr);
      assert (gold_q_full == gate_q_full);
      assert (gold_q_entry == gate_q_entry);
      assert (gold_wr_row == gate_wr_row);
      assert (gold_rows_used == gate_rows_used);
      assert (gold_outstanding == gate_outstanding);
      assert (!gold_g_active || (gold_g_room == gate_g_room));
    end
  end

endmodule
