interface ok_symbol_if;
  import ok_pkg::*;

  // equalized data subcarrier, 1.0 = 2^EQ_FRAC
  logic valid;
  logic ready;
  job_header_t header;
  logic marker;
  eq_t symbol;
  logic [WEIGHT_W-1:0] weight;
  logic last;

  modport source(output valid, header, marker, symbol, weight, last, input ready);
  modport sink(input valid, header, marker, symbol, weight, last, output ready);
endinterface
