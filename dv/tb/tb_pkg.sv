package tb_pkg;

  // RANDOM NUMBERS
  // Every model draws from its own generator seeded from +seed, so a run
  // repeats exactly in any simulator.
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed, longint unsigned salt);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + salt * 64'hBF58_476D_1CE4_E5B9 + 64'h1;
      if (state == 0) state = 64'h1;
      void'(next64());
      void'(next64());
    endfunction

    function longint unsigned next64();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned next32();
      longint unsigned value;
      value = next64();
      return value[63:32];
    endfunction

    // uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + (next32() % (high - low + 1));
    endfunction

    function bit chance(int unsigned percent);
      return (next32() % 100) < percent;
    endfunction
  endclass

  function automatic int unsigned plusarg_int(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // T10-DIF GUARD
  // CRC-16, polynomial 8BB7h, initial value 0, no reflection.
  function automatic bit [15:0] crc16_byte(bit [15:0] crc, bit [7:0] data);
    crc = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) crc = crc[15] ? ((crc << 1) ^ 16'h8BB7) : (crc << 1);
    return crc;
  endfunction

  // NVME REGISTERS
  localparam int unsigned RegCap = 'h00;
  localparam int unsigned RegVs = 'h08;
  localparam int unsigned RegIntms = 'h0C;
  localparam int unsigned RegIntmc = 'h10;
  localparam int unsigned RegCc = 'h14;
  localparam int unsigned RegCsts = 'h1C;
  localparam int unsigned RegNssr = 'h20;
  localparam int unsigned RegAqa = 'h24;
  localparam int unsigned RegAsq = 'h28;
  localparam int unsigned RegAcq = 'h30;
  localparam int unsigned RegDoorbell = 'h1000;
  localparam int unsigned RegMsixTable = 'h2000;
  localparam int unsigned RegMsixPba = 'h3000;

  // STATUS FIELD OF A CQE, DW3 BITS 31:17
  function automatic string status_text(int unsigned status);
    return
        $sformatf("sct %0h sc %02h%s", (status >> 8) & 7, status & 'hFF, status[14] ? " dnr" : "");
  endfunction

  localparam int unsigned StSuccess = 'h000;

  // SUBMISSION QUEUE ENTRY
  typedef int sqe_t[16];

  function automatic void sqe_init(inout sqe_t sqe, input int unsigned opcode,
                                   input int unsigned nsid);
    foreach (sqe[i]) sqe[i] = 0;
    sqe[0] = opcode & 'hFF;
    sqe[1] = nsid;
  endfunction

  function automatic void sqe_prp(inout sqe_t sqe, input longint unsigned prp1,
                                  input longint unsigned prp2);
    sqe[6] = prp1[31:0];
    sqe[7] = prp1[63:32];
    sqe[8] = prp2[31:0];
    sqe[9] = prp2[63:32];
  endfunction

  function automatic void sqe_mptr(inout sqe_t sqe, input longint unsigned mptr);
    sqe[4] = mptr[31:0];
    sqe[5] = mptr[63:32];
  endfunction

  function automatic void sqe_lba(inout sqe_t sqe, input longint unsigned slba,
                                  input int unsigned blocks);
    sqe[10] = slba[31:0];
    sqe[11] = slba[63:32];
    sqe[12] = (sqe[12] & 32'hFFFF_0000) | ((blocks - 1) & 'hFFFF);
  endfunction

endpackage
