// Formal harness of the CRC-64 beat update against the bit-serial reflected CRC-64.
module fv_pi_crc64 #(
    parameter int unsigned Dwords = 4
) (
    input logic         clk,
    input logic [127:0] data,
    input logic [ 63:0] crc_in
);

  localparam logic [63:0] PolyRefl = 64'h9A6C_9329_AC4B_C9B5;

  logic [63:0] part;
  logic [63:0] crc_out;

  // Both stages are joined, so one step covers the whole beat update.
  pln_pi_crc64 u_dut (
      .data      (data),
      .dwords    (3'(Dwords)),
      .part      (part),
      .crc_in    (crc_in),
      .crc_dwords(3'(Dwords)),
      .crc_part  (part),
      .crc_out   (crc_out)
  );

  // REFERENCE
  // Stream byte i is data[8i+7:8i], taken least significant bit first.
  function automatic logic [63:0] serial_crc(input logic [63:0] crc_start,
                                             input logic [127:0] bytes);
    logic [63:0] crc;
    logic        feedback;
    crc = crc_start;
    for (int unsigned i = 0; i < 4 * Dwords; i++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        feedback = crc[0] ^ bytes[8*i+j];
        crc = crc >> 1;
        if (feedback) crc = crc ^ PolyRefl;
      end
    end
    return crc;
  endfunction

  logic [63:0] expected;

  assign expected = serial_crc(crc_in, data);

  // One assertion per bit keeps every miter output linear, which the BDD
  // collapse of the proof needs. Their OR would not be.
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < 64; k++) assert (crc_out[k] == expected[k]);
  end

endmodule
