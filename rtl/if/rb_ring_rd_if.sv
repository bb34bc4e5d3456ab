interface rb_ring_rd_if;
  import rb_pkg::*;

  // ring word request
  logic                      req_valid;
  logic                      req_ready;
  stream_t                   req_stream;
  logic    [     WPOS_W-1:0] req_wpos;

  // responses return in request order, never stalled by the requester
  logic                      resp_valid;
  logic    [RING_WORD_W-1:0] resp_data;
  logic                      resp_overrun;

  modport requester(
      output req_valid,
      output req_stream,
      output req_wpos,
      input req_ready,
      input resp_valid,
      input resp_data,
      input resp_overrun
  );
  modport server(
      input req_valid,
      input req_stream,
      input req_wpos,
      output req_ready,
      output resp_valid,
      output resp_data,
      output resp_overrun
  );
endinterface
