interface ok_acq_if;
  import ok_pkg::*;

  // detector events
  logic detect;
  index_t detect_index;
  burst_id_t burst_id;
  logic bank;
  logic fall;
  index_t fall_index;
  logic timeout;
  logic busy;

  // combined repeat correlation P0 + P1, one value per sample
  logic corr_valid;
  index_t corr_index;
  corr_t corr;
  // plateau test of the sample, with corr_valid
  logic corr_pass;

  // coarse unit: a burst with no kept term, in place of its estimate
  logic coarse_reject;
  burst_id_t coarse_reject_id;

  // front end: AGC gain not yet settled
  logic settling;

  // framer: plan end, abort or rejection, and the first sample decided after it
  logic rearm;
  index_t rearm_index;

  modport detector(
      output detect, detect_index, burst_id, bank, fall, fall_index, timeout, busy,
      output corr_valid, corr_index, corr, corr_pass,
      input rearm, rearm_index, settling
  );
  modport framer(
      input detect, detect_index, burst_id, bank, fall, fall_index, timeout, busy,
      input corr_index, coarse_reject, coarse_reject_id,
      output rearm, rearm_index
  );
  modport coarse(
      input detect, detect_index, burst_id, bank, fall, fall_index, timeout, busy,
      input corr_valid, corr_index, corr, corr_pass, rearm,
      output coarse_reject, coarse_reject_id
  );
  modport frontend(input detect, fall, timeout, busy, rearm, output settling);
endinterface
