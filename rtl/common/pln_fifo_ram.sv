// FIFO held in a register file macro, with first-word fall-through from a two-entry output buffer.
module pln_fifo_ram #(
    parameter  int unsigned Width = 9,
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Lanes = 4,                 // entries packed in one RAM word, at most
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clr,        // synchronous flush
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data,
    output logic [ CntW-1:0] count
);

  // A shallow FIFO packs fewer lanes, so that it still has two words.
  localparam int unsigned WordLanes = (2 * Lanes > Depth) ? Depth / 2 : Lanes;
  localparam int unsigned Words = Depth / WordLanes;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LaneW = (WordLanes > 1) ? $clog2(WordLanes) : 1;
  localparam int unsigned WordW = (Words > 1) ? $clog2(Words) : 1;
  localparam int unsigned RamW = WordLanes * Width;

  if (Depth != (1 << PtrW) || Lanes != (1 << $clog2(Lanes)) || Depth < 2) begin : g_bad_size
    $error("pln_fifo_ram: Depth and Lanes must be powers of two and Depth at least 2");
  end

  logic                        push;
  logic                        pop;
  logic                        bypass;  // push straight into the output buffer
  logic [      1:0]            bypass_slot;
  logic                        ram_push;
  logic                        ram_read;
  logic [   PtrW:0]            ram_count;  // entries in the RAM, not yet read
  logic [ PtrW-1:0]            wr_ptr;
  logic [ PtrW-1:0]            wr_ptr_inc;
  logic [ PtrW-1:0]            rd_ptr;
  logic                        rd_pending;  // RAM word arrives this cycle
  logic [LaneW-1:0]            rd_lane;
  logic [ RamW-1:0]            ram_rd_data;
  logic [ RamW-1:0]            ram_wr_mask;
  logic [ RamW-1:0]            ram_wr_data;
  logic [      1:0][Width-1:0] buffer;
  logic [      1:0]            buffer_count;
  logic [      1:0]            buffer_kept;  // after this cycle's pop
  logic [Width-1:0]            buffer_data;

  // Lanes and words are the low and high bits of a pointer.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LaneW-1:0] lane_of(input logic [PtrW-1:0] ptr);
    return (WordLanes > 1) ? LaneW'(ptr) : '0;
  endfunction

  function automatic logic [WordW-1:0] word_of(input logic [PtrW-1:0] ptr);
    return WordW'(ptr >> $clog2(WordLanes));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // HANDSHAKES
  assign in_ready    = count != CntW'(Depth);
  assign out_valid   = buffer_count != '0;
  assign out_data    = buffer[0];
  assign push        = in_valid && in_ready;
  assign pop         = out_valid && out_ready;
  assign buffer_kept = buffer_count - 2'(pop);

  // An entry bypasses the RAM only when the RAM holds nothing older. A word on
  // its way out of the RAM lands in the buffer first and the push behind it,
  // which keeps the order without a bubble.
  assign bypass_slot = buffer_kept + 2'(rd_pending);
  assign bypass      = push && ram_count == '0 && bypass_slot < 2'd2;
  assign ram_push    = push && !bypass;

  // A word is read only when its entry will find room in the buffer.
  assign ram_read    = ram_count != '0 && (buffer_kept + 2'(rd_pending)) < 2'd2;

  // COUNTS AND POINTERS
  // The push settles late, so it selects a pointer that was stepped from the
  // register rather than carrying into the increment.
  assign wr_ptr_inc  = wr_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      count      <= '0;
      ram_count  <= '0;
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      rd_pending <= 1'b0;
    end else begin
      count      <= count + CntW'(push) - CntW'(pop);
      ram_count  <= ram_count + (PtrW + 1)'(ram_push) - (PtrW + 1)'(ram_read);
      rd_pending <= ram_read;
      if (ram_push) wr_ptr <= wr_ptr_inc;
      if (ram_read) rd_ptr <= rd_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) rd_lane <= lane_of(rd_ptr);
  end

  // STORAGE
  // Each entry is written into its own lane through the bit mask. A read of
  // the word being written returns the old word, which is safe because only
  // lanes written in earlier cycles are read.
  always_comb begin
    ram_wr_mask = '0;
    ram_wr_mask[lane_of(wr_ptr)*Width+:Width] = '1;
    ram_wr_data = {Lanes{in_data}};
  end

  pln_ram_1r1w #(
      .Depth   (Words),
      .Width   (RamW),
      .FlopBits(0)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(word_of(rd_ptr)),
      .rd_data(ram_rd_data),
      .wr_en  (ram_push),
      .wr_addr(word_of(wr_ptr)),
      .wr_mask(ram_wr_mask),
      .wr_data(ram_wr_data)
  );

  // OUTPUT BUFFER
  // The RAM word is registered here before any consumer sees it.
  assign buffer_data = ram_rd_data[rd_lane*Width+:Width];

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      buffer_count <= '0;
    end else begin
      buffer_count <= buffer_kept + 2'(rd_pending) + 2'(bypass);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) buffer[0] <= buffer[1];
    if (rd_pending) buffer[buffer_kept[0]] <= buffer_data;
    if (bypass) buffer[bypass_slot[0]] <= in_data;
  end

endmodule
