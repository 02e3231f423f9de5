interface ok_job_if;
  import ok_pkg::*;

  // FFT feed: one sample per beat, antenna 0 then antenna 1 of each job
  logic valid;
  logic ready;
  job_header_t header;
  logic bubble;
  logic marker;
  logic antenna;
  index_t index;
  dero_t sample;
  logic first;
  logic last;

  modport source(
      output valid, header, bubble, marker, antenna, index, sample, first, last,
      input ready
  );
  modport sink(
      input valid, header, bubble, marker, antenna, index, sample, first, last,
      output ready
  );
endinterface
