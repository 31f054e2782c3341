// Enable epoch, reset cause and the firmware acknowledgement of a controller reset.
module pln_mbox_rst #(
    parameter int unsigned AckWait = 65536
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       run,
    input  logic       adm_load,      // CC.EN accepted, CSTS.RDY rises
    input  logic       shutdown,
    input  logic       listen,        // IRQ_ENABLE.RESET: firmware answers resets
    input  logic       ack_write,
    input  logic       cause_clear,   // RESET_CAUSE write
    input  logic [2:0] cause_bits,    // bits written as 1
    output logic [7:0] epoch,
    output logic [2:0] cause,         // TIMEOUT, SHN, EN
    output logic       cause_set,     // pulse
    output logic       fw_reset_ack
);

  localparam int unsigned WaitW = $clog2(AckWait + 1);

  logic             run_q;
  logic             shutdown_q;
  logic             run_fell;
  logic             shut_rose;
  logic             waiting;
  logic             timeout;
  logic [WaitW-1:0] wait_count;

  assign run_fell  = run_q && !run;
  assign shut_rose = shutdown && !shutdown_q;
  assign timeout   = waiting && (32'(wait_count) == AckWait - 1);

  // EPOCH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch      <= '0;
      run_q      <= 1'b0;
      shutdown_q <= 1'b0;
    end else begin
      if (adm_load) epoch <= epoch + 1'b1;
      run_q      <= run;
      shutdown_q <= shutdown;
    end
  end

  // ACKNOWLEDGEMENT WAIT
  // Without the reset interrupt enabled no firmware is listening, and the
  // reset goes on at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting    <= 1'b0;
      wait_count <= '0;
    end else if (run_fell) begin
      waiting    <= listen;
      wait_count <= '0;
    end else if (waiting) begin
      wait_count <= wait_count + 1'b1;
      if (ack_write || timeout) waiting <= 1'b0;
    end
  end

  // RESET CAUSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause <= '0;
    end else begin
      cause <= (cause & ~({3{cause_clear}} & cause_bits)) |
          {timeout && !ack_write, shut_rose, run_fell};
    end
  end

  assign cause_set    = run_fell || shut_rose;
  // A running transfer needs no term here, because the reset also waits for
  // the transfer engine and the host bus to be idle.
  assign fw_reset_ack = !waiting && !(run_fell && listen);

endmodule
