interface ok_ring_rd_if;
  import ok_pkg::*;

  // burst request
  logic req_valid;
  logic req_ready;
  index_t req_start;
  logic [RING_COUNT_W-1:0] req_count;
  logic [NANT-1:0] req_antennas;

  // samples in index order, at most one per cycle
  logic rsp_valid;
  index_t rsp_index;
  sample_t [NANT-1:0] rsp_sample;
  logic rsp_overwritten;
  logic rsp_last;

  // every sample below wr_index is readable
  index_t wr_index;

  modport reader(
      output req_valid, req_start, req_count, req_antennas,
      input req_ready, rsp_valid, rsp_index, rsp_sample, rsp_overwritten, rsp_last, wr_index
  );
  modport ring(
      input req_valid, req_start, req_count, req_antennas,
      output req_ready, rsp_valid, rsp_index, rsp_sample, rsp_overwritten, rsp_last, wr_index
  );
endinterface
