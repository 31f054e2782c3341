// Feature values held by pln_decode for the arbiter and the interrupt unit.
interface pln_decode_if;
  import pln_pkg::*;

  // ARBITRATION, feature 01h
  logic [2:0] arb_burst;  // AB: 2^AB entries, 7 means no limit
  logic [7:0] arb_lpw;  // zero based weights
  logic [7:0] arb_mpw;
  logic [7:0] arb_hpw;

  // INTERRUPT COALESCING, feature 08h
  logic [7:0] coal_thr;  // zero based count
  logic [7:0] coal_time;  // 100 us units, zero means no coalescing delay

  modport decode(
      output arb_burst,
      output arb_lpw,
      output arb_mpw,
      output arb_hpw,
      output coal_thr,
      output coal_time
  );

  modport fetch(input arb_burst, input arb_lpw, input arb_mpw, input arb_hpw);

  modport intr(input coal_thr, input coal_time);
endinterface
