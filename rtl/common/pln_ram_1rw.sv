// Single-port RAM with a one-cycle read; arrays over 4,096 bits are built from SRAM macros.
module pln_ram_1rw #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;

  if (Depth * Width > FlopBits) begin : g_macro
    pln_ram_1rw_tiles #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flop
    localparam int unsigned Rows = 1 << AddrW;

    logic [Width-1:0] mem     [Depth];
    logic [Width-1:0] rd_word;

    // A depth that is not a power of two is read through a copy padded to a
    // power of two. A padded word copies the word whose index keeps only the
    // bits set in Depth - 1, so the mux levels it adds choose between equal
    // words and drop out.
    if (Rows == Depth) begin : g_read
      assign rd_word = mem[addr];
    end else begin : g_read_padded
      logic [Width-1:0] row[Rows];

      always_comb begin
        for (int unsigned i = 0; i < Rows; i++) begin
          if (i < Depth) row[i] = mem[i];
          else row[i] = mem[i&(Depth-1)];
        end
      end

      assign rd_word = row[addr];
    end

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) mem[addr] <= wdata;
        else rdata <= rd_word;
      end
    end
  end

endmodule
