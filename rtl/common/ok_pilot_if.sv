interface ok_pilot_if;
  import ok_pkg::*;

  // combined pilots from the equalizer, with frequency index -N/2 .. N/2-1
  logic pilot_valid;
  job_header_t header;
  logic signed [BIN_IDX_W:0] pilot_freq;
  eq_t pilot_value;
  logic pilot_last;

  // correction posted back: e^-j(cpe + k * slope), 2^16 = one turn for cpe, 2^24 for slope
  logic post_valid;
  logic signed [15:0] cpe;
  logic signed [15:0] slope;

  modport equalizer(output pilot_valid, header, pilot_freq, pilot_value, pilot_last, input post_valid, cpe, slope);
  modport tracker(input pilot_valid, header, pilot_freq, pilot_value, pilot_last, output post_valid, cpe, slope);
endinterface
