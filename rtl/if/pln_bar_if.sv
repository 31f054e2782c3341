// Controller register values from pln_bar and controller status from pln_ctrl.
interface pln_bar_if;
  import pln_pkg::*;

  cc_t          cc;
  logic  [11:0] aqa_asqs;  // zero based
  logic  [11:0] aqa_acqs;  // zero based
  logic  [63:0] asq;
  logic  [63:0] acq;
  csts_t        csts;

  modport bar(output cc, output aqa_asqs, output aqa_acqs, output asq, output acq, input csts);

  modport ctrl(input cc, input aqa_asqs, input aqa_acqs, input asq, input acq, output csts);
endinterface
