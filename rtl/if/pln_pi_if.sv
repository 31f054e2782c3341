// Block jobs from the scheduler in pln_xfer to the block pipe, and their results.
interface pln_pi_if;
  import pln_pkg::*;

  logic    job_valid;
  logic    job_ready;
  pi_job_t job;
  logic    res_valid;  // one per job, in job order
  pi_res_t res;

  modport pi(input job_valid, output job_ready, input job, output res_valid, output res);

  modport xfer(output job_valid, input job_ready, output job, input res_valid, input res);
endinterface
