interface ok_corr_if;
  import ok_pkg::*;

  // correlator feed: both antennas per beat, never stalled
  logic valid;
  job_header_t header;
  index_t index;
  dero_t [NANT-1:0] sample;
  logic first;
  logic last;
  logic poison;

  modport source(output valid, header, index, sample, first, last, poison);
  modport sink(input valid, header, index, sample, first, last, poison);
endinterface
