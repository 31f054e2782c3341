// Protection engine: T10-DIF guard over the covered prefix of a block, PI generation and PI checks.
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
    input logic             in_valid,
    input logic [DataW-1:0] in_data,
    input logic             in_first,
    input logic             in_last,
    input logic [      2:0] in_cover,   // dwords of the beat under the guard, 0 to 4
    input logic             in_lo,      // PI bytes 0 to 3 sit in dword in_lo_dw
    input logic [      1:0] in_lo_dw,
    input logic             in_hi,      // PI bytes 4 to 7 sit in dword in_hi_dw
    input logic [      1:0] in_hi_dw,
    input logic             in_gen,
    input logic             in_check,
    input logic [      1:0] in_pit,
    input logic [      2:0] in_prchk,
    input logic [     31:0] in_reftag,
    input logic [     15:0] in_lbat,
    input logic [     15:0] in_lbatm,
    input logic [UserW-1:0] in_user,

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

  typedef struct packed {
    logic             first;
    logic             last;
    logic [2:0]       dwords;
    logic             lo;
    logic [1:0]       lo_dw;
    logic             hi;
    logic [1:0]       hi_dw;
    logic             gen;
    logic             check;
    logic [1:0]       pit;
    logic [2:0]       prchk;
    logic [31:0]      reftag;
    logic [15:0]      lbat;
    logic [15:0]      lbatm;
    logic [UserW-1:0] user;
  } side_t;

  typedef logic [15:0][DataW-1:0] beat_masks_t;
  typedef logic [15:0][15:0] crc_masks_t;

  // CRC MASKS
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

  // STAGE 1: GUARD OF THE BEAT ALONE
  // The covered dwords are moved to the end of the beat behind zeros. Leading
  // zeros leave a zero CRC unchanged, so the result is the CRC of the covered
  // bytes alone.
  logic  [DataW-1:0] shifted;
  logic  [     15:0] part;
  logic              s1_valid;
  logic  [DataW-1:0] s1_data;
  logic  [     15:0] s1_part;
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

  assign in_side = '{
          first: in_first,
          last: in_last,
          dwords: in_cover,
          lo: in_lo,
          lo_dw: in_lo_dw,
          hi: in_hi,
          hi_dw: in_hi_dw,
          gen: in_gen,
          check: in_check,
          pit: in_pit,
          prchk: in_prchk,
          reftag: in_reftag,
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
      s1_data <= in_data;
      s1_part <= part;
      s1_side <= in_side;
    end
  end

  // STAGE 2: RUNNING GUARD
  // The running value is advanced over as many zero bytes as the beat covers
  // and the beat's own CRC is added.
  logic  [     15:0] crc_prev;
  logic  [     15:0] crc_next;
  logic              s2_valid;
  logic  [DataW-1:0] s2_data;
  logic  [     15:0] s2_crc;
  // The dword count is spent by stage 2; the record is kept whole for clarity.
  /* verilator lint_off UNUSEDSIGNAL */
  side_t             s2_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign crc_prev = s1_side.first ? 16'h0000 : s2_crc;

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
    end else if (en) begin
      s2_valid <= s1_valid;
      if (s1_valid) s2_crc <= crc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (en && s1_valid) begin
      s2_data <= s1_data;
      s2_side <= s1_side;
    end
  end

  // PI FIELDS OF THE BEAT
  // The fields are big-endian: the most significant byte sits in the lowest lane.
  logic [31:0] lo_word;
  logic [31:0] hi_word;
  logic [15:0] guard_field;
  logic [15:0] app_field;
  logic [31:0] ref_field;
  logic [31:0] gen_lo;
  logic [31:0] gen_hi;

  assign lo_word = s2_data[32*s2_side.lo_dw+:32];
  assign hi_word = s2_data[32*s2_side.hi_dw+:32];
  assign guard_field = {lo_word[7:0], lo_word[15:8]};
  assign app_field = {lo_word[23:16], lo_word[31:24]};
  assign ref_field = {hi_word[7:0], hi_word[15:8], hi_word[23:16], hi_word[31:24]};
  assign gen_lo = {s2_side.lbat[7:0], s2_side.lbat[15:8], s2_crc[7:0], s2_crc[15:8]};
  assign gen_hi = {
    s2_side.reftag[7:0], s2_side.reftag[15:8], s2_side.reftag[23:16], s2_side.reftag[31:24]
  };

  // GENERATE
  always_comb begin
    out_data = s2_data;
    if (s2_side.gen && s2_side.lo) out_data[32*s2_side.lo_dw+:32] = gen_lo;
    if (s2_side.gen && s2_side.hi) out_data[32*s2_side.hi_dw+:32] = gen_hi;
  end

  // CHECK
  // Guard and application tag are kept from the beat holding PI bytes 0 to 3;
  // the result is formed on the beat holding the reference tag.
  logic    guard_bad_q;
  logic [15:0] app_q;
  logic    guard_bad;
  logic [15:0] app_tag;
  logic    escape;
  logic    guard_fail;
  logic    app_fail;
  logic    ref_fail;
  status_t st_now;
  status_t st_q;

  assign guard_bad = s2_side.lo ? (guard_field != s2_crc) : guard_bad_q;
  assign app_tag = s2_side.lo ? app_field : app_q;
  assign escape = (s2_side.pit == 2'd3) ? (app_tag == 16'hFFFF) && (ref_field == 32'hFFFF_FFFF) :
      (app_tag == 16'hFFFF);
  assign guard_fail = s2_side.prchk[2] && guard_bad;
  assign app_fail = s2_side.prchk[1] && (((app_tag ^ s2_side.lbat) & s2_side.lbatm) != 16'h0000);
  assign ref_fail = s2_side.prchk[0] && (ref_field != s2_side.reftag);

  always_comb begin
    if (!s2_side.check || escape) st_now = ST_SUCCESS;
    else if (guard_fail) st_now = ST_GUARD_CHECK;
    else if (app_fail) st_now = ST_APPTAG_CHECK;
    else if (ref_fail) st_now = ST_REFTAG_CHECK;
    else st_now = ST_SUCCESS;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      guard_bad_q <= 1'b0;
      app_q       <= '0;
      st_q        <= ST_SUCCESS;
    end else if (en && s2_valid) begin
      if (s2_side.lo) begin
        guard_bad_q <= guard_bad;
        app_q       <= app_tag;
      end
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
