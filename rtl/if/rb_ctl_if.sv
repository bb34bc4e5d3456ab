interface rb_ctl_if;
  import rb_pkg::*;


  // channel commands from the host, one outstanding at a time
  logic                 req_valid;
  logic                 req_ready;
  ctl_op_t              req_op;
  logic      [CH_W-1:0] req_ch;
  chan_cfg_t            req_cfg;
  start_t               req_start;

  logic                 resp_valid;
  cfg_err_t             resp_err;

  modport host(
      output req_valid,
      output req_op,
      output req_ch,
      output req_cfg,
      output req_start,
      input req_ready,
      input resp_valid,
      input resp_err
  );
  modport sched(
      input req_valid,
      input req_op,
      input req_ch,
      input req_cfg,
      input req_start,
      output req_ready,
      output resp_valid,
      output resp_err
  );
endinterface
