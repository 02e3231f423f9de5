interface ok_pilot_if;
  import ok_pkg::*;

  localparam int unsigned SLOPE_W = 20;

  // equalized pilots times their sign, frequency index -N/2 .. N/2-1, one beat a cycle
  // and no ready, and a symbol without pilots sends one beat with none set
  logic pilot_valid;
  job_header_t header;
  logic signed [BIN_IDX_W:0] pilot_freq;
  eq_t pilot_value;
  logic pilot_last;
  logic pilot_none;

  // correction for the symbol: e^-j(cpe + k * slope), 2^16 = one turn for cpe, 2^24 for slope
  logic post_valid;
  logic signed [15:0] cpe;
  logic signed [SLOPE_W-1:0] slope;

  modport equalizer(
      output pilot_valid, header, pilot_freq, pilot_value, pilot_last, pilot_none,
      input post_valid, cpe, slope
  );
  modport tracker(
      input pilot_valid, header, pilot_freq, pilot_value, pilot_last, pilot_none,
      output post_valid, cpe, slope
  );
endinterface
