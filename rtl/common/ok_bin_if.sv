interface ok_bin_if;
  import ok_pkg::*;

  // one bin of both antennas per beat
  logic valid;
  logic ready;
  job_header_t header;
  logic marker;
  bin_kind_e kind;
  logic [BIN_IDX_W-1:0] bin;
  logic pilot_negative;
  bin_t [NANT-1:0] data;
  logic first;
  logic last;

  modport source(
      output valid, header, marker, kind, bin, pilot_negative, data, first, last,
      input ready
  );
  modport sink(
      input valid, header, marker, kind, bin, pilot_negative, data, first, last,
      output ready
  );
endinterface
