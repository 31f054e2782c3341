// AR and AW register slice like pln_skid, whose spare entry is dropped under halt.
module pln_dma_slice #(
    parameter int unsigned Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clr,
    input  logic             halt,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data,
    output logic             spare_drop  // the request in the spare entry is dropped
);

  logic [Width-1:0] main_data;
  logic [Width-1:0] spare_data;
  logic             main_valid;
  logic             spare_valid;

  assign in_ready   = !spare_valid;
  assign out_valid  = main_valid;
  assign out_data   = main_data;
  assign spare_drop = halt && spare_valid;

  // CONTROL
  // The request in the main entry is already on the bus and stays until it is
  // taken. The spare one was never shown, so under halt it is dropped rather
  // than shown after the main one is taken.
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (!main_valid || out_ready) begin
        main_valid  <= spare_valid ? !halt : in_valid;
        spare_valid <= 1'b0;
      end else if (halt) begin
        spare_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        spare_valid <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (!main_valid || out_ready) begin
      main_data <= spare_valid ? spare_data : in_data;
    end
    // The spare is loaded whenever it is empty, which keeps out_ready off its enable.
    if (in_ready) begin
      spare_data <= in_data;
    end
  end

endmodule
