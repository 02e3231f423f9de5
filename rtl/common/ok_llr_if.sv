interface ok_llr_if;
  import ok_pkg::*;

  // LLRs of one data subcarrier, bit 0 in lane 0
  logic valid;
  logic ready;
  job_header_t header;
  logic marker;
  const_e constellation;
  logic signed [LLR_PER_BEAT-1:0][LLR_W-1:0] llr;
  logic last;

  modport source(output valid, header, marker, constellation, llr, last, input ready);
  modport sink(input valid, header, marker, constellation, llr, last, output ready);
endinterface
