// CRC-64/NVME guard update for one beat, split into the two engine stages.
module pln_pi_crc64
  import pln_pkg::*;
(
    // STAGE 1
    input  logic [DataW-1:0] data,
    input  logic [      2:0] dwords,  // leading dwords of the beat under the guard, 0 to 4
    output logic [     63:0] part,    // CRC of the covered bytes alone, from a zero register

    // STAGE 2
    input  logic [63:0] crc_in,     // running register, before the final XOR
    input  logic [ 2:0] crc_dwords,
    input  logic [63:0] crc_part,
    output logic [63:0] crc_out
);

  // Reflected form of AD93D235_94C93659h, for a register that shifts right.
  localparam logic [63:0] PolyRefl = 64'h9A6C_9329_AC4B_C9B5;

  typedef logic [63:0][DataW-1:0] beat_masks_t;
  typedef logic [63:0][63:0] crc_masks_t;

  // CRC MASKS
  // The bit-serial CRC runs on masks instead of bits, so bit k of the result is
  // the set of inputs whose XOR gives register bit k. Bytes go in stream order,
  // byte 0 first, each least significant bit first.
  function automatic beat_masks_t beat_masks();
    beat_masks_t crc;
    logic [DataW-1:0] feedback;
    crc = '0;
    for (int unsigned i = 0; i < DataW / 8; i++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        feedback = crc[0];
        feedback[8*i+j] = !feedback[8*i+j];
        crc = {{DataW{1'b0}}, crc[63:1]};
        for (int unsigned k = 0; k < 64; k++) begin
          if (PolyRefl[k]) crc[k] = crc[k] ^ feedback;
        end
      end
    end
    return crc;
  endfunction

  function automatic crc_masks_t zero_masks(input int unsigned bytes);
    crc_masks_t crc;
    logic [63:0] feedback;
    for (int unsigned k = 0; k < 64; k++) crc[k] = 64'(1) << k;
    for (int unsigned i = 0; i < 8 * bytes; i++) begin
      feedback = crc[0];
      crc = {64'h0, crc[63:1]};
      for (int unsigned k = 0; k < 64; k++) begin
        if (PolyRefl[k]) crc[k] = crc[k] ^ feedback;
      end
    end
    return crc;
  endfunction

  localparam beat_masks_t BeatMask = beat_masks();
  localparam crc_masks_t Zeros4Mask = zero_masks(4);
  localparam crc_masks_t Zeros8Mask = zero_masks(8);
  localparam crc_masks_t Zeros12Mask = zero_masks(12);
  localparam crc_masks_t Zeros16Mask = zero_masks(16);

  function automatic logic [63:0] crc_zeros(input logic [63:0] crc_prev, input crc_masks_t mask);
    logic [63:0] crc;
    for (int unsigned k = 0; k < 64; k++) crc[k] = ^(crc_prev & mask[k]);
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
    for (int unsigned k = 0; k < 64; k++) part[k] = ^(shifted & BeatMask[k]);
  end

  // STAGE 2: RUNNING REGISTER
  always_comb begin
    case (crc_dwords)
      3'd1: crc_out = crc_zeros(crc_in, Zeros4Mask) ^ crc_part;
      3'd2: crc_out = crc_zeros(crc_in, Zeros8Mask) ^ crc_part;
      3'd3: crc_out = crc_zeros(crc_in, Zeros12Mask) ^ crc_part;
      3'd4: crc_out = crc_zeros(crc_in, Zeros16Mask) ^ crc_part;
      default: crc_out = crc_in;
    endcase
  end

endmodule
