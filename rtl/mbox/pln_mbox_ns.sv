// Namespace table written by firmware and shown to decode and the transfer engine.
module pln_mbox_ns
  import pln_pkg::*;
#(
    parameter int unsigned NumNs = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                wr,
    input  logic    [      5:0] wr_word,  // byte address bits 7:2
    input  logic    [     31:0] wr_data,
    input  logic    [     31:0] wr_mask,
    input  logic    [      5:0] rd_word,
    output logic    [     31:0] rd_data,
    output ns_fmt_t [MaxNs-1:0] ns_fmt
);

  localparam logic [1:0] NsSzeLow = 2'd0;
  localparam logic [1:0] NsSzeHigh = 2'd1;
  localparam logic [1:0] NsFmt = 2'd2;
  localparam int unsigned NsIdxW = (NumNs > 1) ? $clog2(NumNs) : 1;
  localparam logic [31:0] FmtBits = 32'h000F_7F03;

  logic [ NumNs-1:0][63:0] nsze;
  logic [ NumNs-1:0][31:0] fmt_reg;
  logic [      31:0]       fmt_old;
  logic [      31:0]       fmt_new;
  logic [       6:0]       ms_new;
  logic                    fmt_ok;
  logic                    wr_ns;
  logic [NsIdxW-1:0]       wr_idx;
  logic                    rd_ns;
  logic [NsIdxW-1:0]       rd_idx;

  assign wr_ns = wr && (32'(wr_word[5:2]) < NumNs);
  assign wr_idx = NsIdxW'(wr_word[5:2]);
  assign fmt_old = fmt_reg[wr_idx];
  assign fmt_new = ((fmt_old & ~wr_mask) | (wr_data & wr_mask)) & FmtBits;
  assign ms_new = fmt_new[14:8];

  // Metadata must be 0 or 8 to 64 bytes in steps of 4, and PI needs at least 8 bytes.
  assign fmt_ok  = ((ms_new == '0) || ((ms_new >= 7'd8) && (ms_new <= 7'd64) && (ms_new[1:0] == 2'b00)))
                 && ((fmt_new[18:17] == 2'b00) || (ms_new >= 7'd8));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nsze    <= '0;
      fmt_reg <= '0;
    end else if (wr_ns) begin
      case (wr_word[1:0])
        NsSzeLow:  nsze[wr_idx][31:0] <= (nsze[wr_idx][31:0] & ~wr_mask) | (wr_data & wr_mask);
        NsSzeHigh: nsze[wr_idx][63:32] <= (nsze[wr_idx][63:32] & ~wr_mask) | (wr_data & wr_mask);
        NsFmt: begin
          if (fmt_ok) fmt_reg[wr_idx] <= fmt_new;
        end
        default:   ;
      endcase
    end
  end

  always_comb begin
    ns_fmt = '0;
    for (int unsigned n = 0; n < NumNs; n++) begin
      ns_fmt[n] = '{
          active: fmt_reg[n][0],
          nsze: nsze[n],
          lba4k: fmt_reg[n][1],
          ms: fmt_reg[n][14:8],
          ext: fmt_reg[n][16],
          pit: fmt_reg[n][18:17],
          pi_first: fmt_reg[n][19],
          pi64: 1'b0,
          sts: '0,
          lbstm: '0
      };
    end
  end

  // READ
  assign rd_ns  = 32'(rd_word[5:2]) < NumNs;
  assign rd_idx = NsIdxW'(rd_word[5:2]);

  always_comb begin
    rd_data = '0;
    if (rd_ns) begin
      case (rd_word[1:0])
        NsSzeLow:  rd_data = nsze[rd_idx][31:0];
        NsSzeHigh: rd_data = nsze[rd_idx][63:32];
        NsFmt:     rd_data = fmt_reg[rd_idx];
        default:   rd_data = '0;
      endcase
    end
  end

endmodule
