interface rb_job_if;
  import rb_pkg::*;

  logic valid;
  logic ready;
  job_t job;

  modport sched(output valid, output job, input ready);
  modport lane(input valid, input job, output ready);
endinterface
