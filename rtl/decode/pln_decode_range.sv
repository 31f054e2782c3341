// LBA range check over two pipeline stages, split into 32-bit halves.
module pln_decode_range (
    input  logic        clk,
    input  logic        load2,        // stage 2 takes the operands
    input  logic        load3,        // stage 3 takes stage 2
    input  logic [63:0] slba,
    input  logic [15:0] nlb,          // zero based
    input  logic [63:0] nsze,
    output logic        out_of_range
);

  // STAGE 2: LOW HALF SUM
  // NLB is 16 bits wide, so only the low quarter is a real add. Bits 31:16
  // are chosen between SLBA and SLBA + 1 by its carry.
  logic [16:0] sum_low;
  logic [16:0] mid_inc;
  logic [31:0] end_lo;
  logic        carry;
  logic [31:0] slba_hi;
  logic [63:0] nsze_2;

  assign sum_low = {1'b0, slba[15:0]} + {1'b0, nlb};
  assign mid_inc = {1'b0, slba[31:16]} + 17'd1;

  always_ff @(posedge clk) begin
    if (load2) begin
      end_lo[15:0]  <= sum_low[15:0];
      end_lo[31:16] <= sum_low[16] ? mid_inc[15:0] : slba[31:16];
      carry         <= sum_low[16] && mid_inc[16];
      slba_hi       <= slba[63:32];
      nsze_2        <= nsze;
    end
  end

  // STAGE 3: HIGH HALF SUM AND LOW COMPARE
  logic [31:0] end_hi;
  logic        overflow;
  logic        lo_below;
  logic [31:0] nsze_hi;

  always_ff @(posedge clk) begin
    if (load3) begin
      {overflow, end_hi} <= {1'b0, slba_hi} + {32'd0, carry};
      lo_below           <= (end_lo < nsze_2[31:0]);
      nsze_hi            <= nsze_2[63:32];
    end
  end

  // The last block must lie below NSZE.
  assign out_of_range = overflow || (end_hi > nsze_hi) || ((end_hi == nsze_hi) && !lo_below);

endmodule
