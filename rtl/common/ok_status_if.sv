interface ok_status_if;
  import ok_pkg::*;

  // front end
  logic input_error;
  logic clip;
  logic [NANT-1:0][15:0] power;
  logic [GAIN_W-1:0] gain_index;
  logic gain_freeze;

  // detector: a burst opens on a bank at detection
  logic burst_open;
  logic burst_open_bank;
  burst_id_t burst_open_id;
  logic detector_busy;
  logic detector_deciding;

  // coarse frequency
  logic coarse_valid;
  logic signed [PHASE_W-1:0] coarse_freq;

  // framer and fine timing
  logic fine_valid;
  logic signed [PHASE_W-1:0] fine_freq;
  logic timing_valid;
  index_t first_path;
  logic reject;
  logic overrun;
  index_t peak_index;
  logic [31:0] peak_magnitude;
  logic signed [1:0] slip;
  logic sync_valid;
  logic sync_found;
  logic signed [7:0] sync_shift;

  // pilot tracker: loop frequency after each posted update
  logic loop_valid;
  logic signed [PHASE_W-1:0] loop_freq;

  // channel estimator
  logic snr_valid;
  logic [FP16_W-1:0] snr;
  logic [FP16_W-1:0] noise_var;

  // packer: the end marker closes the burst
  logic burst_close;
  logic burst_close_bank;
  burst_id_t burst_close_id;
  end_kind_e burst_close_kind;
  logic [NSYM_W-1:0] burst_close_symbols;

  modport regs(
      input input_error, clip, power, gain_index, gain_freeze,
      input burst_open, burst_open_bank, burst_open_id, detector_busy, detector_deciding,
      input coarse_valid, coarse_freq,
      input fine_valid, fine_freq, timing_valid, first_path, reject, overrun,
      input peak_index, peak_magnitude, slip, sync_valid, sync_found, sync_shift,
      input loop_valid, loop_freq,
      input snr_valid, snr, noise_var,
      input burst_close, burst_close_bank, burst_close_id, burst_close_kind, burst_close_symbols
  );
  modport frontend(output input_error, clip, power, gain_index, gain_freeze);
  modport detector(
      output burst_open, burst_open_bank, burst_open_id, detector_busy, detector_deciding
  );
  modport coarse(output coarse_valid, coarse_freq);
  modport framer(
      output fine_valid, fine_freq, timing_valid, first_path, reject, overrun,
      output peak_index, peak_magnitude, slip, sync_valid, sync_found, sync_shift
  );
  modport pilot(output loop_valid, loop_freq);
  modport chest(output snr_valid, snr, noise_var);
  modport packer(
      output burst_close, burst_close_bank, burst_close_id, burst_close_kind, burst_close_symbols
  );
endinterface
