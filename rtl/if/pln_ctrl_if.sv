// Controller state broadcast by pln_ctrl and the drain and init status it collects.
interface pln_ctrl_if;
  import pln_pkg::*;

  // BROADCAST
  logic        init_req;  // pulse: soft reset of all command state; units with RAMs clear them
  logic        run;  // CSTS.RDY is set and no reset is in progress
  logic        fetch_en;  // new SQ fetches may start
  logic        halt;  // controller reset in progress: start no new host or backend work
  logic        adm_load;  // pulse: load the admin queue pair
  logic [11:0] asqs;
  logic [11:0] acqs;
  logic [63:0] asq;
  logic [63:0] acq;
  logic [ 2:0] ams;  // CC.AMS
  logic        shutdown;  // CC.SHN accepted, fetching stopped for a shutdown
  logic        fw_reset_ack;  // firmware dropped its forwarded commands

  // INIT DONE, one per unit with state to clear
  logic        queue_init_done;
  logic        ctx_init_done;
  logic        xfer_init_done;
  logic        stage_init_done;
  logic        cpl_init_done;
  logic        intr_init_done;

  // IDLE, one per unit with traffic in flight
  logic        fetch_idle;
  logic        xfer_idle;
  logic        dma_idle;  // no AXI transaction outstanding
  logic        pi_idle;
  logic        be_idle;
  logic        cpl_idle;
  logic        intr_idle;
  logic        io_idle;  // pln_ctx: no I/O or hardware admin command in flight (AERs excepted)

  // FATAL STATUS
  logic        cfs_fetch;  // pulse: an SQ fetch returned an error response
  logic        cfs_cqe;  // pulse: a CQE write returned an error response

  modport ctrl(
      output init_req,
      output run,
      output fetch_en,
      output halt,
      output adm_load,
      output asqs,
      output acqs,
      output asq,
      output acq,
      output ams,
      output shutdown,
      input fw_reset_ack,
      input queue_init_done,
      input ctx_init_done,
      input xfer_init_done,
      input stage_init_done,
      input cpl_init_done,
      input intr_init_done,
      input fetch_idle,
      input xfer_idle,
      input dma_idle,
      input pi_idle,
      input be_idle,
      input cpl_idle,
      input intr_idle,
      input io_idle,
      input cfs_fetch,
      input cfs_cqe
  );

  modport queue(
      input init_req,
      input run,
      input halt,
      input adm_load,
      input asqs,
      input acqs,
      input asq,
      input acq,
      input shutdown,
      output queue_init_done
  );

  modport fetch(
      input init_req,
      input run,
      input fetch_en,
      input halt,
      input ams,
      output fetch_idle,
      output cfs_fetch
  );

  modport decode(input init_req, input run, input halt);

  modport ctx(input init_req, input run, input halt, output ctx_init_done, output io_idle);

  modport xfer(input init_req, input run, input halt, output xfer_init_done, output xfer_idle);

  modport dma(input init_req, input run, input halt, output dma_idle);

  modport stage(input init_req, output stage_init_done);

  modport pi(input init_req, input halt, output pi_idle);

  modport be(input init_req, input halt, output be_idle);

  modport cpl(
      input init_req,
      input run,
      input halt,
      output cpl_init_done,
      output cpl_idle,
      output cfs_cqe
  );

  modport intr(input init_req, input run, input halt, output intr_init_done, output intr_idle);

  modport mbox(
      input init_req,
      input run,
      input halt,
      input adm_load,
      input shutdown,
      output fw_reset_ack
  );

  modport err(input init_req, input shutdown);
endinterface
