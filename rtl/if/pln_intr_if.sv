// Services of pln_intr: the MSI-X window of BAR0, CQ events and per-vector features.
interface pln_intr_if;
  import pln_pkg::*;

  // MSI-X WINDOW (pln_bar): table at 0x2000, PBA at 0x3000 of BAR0
  logic            win_valid;
  logic            win_ready;
  logic            win_write;
  logic [    12:0] win_addr;  // byte offset from 0x2000, dword aligned
  logic [    31:0] win_wdata;
  logic [     3:0] win_wstrb;
  logic            win_rvalid;  // one per read, in order
  logic [    31:0] win_rdata;

  // CQ EVENTS (pln_cpl), after the CQE's write response, for CQs with IEN set
  logic            ev_valid;
  logic            ev_ready;
  logic [VecW-1:0] ev_vec;
  logic            ev_admin;  // the admin CQ, never coalesced

  // VECTOR CONFIGURATION, feature 09h (pln_decode)
  logic            ivc_valid;
  logic            ivc_ready;
  logic            ivc_write;
  logic [    15:0] ivc_vec;
  logic            ivc_cd;  // coalescing disable
  logic            ivc_rvalid;  // one per request
  logic            ivc_rsp_ok;  // the vector exists
  logic            ivc_rsp_cd;

  modport intr(
      input win_valid,
      output win_ready,
      input win_write,
      input win_addr,
      input win_wdata,
      input win_wstrb,
      output win_rvalid,
      output win_rdata,
      input ev_valid,
      output ev_ready,
      input ev_vec,
      input ev_admin,
      input ivc_valid,
      output ivc_ready,
      input ivc_write,
      input ivc_vec,
      input ivc_cd,
      output ivc_rvalid,
      output ivc_rsp_ok,
      output ivc_rsp_cd
  );

  modport bar(
      output win_valid,
      input win_ready,
      output win_write,
      output win_addr,
      output win_wdata,
      output win_wstrb,
      input win_rvalid,
      input win_rdata
  );

  modport cpl(output ev_valid, input ev_ready, output ev_vec, output ev_admin);

  modport decode(
      output ivc_valid,
      input ivc_ready,
      output ivc_write,
      output ivc_vec,
      output ivc_cd,
      input ivc_rvalid,
      input ivc_rsp_ok,
      input ivc_rsp_cd
  );
endinterface
