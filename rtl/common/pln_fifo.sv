// Flop FIFO with first-word fall-through output.
module pln_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit FreeWrite = 1'b0,  // the free slot takes in_data whenever there is room
    localparam int unsigned CntW = $clog2(Depth + 1)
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

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Slots = 1 << PtrW;

  logic [Width-1:0] mem    [Depth];
  logic [ PtrW-1:0] rd_ptr;
  logic [ PtrW-1:0] wr_ptr;
  logic             push;
  logic             pop;

  assign in_ready  = (count != CntW'(Depth));
  assign out_valid = (count != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // READ
  // The pointers wrap at Depth - 1. A depth that is not a power of two is
  // read through a copy padded to a power of two. A padded word copies the
  // word whose index keeps only the bits set in Depth - 1, so the mux levels
  // it adds choose between equal words and drop out.
  if (Slots == Depth) begin : g_read
    assign out_data = mem[rd_ptr];
  end else begin : g_read_padded
    logic [Width-1:0] slot[Slots];

    always_comb begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (i < Depth) slot[i] = mem[i];
        else slot[i] = mem[i&(Depth-1)];
      end
    end

    assign out_data = slot[rd_ptr];
  end

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  // STORAGE
  // With FreeWrite the write enable of the storage is in_ready alone, which
  // keeps a late in_valid off its fan-out. The slot at wr_ptr holds no entry
  // until a push, but out_data of an empty FIFO then shows what it took.
  logic store;

  assign store = FreeWrite ? in_ready : push;

  always_ff @(posedge clk) begin
    if (store) mem[wr_ptr] <= in_data;
  end

endmodule
