interface ok_phase_if;
  import ok_pkg::*;

  // coarse: absolute frequency word; loops: step per data symbol plus sample slip
  logic valid;
  burst_id_t burst_id;
  logic [NSYM_W-1:0] symbol;
  logic signed [PHASE_W-1:0] freq;
  logic signed [1:0] slip;

  modport source(output valid, burst_id, symbol, freq, slip);
  modport sink(input valid, burst_id, symbol, freq, slip);
endinterface
