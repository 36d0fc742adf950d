// -----------------------------------------------------------------------------
// iv_dir_if.sv : bank pipeline to snoop engine channels
// -----------------------------------------------------------------------------

interface iv_dir_if;
  import iv_pkg::*;

  // response committed at B3 to an engine port
  logic                 commit_valid;
  logic [PORT_W-1:0]    commit_port;

  // snoop jobs from the transaction table
  logic                 job_valid;
  iv_snoop_job_t        job;
  logic                 job_ready;

  // M data collected for a job, drained by the bank at top issue priority
  logic                 data_valid;
  iv_snoop_data_t       data;
  logic                 data_ready;

  // job outcome, after all of its data beats
  logic                 done_valid;
  iv_snoop_done_t       done;

  // one bit per entry with a snoop job in flight
  logic [MAX_MSHRS-1:0] busy;

  modport bank(
      output commit_valid,
      output commit_port,
      output job_valid,
      output job,
      input job_ready,
      input data_valid,
      input data,
      output data_ready,
      input done_valid,
      input done,
      input busy
  );

  modport dir(
      input commit_valid,
      input commit_port,
      input job_valid,
      input job,
      output job_ready,
      output data_valid,
      output data,
      input data_ready,
      output done_valid,
      output done,
      output busy
  );

endinterface
