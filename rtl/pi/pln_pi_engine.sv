// Protection engine: 16-bit and 64-bit guards over the covered prefix of a block, PI generation and PI checks.
module pln_pi_engine
  import pln_pkg::*;
#(
    parameter int unsigned UserW = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic en,  // every stage moves when set

    // INPUT BEAT
    input logic              in_valid,
    input logic [ DataW-1:0] in_data,
    input logic              in_first,
    input logic              in_last,
    input logic [       2:0] in_cover,      // dwords of the beat under the guard, 0 to 4
    input logic              in_lo,         // the PI starts in this beat
    input logic              in_hi,         // the PI ends in this beat
    input logic [       1:0] in_pi_dw,      // dword of the PI start within its first beat
    input logic              in_gen,
    input logic              in_check,
    input logic              in_pi64,
    input logic [       1:0] in_pit,
    input logic [       2:0] in_prchk,
    input logic [       5:0] in_sts,
    input logic [SrTagW-1:0] in_srtag,
    input logic [SrTagW-1:0] in_stag_mask,
    input logic [      15:0] in_lbat,
    input logic [      15:0] in_lbatm,
    input logic [ UserW-1:0] in_user,

    // OUTPUT BEAT
    output logic                out_valid,
    output logic    [DataW-1:0] out_data,
    output logic                out_first,
    output logic                out_last,
    output logic    [UserW-1:0] out_user,
    output status_t             out_status,  // with out_last
    output logic                busy
);

  localparam logic [15:0] CrcPoly = 16'h8BB7;
  localparam int unsigned Lanes = DataW / 32;

  typedef struct packed {
    logic              first;
    logic              last;
    logic [2:0]        dwords;
    logic              lo;
    logic              hi;
    logic [1:0]        pi_dw;
    logic              gen;
    logic              check;
    logic              pi64;
    logic [1:0]        pit;
    logic [2:0]        prchk;
    logic [5:0]        sts;
    logic [SrTagW-1:0] srtag;
    logic [SrTagW-1:0] stag_mask;
    logic [15:0]       lbat;
    logic [15:0]       lbatm;
    logic [UserW-1:0]  user;
  } side_t;

  typedef struct packed {
    logic guard;
    logic app;
    logic app_set;  // application tag not FFFFh
    logic ref_tag;
    logic stag;
    logic ref_set;  // reference tag bits not all ones
  } flags_t;

  typedef logic [15:0][DataW-1:0] beat_masks_t;
  typedef logic [15:0][15:0] crc_masks_t;

  // CRC-16 MASKS
  // Each function runs the bit-serial CRC on masks instead of bits, so bit k of
  // the result is the set of inputs whose XOR gives CRC bit k. Bytes go in
  // stream order, byte 0 first, each most significant bit first.
  function automatic beat_masks_t beat_masks();
    beat_masks_t crc;
    logic [DataW-1:0] feedback;
    crc = '0;
    for (int unsigned i = 0; i < DataW / 8; i++) begin
      for (int j = 7; j >= 0; j--) begin
        feedback = crc[15];
        feedback[8*i+j] = !feedback[8*i+j];
        crc = {crc[14:0], {DataW{1'b0}}};
        for (int unsigned k = 0; k < 16; k++) begin
          if (CrcPoly[k]) crc[k] = crc[k] ^ feedback;
        end
      end
    end
    return crc;
  endfunction

  function automatic crc_masks_t zero_masks(input int unsigned bytes);
    crc_masks_t crc;
    logic [15:0] feedback;
    for (int unsigned k = 0; k < 16; k++) crc[k] = 16'(1) << k;
    for (int unsigned i = 0; i < 8 * bytes; i++) begin
      feedback = crc[15];
      crc = {crc[14:0], 16'h0000};
      for (int unsigned k = 0; k < 16; k++) begin
        if (CrcPoly[k]) crc[k] = crc[k] ^ feedback;
      end
    end
    return crc;
  endfunction

  localparam beat_masks_t BeatMask = beat_masks();
  localparam crc_masks_t Zeros4Mask = zero_masks(4);
  localparam crc_masks_t Zeros8Mask = zero_masks(8);
  localparam crc_masks_t Zeros12Mask = zero_masks(12);
  localparam crc_masks_t Zeros16Mask = zero_masks(16);

  function automatic logic [15:0] crc_zeros(input logic [15:0] crc_in, input crc_masks_t mask);
    logic [15:0] crc;
    for (int unsigned k = 0; k < 16; k++) crc[k] = ^(crc_in & mask[k]);
    return crc;
  endfunction

  // Big-endian word of a lane, PI byte 4j in bits 31:24.
  function automatic logic [31:0] swap_bytes(input logic [31:0] word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  // STAGE 1: GUARD OF THE BEAT ALONE
  // The covered dwords are moved to the end of the beat behind zeros. Leading
  // zeros leave a zero CRC unchanged, so the result is the CRC of the covered
  // bytes alone.
  logic  [DataW-1:0] shifted;
  logic  [     15:0] part;
  logic  [     63:0] part64;
  logic              s1_valid;
  logic  [DataW-1:0] s1_data;
  logic  [     15:0] s1_part;
  logic  [     63:0] s1_part64;
  side_t             s1_side;
  side_t             in_side;

  always_comb begin
    case (in_cover)
      3'd1: shifted = {in_data[31:0], 96'h0};
      3'd2: shifted = {in_data[63:0], 64'h0};
      3'd3: shifted = {in_data[95:0], 32'h0};
      3'd4: shifted = in_data;
      default: shifted = '0;
    endcase
  end

  always_comb begin
    for (int unsigned k = 0; k < 16; k++) part[k] = ^(shifted & BeatMask[k]);
  end

  // CRC-64
  logic [63:0] crc64_prev;
  logic [63:0] crc64_next;

  pln_pi_crc64 u_crc64 (
      .data      (in_data),
      .dwords    (in_cover),
      .part      (part64),
      .crc_in    (crc64_prev),
      .crc_dwords(s1_side.dwords),
      .crc_part  (s1_part64),
      .crc_out   (crc64_next)
  );

  assign in_side = '{
          first: in_first,
          last: in_last,
          dwords: in_cover,
          lo: in_lo,
          hi: in_hi,
          pi_dw: in_pi_dw,
          gen: in_gen,
          check: in_check,
          pi64: in_pi64,
          pit: in_pit,
          prchk: in_prchk,
          sts: in_sts,
          srtag: in_srtag,
          stag_mask: in_stag_mask,
          lbat: in_lbat,
          lbatm: in_lbatm,
          user: in_user
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clr) s1_valid <= 1'b0;
    else if (en) s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      s1_data   <= in_data;
      s1_part   <= part;
      s1_part64 <= part64;
      s1_side   <= in_side;
    end
  end

  // STAGE 2: RUNNING GUARD
  // The running value is advanced over as many zero bytes as the beat covers
  // and the beat's own CRC is added. The CRC-64 register starts at all ones
  // and is inverted only where the guard is read.
  logic  [     15:0] crc_prev;
  logic  [     15:0] crc_next;
  logic              s2_valid;
  logic  [DataW-1:0] s2_data;
  logic  [     15:0] s2_crc;
  logic  [     63:0] s2_crc64;
  // The dword count is spent by stage 2; the record is kept whole for clarity.
  /* verilator lint_off UNUSEDSIGNAL */
  side_t             s2_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign crc_prev   = s1_side.first ? 16'h0000 : s2_crc;
  assign crc64_prev = s1_side.first ? '1 : s2_crc64;

  always_comb begin
    case (s1_side.dwords)
      3'd1: crc_next = crc_zeros(crc_prev, Zeros4Mask) ^ s1_part;
      3'd2: crc_next = crc_zeros(crc_prev, Zeros8Mask) ^ s1_part;
      3'd3: crc_next = crc_zeros(crc_prev, Zeros12Mask) ^ s1_part;
      3'd4: crc_next = crc_zeros(crc_prev, Zeros16Mask) ^ s1_part;
      default: crc_next = crc_prev;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      s2_valid <= 1'b0;
      s2_crc   <= '0;
      s2_crc64 <= '1;
    end else if (en) begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_crc   <= crc_next;
        s2_crc64 <= crc64_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en && s1_valid) begin
      s2_data <= s1_data;
      s2_side <= s1_side;
    end
  end

  // PI LANES OF THE BEAT
  // The beat is rotated so that PI dword j sits in lane j. A PI that straddles
  // two beats has lanes 0 to 3 - pi_dw in its first beat and the rest in the next.
  logic [Lanes-1:0][31:0] pi_word;  // big-endian
  logic [Lanes-1:0][ 1:0] lane_at;  // data lane of PI dword j
  logic [Lanes-1:0]       lane_here;
  logic [Lanes-1:0]       lane_pi;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      lane_at[j] = 2'(j) + s2_side.pi_dw;
      pi_word[j] = swap_bytes(s2_data[32*lane_at[j]+:32]);
      if (3'(j) + 3'(s2_side.pi_dw) < 3'(Lanes)) lane_here[j] = s2_side.lo;
      else lane_here[j] = s2_side.hi;
      lane_pi[j] = s2_side.pi64 || (j < 2);
    end
  end

  // PI FIELDS
  logic [      63:0] guard_want;
  logic [      63:0] guard_field;
  logic [      15:0] app_field;
  logic [SrTagW-1:0] space_field;
  logic [       1:0] guard_here;  // halves 63:32 and 31:0
  logic              app_here;
  logic [       1:0] space_here;  // parts 47:32 and 31:0
  logic [SrTagW-1:0] space_mask;
  logic [SrTagW-1:0] ref_mask;
  logic [SrTagW-1:0] space_diff;

  always_comb begin
    if (s2_side.pi64) begin
      guard_want  = ~s2_crc64;
      guard_field = {pi_word[0], pi_word[1]};
      app_field   = pi_word[2][31:16];
      space_field = {pi_word[2][15:0], pi_word[3]};
      guard_here  = {lane_here[0], lane_here[1]};
      app_here    = lane_here[2];
      space_here  = {lane_here[2], lane_here[3]};
    end else begin
      guard_want  = {48'h0, s2_crc};
      guard_field = {48'h0, pi_word[0][31:16]};
      app_field   = pi_word[0][15:0];
      space_field = {16'h0, pi_word[1]};
      guard_here  = {1'b0, lane_here[0]};
      app_here    = lane_here[0];
      space_here  = {1'b0, lane_here[1]};
    end
  end

  assign space_mask = {{16{space_here[1]}}, {32{space_here[0]}}};
  assign ref_mask   = pi_ref_mask(s2_side.pi64, s2_side.sts);
  assign space_diff = (space_field ^ s2_side.srtag) & space_mask;

  // GENERATE
  logic [Lanes-1:0][31:0] gen_word;  // big-endian

  always_comb begin
    gen_word[0] = s2_side.pi64 ? guard_want[63:32] : {guard_want[15:0], s2_side.lbat};
    gen_word[1] = s2_side.pi64 ? guard_want[31:0] : s2_side.srtag[31:0];
    gen_word[2] = {s2_side.lbat, s2_side.srtag[47:32]};
    gen_word[3] = s2_side.srtag[31:0];
  end

  always_comb begin
    out_data = s2_data;
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (s2_side.gen && lane_here[j] && lane_pi[j]) begin
        out_data[32*lane_at[j]+:32] = swap_bytes(gen_word[j]);
      end
    end
  end

  // CHECK
  // Each beat of the PI compares the fields it holds. The flags of the first
  // beat are kept, and the result is formed on the beat where the PI ends.
  flags_t  flags_beat;
  flags_t  flags_q;
  flags_t  flags;
  logic    escape;
  logic    guard_fail;
  logic    app_fail;
  logic    ref_fail;
  logic    stag_fail;
  status_t st_now;
  status_t st_q;

  assign flags_beat = '{
          guard:
          (
          guard_here[1] && (guard_field[63:32] != guard_want[63:32])
          ) || (
          guard_here[0] && (guard_field[31:0] != guard_want[31:0])
          ),
          app: app_here && (((app_field ^ s2_side.lbat) & s2_side.lbatm) != 16'h0000),
          app_set: app_here && (app_field != 16'hFFFF),
          ref_tag: (space_diff & ref_mask) != '0,
          stag: (space_diff & s2_side.stag_mask) != '0,
          ref_set: (~space_field & space_mask & ref_mask) != '0
      };
  assign flags = (s2_side.lo || !s2_side.hi) ? flags_beat : flags_beat | flags_q;

  assign escape = !flags.app_set && ((s2_side.pit != 2'd3) || !flags.ref_set);
  assign guard_fail = s2_side.prchk[2] && flags.guard;
  assign app_fail = s2_side.prchk[1] && flags.app;
  assign ref_fail = s2_side.prchk[0] && flags.ref_tag;
  assign stag_fail = flags.stag;

  always_comb begin
    if (!s2_side.check || escape) st_now = ST_SUCCESS;
    else if (guard_fail) st_now = ST_GUARD_CHECK;
    else if (app_fail) st_now = ST_APPTAG_CHECK;
    else if (ref_fail) st_now = ST_REFTAG_CHECK;
    else if (stag_fail) st_now = ST_STAG_CHECK;
    else st_now = ST_SUCCESS;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      flags_q <= '0;
      st_q    <= ST_SUCCESS;
    end else if (en && s2_valid) begin
      if (s2_side.lo) flags_q <= flags_beat;
      if (s2_side.hi) st_q <= st_now;
      else if (s2_side.first) st_q <= ST_SUCCESS;
    end
  end

  // OUTPUT
  assign out_valid  = s2_valid;
  assign out_first  = s2_side.first;
  assign out_last   = s2_side.last;
  assign out_user   = s2_side.user;
  assign out_status = s2_side.hi ? st_now : s2_side.first ? ST_SUCCESS : st_q;
  assign busy       = s1_valid || s2_valid;

endmodule
