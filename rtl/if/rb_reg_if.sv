interface rb_reg_if;
  import rb_pkg::*;

  // one register access at a time from the host to a unit's own registers
  logic                  req_valid;
  logic                  req_ready;
  logic                  req_write;
  logic [REG_ADDR_W-1:0] req_addr;
  logic [REG_DATA_W-1:0] req_wdata;
  logic [REG_STRB_W-1:0] req_wstrb;

  // exactly one answer per accepted request, a cycle or more later, never stalled
  logic                  resp_valid;
  logic                  resp_err;
  logic [REG_DATA_W-1:0] resp_rdata;

  modport host(
      output req_valid,
      output req_write,
      output req_addr,
      output req_wdata,
      output req_wstrb,
      input req_ready,
      input resp_valid,
      input resp_err,
      input resp_rdata
  );
  modport unit(
      input req_valid,
      input req_write,
      input req_addr,
      input req_wdata,
      input req_wstrb,
      output req_ready,
      output resp_valid,
      output resp_err,
      output resp_rdata
  );
endinterface
