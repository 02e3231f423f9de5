interface ok_fine_if;
  import ok_pkg::*;

  // fine CFO of a burst and the phase by which LTS copy 2 leads copy 1
  logic valid;
  burst_id_t burst_id;
  logic signed [PHASE_W-1:0] freq;
  logic [PHASE_W-1:0] copy_phase;

  modport source(output valid, burst_id, freq, copy_phase);
  modport sink(input valid, burst_id, freq, copy_phase);
endinterface
