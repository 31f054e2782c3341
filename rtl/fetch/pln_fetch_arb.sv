// SQ arbiter: admin first, then round robin or weighted round robin with an urgent class.
module pln_fetch_arb
  import pln_pkg::*;
#(
    parameter int unsigned NumIoq = 64
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clr,
    input  logic [MaxQ-1:0]      sq_ready,
    input  logic [MaxQ-1:0][1:0] sq_prio,
    input  logic                 adm_ok,      // admin pool has a context to claim
    input  logic                 io_ok,       // I/O pool has a context to claim
    input  logic                 wrr_en,      // CC.AMS selects weighted round robin
    input  logic [     7:0]      arb_hpw,
    input  logic [     7:0]      arb_mpw,
    input  logic [     7:0]      arb_lpw,
    output logic                 pick_valid,
    output logic [QidW-1:0]      pick_sqid,
    input  logic                 take
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumIoq + GroupSize - 1) / GroupSize;
  localparam int unsigned NumSlots = NumGroups * GroupSize;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned MemberW = $clog2(GroupSize);
  localparam int unsigned CreditW = 9;

  localparam logic [1:0] ClsUrgent = 2'd0;
  localparam logic [1:0] ClsHigh = 2'd1;
  localparam logic [1:0] ClsMedium = 2'd2;
  localparam logic [1:0] ClsLow = 2'd3;

  function automatic logic [MemberW-1:0] first_member(input logic [GroupSize-1:0] bits);
    logic [MemberW-1:0] idx;
    idx = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (bits[i]) idx = MemberW'(i);
    end
    return idx;
  endfunction

  // STAGE 1: REGISTERED REQUESTS
  logic [NumSlots-1:0]      req_q;
  logic [NumSlots-1:0][1:0] prio_q;
  logic [         3:0]      cls_any_q;
  logic                     adm_q;
  logic [         3:0]      cls_any;

  always_comb begin
    cls_any = '0;
    for (int q = 1; q <= NumIoq; q++) begin
      if (sq_ready[q]) cls_any[sq_prio[q]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      req_q     <= '0;
      prio_q    <= '0;
      cls_any_q <= '0;
      adm_q     <= 1'b0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        req_q[s]  <= (s < NumIoq) ? (sq_ready[s+1] && io_ok) : 1'b0;
        prio_q[s] <= (s < NumIoq) ? sq_prio[s+1] : 2'd0;
      end
      cls_any_q <= io_ok ? cls_any : 4'd0;
      adm_q     <= sq_ready[0] && adm_ok;
    end
  end

  // CLASS SELECT
  // High, medium and low spend one credit per pick. When every waiting class
  // is out of credit, all three reload from their weights at the next pick.
  logic [2:0][CreditW-1:0] credit;
  logic [3:0]              cls_ok;
  logic [1:0]              sel_cls;
  logic                    sel_reload;
  logic                    sel_all;

  always_comb begin
    cls_ok[ClsUrgent] = 1'b0;
    cls_ok[ClsHigh]   = cls_any_q[ClsHigh] && (credit[0] != '0);
    cls_ok[ClsMedium] = cls_any_q[ClsMedium] && (credit[1] != '0);
    cls_ok[ClsLow]    = cls_any_q[ClsLow] && (credit[2] != '0);
    sel_all           = !wrr_en;
    sel_reload        = 1'b0;
    sel_cls           = ClsUrgent;
    if (cls_any_q[ClsUrgent]) sel_cls = ClsUrgent;
    else if (cls_ok[ClsHigh]) sel_cls = ClsHigh;
    else if (cls_ok[ClsMedium]) sel_cls = ClsMedium;
    else if (cls_ok[ClsLow]) sel_cls = ClsLow;
    else begin
      sel_reload = 1'b1;
      if (cls_any_q[ClsHigh]) sel_cls = ClsHigh;
      else if (cls_any_q[ClsMedium]) sel_cls = ClsMedium;
      else sel_cls = ClsLow;
    end
  end

  // STAGE 2: GROUP WINNERS
  logic [    SlotW-1:0]              last_slot;
  logic [ NumSlots-1:0]              cls_req;
  logic [ NumSlots-1:0]              above;
  logic [NumGroups-1:0]              grp_hi_any;
  logic [NumGroups-1:0][MemberW-1:0] grp_hi_idx;
  logic [NumGroups-1:0]              grp_any;
  logic [NumGroups-1:0][MemberW-1:0] grp_idx;
  logic [NumGroups-1:0]              grp_hi_any_q;
  logic [NumGroups-1:0][MemberW-1:0] grp_hi_idx_q;
  logic [NumGroups-1:0]              grp_any_q;
  logic [NumGroups-1:0][MemberW-1:0] grp_idx_q;
  logic                              adm_q2;
  logic [          1:0]              sel_cls_q;
  logic                              sel_reload_q;
  logic                              sel_wrr_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      cls_req[s] = req_q[s] && (sel_all || (prio_q[s] == sel_cls));
      above[s]   = (SlotW'(s) > last_slot);
    end
    for (int g = 0; g < NumGroups; g++) begin
      grp_any[g] = (cls_req[g*GroupSize+:GroupSize] != '0);
      grp_idx[g] = first_member(cls_req[g*GroupSize+:GroupSize]);
      grp_hi_any[g] = ((cls_req[g*GroupSize+:GroupSize] & above[g*GroupSize+:GroupSize]) != '0);
      grp_hi_idx[g] = first_member(cls_req[g*GroupSize+:GroupSize] & above[g*GroupSize+:GroupSize]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      grp_hi_any_q <= '0;
      grp_any_q    <= '0;
      adm_q2       <= 1'b0;
      sel_reload_q <= 1'b0;
      sel_wrr_q    <= 1'b0;
    end else begin
      grp_hi_any_q <= grp_hi_any;
      grp_any_q    <= grp_any;
      adm_q2       <= adm_q;
      sel_reload_q <= sel_reload && wrr_en;
      sel_wrr_q    <= wrr_en && (sel_cls != ClsUrgent);
    end
  end

  always_ff @(posedge clk) begin
    grp_hi_idx_q <= grp_hi_idx;
    grp_idx_q    <= grp_idx;
    sel_cls_q    <= sel_cls;
  end

  // STAGE 3: GROUP PICK
  logic [GroupW-1:0] win_grp;
  logic              win_any;
  logic [ SlotW-1:0] win_slot;

  always_comb begin
    win_grp = '0;
    win_any = 1'b0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (grp_any_q[g]) begin
        win_grp = GroupW'(g);
        win_any = 1'b1;
      end
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (grp_hi_any_q[g]) win_grp = GroupW'(g);
    end
    win_slot = SlotW'({
      win_grp, grp_hi_any_q[win_grp] ? grp_hi_idx_q[win_grp] : grp_idx_q[win_grp]
    });
  end

  assign pick_valid = adm_q2 || win_any;
  assign pick_sqid  = adm_q2 ? '0 : QidW'(win_slot) + 1'b1;

  // POINTER AND CREDITS
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      last_slot <= SlotW'(NumSlots - 1);
      credit    <= '0;
    end else if (take && pick_valid && !adm_q2) begin
      last_slot <= win_slot;
      if (sel_wrr_q) begin
        if (sel_reload_q) begin
          credit[0] <= CreditW'(arb_hpw) + 1'b1;
          credit[1] <= CreditW'(arb_mpw) + 1'b1;
          credit[2] <= CreditW'(arb_lpw) + 1'b1;
        end
        case (sel_cls_q)
          ClsHigh:   credit[0] <= sel_reload_q ? CreditW'(arb_hpw) : credit[0] - 1'b1;
          ClsMedium: credit[1] <= sel_reload_q ? CreditW'(arb_mpw) : credit[1] - 1'b1;
          default:   credit[2] <= sel_reload_q ? CreditW'(arb_lpw) : credit[2] - 1'b1;
        endcase
      end
    end
  end

endmodule
