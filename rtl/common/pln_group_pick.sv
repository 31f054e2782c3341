// Two-stage round-robin pick over many request bits, one registered offer every fourth cycle.
module pln_group_pick #(
    parameter  int unsigned Num  = 65,
    localparam int unsigned IdxW = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            clr,
    input  logic [ Num-1:0] req,
    output logic            offer_valid,  // a candidate, to be checked against the live request
    output logic [IdxW-1:0] offer_idx,
    input  logic            take          // the offer is served this cycle
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned GroupW = 3;
  localparam int unsigned NumGroups = (Num + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupIdxW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned PadNum = NumGroups * GroupSize;
  localparam int unsigned GroupRows = 1 << GroupIdxW;

  typedef enum logic [1:0] {
    PHASE_LOAD,
    PHASE_GROUP,
    PHASE_TOP,
    PHASE_OFFER
  } phase_e;

  phase_e                                phase;
  logic   [   PadNum-1:0]                snap;
  // verilator lint_off UNUSEDSIGNAL
  // The one-hot grants are not needed, the group index carries the winner.
  logic   [NumGroups-1:0][GroupSize-1:0] group_gnt;
  // verilator lint_on UNUSEDSIGNAL
  logic   [NumGroups-1:0][   GroupW-1:0] group_idx;
  logic   [NumGroups-1:0]                group_valid;
  logic   [NumGroups-1:0][   GroupW-1:0] held_idx;
  logic   [NumGroups-1:0]                held_valid;
  logic   [NumGroups-1:0]                top_gnt;
  logic   [GroupIdxW-1:0]                top_idx;
  logic                                  top_valid;
  logic                                  offer_full;
  logic   [     IdxW-1:0]                offer_held;
  logic   [     IdxW-1:0]                top_pick;
  logic                                  served;

  // PHASES
  // The snapshot stays put through the group, top and offer phases, so the
  // arbiters still show the winners of the registered offer when it is taken.
  // Only the phase and the valid bits are reset, to keep rst_n and clr off the
  // wide registers. The snapshot is loaded before the group phase reads it,
  // and an index is read only while its valid bit is set.
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      phase <= PHASE_LOAD;
    end else begin
      unique case (phase)
        PHASE_LOAD:  phase <= PHASE_GROUP;
        PHASE_GROUP: phase <= PHASE_TOP;
        PHASE_TOP:   phase <= PHASE_OFFER;
        PHASE_OFFER: phase <= PHASE_LOAD;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_LOAD) snap <= PadNum'(req);
  end

  // GROUP STAGE
  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    pln_rr_arb #(
        .Num(GroupSize)
    ) u_group_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (snap[g*GroupSize+:GroupSize]),
        .take     (served && top_gnt[g]),
        .gnt      (group_gnt[g]),
        .gnt_idx  (group_idx[g]),
        .gnt_valid(group_valid[g])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      held_valid <= '0;
    end else if (phase == PHASE_GROUP) begin
      held_valid <= group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_GROUP) held_idx <= group_idx;
  end

  // TOP STAGE
  pln_rr_arb #(
      .Num(NumGroups)
  ) u_top_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (held_valid),
      .take     (served),
      .gnt      (top_gnt),
      .gnt_idx  (top_idx),
      .gnt_valid(top_valid)
  );

  if (NumGroups > 1) begin : g_wide
    logic [GroupRows-1:0][GroupW-1:0] held_rows;  // held_idx padded to a power of two

    assign held_rows = (GroupRows * GroupW)'(held_idx);
    assign top_pick  = {top_idx, held_rows[top_idx]};
  end else begin : g_narrow
    assign top_pick = IdxW'(held_idx[0]);
  end

  // OFFER REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      offer_full <= 1'b0;
    end else if (phase == PHASE_TOP) begin
      offer_full <= top_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_TOP) offer_held <= top_pick;
  end

  assign offer_valid = (phase == PHASE_OFFER) && offer_full;
  assign offer_idx = offer_held;
  assign served = offer_valid && take;

endmodule
