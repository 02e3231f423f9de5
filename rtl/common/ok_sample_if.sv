interface ok_sample_if;
  import ok_pkg::*;

  logic valid;
  index_t index;
  sample_t [NANT-1:0] current;
  sample_t [NANT-1:0] lag_one;
  sample_t [NANT-1:0] lag_two;

  // lag_one and lag_two are the samples at index - D and index - 2D of the active bank
  modport source(output valid, index, current, lag_one, lag_two);
  modport sink(input valid, index, current, lag_one, lag_two);
endinterface
