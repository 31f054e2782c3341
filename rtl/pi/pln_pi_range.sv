// Deallocate range list check against NSZE, one range a beat in two stages.
module pln_pi_range
  import pln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic en,  // both stages move when set

    input logic             in_valid,  // a range of a checked list
    input logic             in_first,
    input logic             in_last,
    // The context attributes in bits 31:0 are hints and are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DataW-1:0] in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     63:0] in_nsze,   // taken with the first range of a list

    output logic out_valid,  // a range beside the engine's output beat
    output logic out_last,
    output logic out_fail    // a range of the list up to this one failed
);

  // RANGE FIELDS
  logic [31:0] length;
  logic [63:0] slba;

  assign length = in_data[63:32];
  assign slba   = in_data[127:64];

  // STAGE 1: LOW HALF SUM
  logic        s1_valid;
  logic        s1_first;
  logic        s1_last;
  logic        s1_length_set;
  logic [32:0] s1_sum_lo;
  logic [31:0] s1_hi;
  logic [32:0] s1_hi_inc;
  logic [63:0] nsze;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) s1_valid <= 1'b0;
    else if (en) s1_valid <= in_valid;
  end

  // NSZE is read once per list. The previous list's last range leaves stage 1
  // on the edge that loads it, so stage 2 always compares with its own list's value.
  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      s1_first      <= in_first;
      s1_last       <= in_last;
      s1_length_set <= (length != '0);
      s1_sum_lo     <= {1'b0, slba[31:0]} + {1'b0, length};
      s1_hi         <= slba[63:32];
      s1_hi_inc     <= {1'b0, slba[63:32]} + 33'd1;
      if (in_first) nsze <= in_nsze;
    end
  end

  // STAGE 2: END AGAINST NSZE
  // The end is SLBA + length, one past the range's last block. Each half is
  // compared on its own, because a 64-bit compare does not fit the stage.
  logic [31:0] end_hi;
  logic        carry_out;
  logic        hi_above;
  logic        hi_equal;
  logic        lo_above;
  logic        fail_now;

  assign end_hi    = s1_sum_lo[32] ? s1_hi_inc[31:0] : s1_hi;
  assign carry_out = s1_sum_lo[32] && s1_hi_inc[32];
  assign hi_above  = (end_hi > nsze[63:32]);
  assign hi_equal  = (end_hi == nsze[63:32]);
  assign lo_above  = (s1_sum_lo[31:0] > nsze[31:0]);
  assign fail_now  = s1_length_set && (carry_out || hi_above || (hi_equal && lo_above));

  always_ff @(posedge clk) begin
    if (!rst_n || clr) out_valid <= 1'b0;
    else if (en) out_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (en && s1_valid) begin
      out_last <= s1_last;
      out_fail <= fail_now || (!s1_first && out_fail);
    end
  end

endmodule
