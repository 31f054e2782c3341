// Guard CRC update for one beat, split into the two engine stages.
module pln_pi_crc
  import pln_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter logic [Width-1:0] Poly = 64'hAD93_D235_94C9_3659,  // normal form
    parameter bit Reflect = 1'b1,  // input and output reflected
    parameter logic [Width-1:0] Init = '1,
    parameter logic [Width-1:0] XorOut = '1
) (
    // STAGE 1
    input  logic [DataW-1:0] data,
    input  logic [      2:0] dwords,  // leading dwords of the beat under the guard, 0 to 4
    output logic [Width-1:0] part,    // CRC of the covered bytes alone, from a zero register

    // STAGE 2
    input  logic             crc_first,   // first beat of a block, start from Init
    input  logic [Width-1:0] crc_in,      // running register, before the final XOR
    input  logic [      2:0] crc_dwords,
    input  logic [Width-1:0] crc_part,
    output logic [Width-1:0] crc_out,
    output logic [Width-1:0] guard        // crc_in with the final XOR
);

  typedef logic [Width-1:0][DataW-1:0] beat_masks_t;
  typedef logic [Width-1:0][Width-1:0] crc_masks_t;

  function automatic logic [Width-1:0] reverse(input logic [Width-1:0] bits);
    logic [Width-1:0] turned;
    for (int unsigned k = 0; k < Width; k++) turned[k] = bits[Width-1-k];
    return turned;
  endfunction

  // A reflected register shifts right against the reversed polynomial and
  // feeds back from bit 0. Otherwise it shifts left and feeds back from the top.
  localparam logic [Width-1:0] PolyReg = Reflect ? reverse(Poly) : Poly;
  localparam int unsigned Top = Reflect ? 0 : Width - 1;

  // CRC MASKS
  // The bit-serial CRC runs on masks instead of bits, so bit k of the result is
  // the set of inputs whose XOR gives register bit k. Bytes go in stream order,
  // byte 0 first, each least significant bit first when reflected and most
  // significant bit first otherwise.
  function automatic beat_masks_t beat_masks();
    beat_masks_t crc;
    logic [DataW-1:0] feedback;
    int unsigned j;
    crc = '0;
    for (int unsigned i = 0; i < DataW / 8; i++) begin
      for (int unsigned n = 0; n < 8; n++) begin
        j = Reflect ? n : 7 - n;
        feedback = crc[Top];
        feedback[8*i+j] = !feedback[8*i+j];
        if (Reflect) crc = {{DataW{1'b0}}, crc[Width-1:1]};
        else crc = {crc[Width-2:0], {DataW{1'b0}}};
        for (int unsigned k = 0; k < Width; k++) begin
          if (PolyReg[k]) crc[k] = crc[k] ^ feedback;
        end
      end
    end
    return crc;
  endfunction

  function automatic crc_masks_t zero_masks(input int unsigned bytes);
    crc_masks_t crc;
    logic [Width-1:0] feedback;
    for (int unsigned k = 0; k < Width; k++) crc[k] = Width'(1) << k;
    for (int unsigned i = 0; i < 8 * bytes; i++) begin
      feedback = crc[Top];
      if (Reflect) crc = {{Width{1'b0}}, crc[Width-1:1]};
      else crc = {crc[Width-2:0], {Width{1'b0}}};
      for (int unsigned k = 0; k < Width; k++) begin
        if (PolyReg[k]) crc[k] = crc[k] ^ feedback;
      end
    end
    return crc;
  endfunction

  localparam beat_masks_t BeatMask = beat_masks();
  localparam crc_masks_t Zeros4Mask = zero_masks(4);
  localparam crc_masks_t Zeros8Mask = zero_masks(8);
  localparam crc_masks_t Zeros12Mask = zero_masks(12);
  localparam crc_masks_t Zeros16Mask = zero_masks(16);

  function automatic logic [Width-1:0] crc_zeros(input logic [Width-1:0] crc_prev,
                                                 input crc_masks_t mask);
    logic [Width-1:0] crc;
    for (int unsigned k = 0; k < Width; k++) crc[k] = ^(crc_prev & mask[k]);
    return crc;
  endfunction

  // STAGE 1: COVERED BYTES ALONE
  // Leading zero bytes leave a zero register unchanged, so the covered dwords
  // are moved to the end of the beat.
  logic [DataW-1:0] shifted;

  always_comb begin
    case (dwords)
      3'd1: shifted = {data[31:0], 96'h0};
      3'd2: shifted = {data[63:0], 64'h0};
      3'd3: shifted = {data[95:0], 32'h0};
      3'd4: shifted = data;
      default: shifted = '0;
    endcase
  end

  always_comb begin
    for (int unsigned k = 0; k < Width; k++) part[k] = ^(shifted & BeatMask[k]);
  end

  // STAGE 2: RUNNING REGISTER
  logic [Width-1:0] crc_start;

  assign crc_start = crc_first ? Init : crc_in;

  always_comb begin
    case (crc_dwords)
      3'd1: crc_out = crc_zeros(crc_start, Zeros4Mask) ^ crc_part;
      3'd2: crc_out = crc_zeros(crc_start, Zeros8Mask) ^ crc_part;
      3'd3: crc_out = crc_zeros(crc_start, Zeros12Mask) ^ crc_part;
      3'd4: crc_out = crc_zeros(crc_start, Zeros16Mask) ^ crc_part;
      default: crc_out = crc_start;
    endcase
  end

  assign guard = crc_in ^ XorOut;

endmodule
