// Formal harness of a guard CRC beat update against the bit-serial CRC of its guard format.
module fv_pi_crc #(
    parameter  bit          Crc64  = 1'b1,            // CRC-64/NVME, else CRC-16 T10-DIF
    parameter  int unsigned Dwords = 4,
    localparam int unsigned Width  = Crc64 ? 64 : 16
) (
    input logic             clk,
    input logic [    127:0] data,
    input logic             first,
    input logic [Width-1:0] crc_in
);

  // REFERENCE CONSTANTS
  // The CRC-64 runs reflected, so its polynomial is given here bit-reversed.
  localparam logic [63:0] Poly64Refl = 64'h9A6C_9329_AC4B_C9B5;
  localparam logic [15:0] Poly16 = 16'h8BB7;
  localparam logic [Width-1:0] Init = Crc64 ? '1 : '0;
  localparam logic [Width-1:0] XorOut = Crc64 ? '1 : '0;
  localparam logic [Width-1:0] Check = Crc64 ? 64'hAE8B_1486_0A79_9888 : 16'hD0DB;

  logic [Width-1:0] part;
  logic [Width-1:0] crc_out;
  logic [Width-1:0] guard;

  // Both stages are joined, so one step covers the whole beat update.
  pln_pi_crc #(
      .Width  (Width),
      .Poly   (Crc64 ? 64'hAD93_D235_94C9_3659 : 16'h8BB7),
      .Reflect(Crc64),
      .Init   (Init),
      .XorOut (XorOut)
  ) u_dut (
      .data      (data),
      .dwords    (3'(Dwords)),
      .part      (part),
      .crc_first (first),
      .crc_in    (crc_in),
      .crc_dwords(3'(Dwords)),
      .crc_part  (part),
      .crc_out   (crc_out),
      .guard     (guard)
  );

  // REFERENCE
  // Stream byte i is bytes[8i+7:8i]. The CRC-64 takes each byte least
  // significant bit first and the CRC-16 most significant bit first.
  function automatic logic [Width-1:0] serial_crc(
      input logic [Width-1:0] crc_start, input logic [127:0] bytes, input int unsigned count);
    logic [Width-1:0] crc;
    logic             feedback;
    crc = crc_start;
    for (int unsigned i = 0; i < count; i++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        if (Crc64) begin
          feedback = crc[0] ^ bytes[8*i+j];
          crc = crc >> 1;
          if (feedback) crc = crc ^ Width'(Poly64Refl);
        end else begin
          feedback = crc[Width-1] ^ bytes[8*i+7-j];
          crc = crc << 1;
          if (feedback) crc = crc ^ Width'(Poly16);
        end
      end
    end
    return crc;
  endfunction

  // The reference must give the check value of its format for "123456789".
  if ((serial_crc(Init, 128'h39_3837_3635_3433_3231, 9) ^ XorOut) != Check) begin : g_check
    $error("fv_pi_crc: the reference misses the check value of its guard format");
  end

  logic [Width-1:0] expected;

  assign expected = serial_crc(first ? Init : crc_in, data, 4 * Dwords);

  // One assertion per bit keeps every miter output linear, which the BDD
  // collapse of the proof needs. Their OR would not be.
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < Width; k++) begin
      assert (crc_out[k] == expected[k]);
      assert (guard[k] == (crc_in[k] ^ XorOut[k]));
    end
  end

endmodule
