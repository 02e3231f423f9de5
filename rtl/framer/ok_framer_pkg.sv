package ok_framer_pkg;
  import ok_pkg::*;

  typedef enum logic [1:0] {
    OUTCOME_GO,
    OUTCOME_REJECT,
    OUTCOME_ABORT,
    OUTCOME_LATE
  } outcome_e;

  localparam int SYNC_LEAD = 16;
  localparam int SYNC_TAIL = 63;
  localparam int COARSE_WAIT = 1024;
  localparam int REARM_LEAD = 16;
  // slack of the ring start check, counted like the samples a job reads
  localparam int START_SLACK = 64;

  // settings a burst keeps from detection to its end marker
  typedef struct packed {
    logic [LOG2N_W-1:0] log2n;
    logic two_ant;
    logic [GUARD_W-1:0] guard;
    logic [GUARD_W-1:0] backoff;
    logic [NSYM_W-1:0] nsym;
    logic freq_loop;
    logic time_loop;
    logic [SYNC_LEN_W-1:0] sync_len;
    logic [SYNC_PERIOD_W-1:0] sync_period;
    logic [REFRESH_W-1:0] refresh_period;
  } burst_mode_t;

  // what the plan half takes of a burst at its hand-over
  typedef struct packed {
    outcome_e outcome;
    burst_id_t burst;
    logic bank;
    burst_mode_t mode;
    index_t search_start;
    index_t first_path;
    index_t peak_index;
    logic [31:0] peak_magnitude;
    logic signed [PHASE_W-1:0] coarse_freq;
    logic signed [PHASE_W-1:0] fine_freq;
  } handover_t;

  function automatic index_t length_of(logic [LOG2N_W-1:0] log2n);
    return index_t'(1) << log2n;
  endfunction

  function automatic logic arrived(index_t written, index_t position);
    return $signed(written - position) >= 0;
  endfunction

endpackage
