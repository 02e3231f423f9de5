interface ok_tap_if #(
    parameter int unsigned WIDTH = 24
);
  import ok_pkg::*;

  // CIR_TAPS values per antenna, tap 0 first
  logic valid;
  logic ready;
  job_header_t header;
  logic [$clog2(CIR_TAPS)-1:0] tap;
  logic signed [NANT-1:0][1:0][WIDTH-1:0] value;
  logic last;

  modport source(output valid, header, tap, value, last, input ready);
  modport sink(input valid, header, tap, value, last, output ready);
endinterface
