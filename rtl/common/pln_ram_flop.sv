// Flop array with one registered read port and one masked write port.
module pln_ram_flop #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_mask,
    input  logic [Width-1:0] wr_data
);

  localparam int unsigned Rows = 1 << AddrW;

  logic [Width-1:0] mem     [Depth];
  logic [Width-1:0] rd_word;

  // READ
  // A read of the address written in the same cycle returns the old word.
  // A depth that is not a power of two is read through a copy padded to a
  // power of two. A padded word copies the word whose index keeps only the
  // bits set in Depth - 1, so the mux levels it adds choose between equal
  // words and drop out.
  if (Rows == Depth) begin : g_read
    assign rd_word = mem[rd_addr];
  end else begin : g_read_padded
    logic [Width-1:0] row[Rows];

    always_comb begin
      for (int unsigned i = 0; i < Rows; i++) begin
        if (i < Depth) row[i] = mem[i];
        else row[i] = mem[i&(Depth-1)];
      end
    end

    assign rd_word = row[rd_addr];
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= rd_word;
  end

  // WRITE
  // Each row has its own write enable, so the masked write reads no row past the end.
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (wr_en && wr_addr == AddrW'(i)) mem[i] <= (mem[i] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

endmodule
