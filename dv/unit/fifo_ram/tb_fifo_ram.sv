// Unit testbench of the RAM FIFO against a queue, in both context list sizes.
module tb_fifo_ram;

  localparam int unsigned Width = 9;
  localparam int unsigned Cycles = 40000;

  logic clk;
  logic rst_n;
  logic clr;
  int unsigned errors;
  int unsigned seed_val;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DEVICES
  // The large and small builds' depths, and two shallow ones with fewer lanes a word.
  localparam int unsigned NumDut = 4;
  localparam int unsigned DutDepth[NumDut] = '{256, 32, 8, 4};

  logic [NumDut-1:0]            in_valid;
  logic [NumDut-1:0]            in_ready;
  logic [NumDut-1:0][Width-1:0] in_data;
  logic [NumDut-1:0]            out_valid;
  logic [NumDut-1:0]            out_ready;
  logic [NumDut-1:0][Width-1:0] out_data;
  logic [NumDut-1:0][      8:0] count;

  for (genvar d = 0; d < NumDut; d++) begin : g_dut
    localparam int unsigned Depth = DutDepth[d];
    logic [$clog2(Depth+1)-1:0] dut_count;

    pln_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clr      (clr),
        .in_valid (in_valid[d]),
        .in_ready (in_ready[d]),
        .in_data  (in_data[d]),
        .out_valid(out_valid[d]),
        .out_ready(out_ready[d]),
        .out_data (out_data[d]),
        .count    (dut_count)
    );

    assign count[d] = 9'(dut_count);
  end

  // STIMULUS AND REFERENCE
  // Each phase sets how often entries are offered and taken, so the FIFO
  // runs empty, half full and full, with a flush now and then.
  logic        [Width-1:0] model   [NumDut] [$];
  int unsigned             push_pct[NumDut];
  int unsigned             pop_pct [NumDut];
  int unsigned             popped  [NumDut];
  int unsigned             peak    [NumDut];

  task automatic new_phase(input int unsigned d);
    case ($urandom % 4)
      0: begin
        push_pct[d] = 90;
        pop_pct[d]  = 20;
      end
      1: begin
        push_pct[d] = 20;
        pop_pct[d]  = 90;
      end
      2: begin
        push_pct[d] = 100;
        pop_pct[d]  = 100;
      end
      default: begin
        push_pct[d] = $urandom % 101;
        pop_pct[d]  = $urandom % 101;
      end
    endcase
  endtask

  always @(negedge clk) begin
    if (rst_n && !clr) begin
      for (int unsigned d = 0; d < NumDut; d++) begin
        in_valid[d]  = ($urandom % 100) < push_pct[d];
        in_data[d]   = Width'($urandom);
        out_ready[d] = out_valid[d] && ($urandom % 100) < pop_pct[d];
      end
    end else begin
      in_valid  = '0;
      out_ready = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clr) begin
      for (int unsigned d = 0; d < NumDut; d++) begin
        if (32'(count[d]) != model[d].size()) begin
          $error("fifo %0d: count %0d, expected %0d", d, count[d], model[d].size());
          errors++;
        end
        if (in_ready[d] != (model[d].size() < DutDepth[d])) begin
          $error("fifo %0d: in_ready %0b with %0d entries", d, in_ready[d], model[d].size());
          errors++;
        end
        if (out_valid[d] && model[d].size() == 0) begin
          $error("fifo %0d: out_valid while empty", d);
          errors++;
        end
        if (out_valid[d] && out_ready[d]) begin
          if (out_data[d] != model[d][0]) begin
            $error("fifo %0d: out %h, expected %h", d, out_data[d], model[d][0]);
            errors++;
          end
          void'(model[d].pop_front());
          popped[d]++;
        end
        if (in_valid[d] && in_ready[d]) model[d].push_back(in_data[d]);
        if (model[d].size() > peak[d]) peak[d] = model[d].size();
      end
    end
  end

  // An entry pushed into an empty FIFO is offered on the next cycle.
  logic [NumDut-1:0] pushed_empty;

  always @(posedge clk) begin
    for (int unsigned d = 0; d < NumDut; d++) begin
      if (rst_n && !clr && pushed_empty[d] && !out_valid[d]) begin
        $error("fifo %0d: entry not offered a cycle after its push", d);
        errors++;
      end
      pushed_empty[d] <= rst_n && !clr && count[d] == '0 && in_valid[d] && in_ready[d];
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed_val)) seed_val = 1;
    void'($urandom(seed_val));
    errors = 0;
    rst_n = 1'b0;
    clr = 1'b0;
    in_valid = '0;
    out_ready = '0;
    for (int unsigned d = 0; d < NumDut; d++) new_phase(d);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 500 == 499) for (int unsigned d = 0; d < NumDut; d++) new_phase(d);
      if (cycle % 9973 == 9972) begin
        @(negedge clk);
        clr = 1'b1;
        @(posedge clk);
        for (int unsigned d = 0; d < NumDut; d++) model[d].delete();
        @(negedge clk);
        clr = 1'b0;
      end
    end

    for (int unsigned d = 0; d < NumDut; d++) begin
      $display("fifo %0d: depth %0d, %0d entries taken, peak %0d", d, DutDepth[d], popped[d],
               peak[d]);
      if (peak[d] != DutDepth[d] || popped[d] < Cycles / 4) begin
        $error("fifo %0d: the run did not fill the FIFO or move enough entries", d);
        errors++;
      end
    end
    if (errors == 0) $display("PASS tb_fifo_ram");
    else $display("FAIL tb_fifo_ram: %0d errors", errors);
    $finish;
  end

endmodule
