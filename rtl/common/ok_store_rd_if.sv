interface ok_store_rd_if;
  import ok_pkg::*;

  // channel estimate read, STORE_RD_LATENCY cycles from request to data
  logic req;
  logic [BIN_IDX_W-1:0] bin;
  logic rsp_valid;
  fp16c_t [NANT-1:0] channel;

  // per-burst values, stable while the burst's data symbols are read
  burst_id_t burst_id;
  logic [FP16_W-1:0] noise_var;

  modport reader(output req, bin, input rsp_valid, channel, burst_id, noise_var);
  modport store(input req, bin, output rsp_valid, channel, burst_id, noise_var);
endinterface
