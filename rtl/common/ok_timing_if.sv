interface ok_timing_if;
  import ok_pkg::*;

  // LTS search result
  logic lts_valid;
  burst_id_t burst_id;
  logic accept;
  index_t first_path;
  index_t peak_index;
  logic [31:0] peak_magnitude;

  // sync-word timing correction
  logic sync_valid;
  logic [NSYM_W-1:0] sync_word;
  logic sync_found;
  logic signed [7:0] sync_shift;

  modport source(
      output lts_valid, burst_id, accept, first_path, peak_index, peak_magnitude,
      output sync_valid, sync_word, sync_found, sync_shift
  );
  modport sink(
      input lts_valid, burst_id, accept, first_path, peak_index, peak_magnitude,
      input sync_valid, sync_word, sync_found, sync_shift
  );
endinterface
