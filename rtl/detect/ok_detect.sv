module ok_detect
  import ok_pkg::*;
  import ok_fp16_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ok_cfg_if.reader      cfg,
          ok_sample_if.sink     live,
          ok_acq_if.detector    acq,
          ok_status_if.detector status
);

  localparam int WARMUP_W = REPEAT_W + 1;
  localparam int DWELL_W = 10;
  localparam int AGE_W = 16;
  localparam int META_HOP = 2;
  localparam int HOP_STEP = 3;
  // the sums of a sample are read ten cycles after its live beat
  localparam int SUM_DONE = META_HOP + 2 * HOP_STEP;
  // the latency of ok_detect_metric
  localparam int METRIC_LATENCY = 2 + FP16_FROM_FIXED_LATENCY + 2 * FP16_MUL_LATENCY
      + FP16_COMPARE_LATENCY + 1;
  localparam int HOP_COUNT = (METRIC_LATENCY - 1) / HOP_STEP;
  localparam int CORR_HOP = META_HOP + HOP_STEP * (HOP_COUNT - 1);

  typedef enum logic [1:0] {
    SEARCH,
    PLATEAU,
    HOLD,
    WAIT
  } state_e;

  typedef struct packed {
    index_t index;
    logic   decide;
    logic   bank;
    logic   active;
    logic   stale;
    logic   settling;
  } decision_t;

  logic [REPEAT_W-1:0] repeat_len;
  logic two_antennas;
  logic last_bank;
  logic last_valid;
  logic bank_change;
  logic [REPEAT_W-1:0] used_repeat;
  logic used_two;
  logic restart_pending;
  logic mode_change;
  logic restart_sample;
  logic [WARMUP_W-1:0] warmup;
  logic [WARMUP_W-1:0] warmup_sample;
  logic [WARMUP_W-1:0] double_repeat;

  logic signed [CORR_W-1:0] corr_re;
  logic signed [CORR_W-1:0] corr_im;
  logic [CORR_W-1:0] power;

  logic [SUM_DONE:0] sample_delay;
  decision_t meta_sample;
  decision_t meta_sums;
  decision_t meta_wait;
  decision_t meta_metric;
  decision_t [HOP_COUNT-1:0] meta_hop;
  decision_t meta_decide;
  corr_t corr_metric;
  corr_t [HOP_COUNT-1:0] corr_hop;
  corr_t corr_decide;
  logic [CORR_HOP:0] metric_delay;
  logic metric_valid;
  logic pass;

  state_e state;
  logic test;
  logic rising;
  logic [DWELL_W-1:0] run;
  logic [DWELL_W-1:0] run_next;
  logic [1:0][DWELL_W-1:0] rise_last;
  logic [1:0][DWELL_W-1:0] fall_last;
  logic [1:0][AGE_W-1:0] timeout_last;
  logic rise_reached;
  logic fall_reached;
  logic timed_out;
  logic [AGE_W-1:0] age;
  logic [AGE_W-1:0] age_next;
  logic deciding;
  logic falling;
  burst_id_t next_id;

  index_t resume_index;
  index_t resume_from;
  index_t live_last;
  logic live_seen;
  index_t resume_distance;
  logic resume_reached;
  logic resume_gate;
  logic before_resume;
  logic held;

  assign repeat_len = cfg.mode[cfg.active_bank].repeat_len;
  assign two_antennas = cfg.mode[cfg.active_bank].two_ant;
  assign double_repeat = {used_repeat, 1'b0};

  // restart the sums when the active bank changes D or the antenna count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_repeat <= repeat_len;
      used_two <= two_antennas;
      restart_pending <= 1'b1;
      warmup <= '0;
    end else begin
      if (mode_change) begin
        used_repeat <= repeat_len;
        used_two <= two_antennas;
        restart_pending <= !live.valid;
      end else if (live.valid) begin
        restart_pending <= 1'b0;
      end
      if (live.valid) begin
        // a restart sample counts from zero, and 2D is at least 32
        if (restart_sample) begin
          warmup <= WARMUP_W'(1);
        end else if (warmup < double_repeat) begin
          warmup <= warmup + 1'b1;
        end
      end
    end
  end

  // a sample that meets the change already restarts, as its bank is the new one
  assign mode_change = repeat_len != used_repeat || two_antennas != used_two;
  assign restart_sample = restart_pending || mode_change;
  assign warmup_sample = restart_sample ? '0 : warmup;

  // Both antennas share one set of sums. A restart sample takes no lag term and is not decided,
  // because used_repeat still holds the old D in the cycle of a change.
  ok_detect_sums u_sums (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(live.valid),
      .restart(restart_sample),
      .use_lag_one(!restart_sample && warmup_sample >= WARMUP_W'(used_repeat)),
      .use_lag_two(!restart_sample && warmup_sample >= double_repeat),
      .two_antennas(two_antennas),
      .current(live.current),
      .lag_one(live.lag_one),
      .lag_two(live.lag_two),
      .corr_re(corr_re),
      .corr_im(corr_im),
      .power(power)
  );

  // sample bookkeeping, handed on in steps shorter than the sample spacing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_delay <= '0;
      metric_delay <= '0;
    end else begin
      sample_delay <= {sample_delay[SUM_DONE-1:0], live.valid};
      metric_delay <= {metric_delay[CORR_HOP-1:0], sample_delay[SUM_DONE]};
    end
  end

  // A sample in flight when the active bank changes is marked stale and decided as failing. Its
  // burst could not open on the bank it started with, and a sample that stays fresh sees the
  // settings of its own bank wherever the pipeline reads them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_bank  <= cfg.active_bank;
      last_valid <= cfg.active_valid;
    end else begin
      last_bank  <= cfg.active_bank;
      last_valid <= cfg.active_valid;
    end
  end

  assign bank_change = cfg.bank_activate || cfg.active_bank != last_bank
      || cfg.active_valid != last_valid;

  function automatic decision_t carried(decision_t decision);
    return
    '{
        index: decision.index,
        decide: decision.decide,
        bank: decision.bank,
        active: decision.active,
        stale: decision.stale || bank_change,
        settling: decision.settling
    }
    ;
  endfunction

  always_ff @(posedge clk) begin
    if (live.valid) begin
      meta_sample <= '{
          index: live.index,
          decide: !restart_sample && warmup_sample >= double_repeat,
          bank: cfg.active_bank,
          active: cfg.active_valid,
          stale: 1'b0,
          settling: acq.settling
      };
    end else if (bank_change) begin
      meta_sample.stale <= 1'b1;
    end
    if (sample_delay[META_HOP]) begin
      meta_sums <= carried(meta_sample);
    end else if (bank_change) begin
      meta_sums.stale <= 1'b1;
    end
    if (sample_delay[META_HOP+HOP_STEP]) begin
      meta_wait <= carried(meta_sums);
    end else if (bank_change) begin
      meta_wait.stale <= 1'b1;
    end
    if (sample_delay[SUM_DONE]) begin
      meta_metric <= carried(meta_wait);
    end else if (bank_change) begin
      meta_metric.stale <= 1'b1;
    end
    if (metric_delay[0]) begin
      corr_metric <= '{re: corr_re, im: corr_im};
    end
    if (metric_delay[META_HOP]) begin
      meta_hop[0] <= carried(meta_metric);
      corr_hop[0] <= corr_metric;
    end else if (bank_change) begin
      meta_hop[0].stale <= 1'b1;
    end
    for (int hop = 1; hop < HOP_COUNT; hop++) begin
      if (metric_delay[META_HOP+HOP_STEP*hop]) begin
        meta_hop[hop] <= carried(meta_hop[hop-1]);
        corr_hop[hop] <= corr_hop[hop-1];
      end else if (bank_change) begin
        meta_hop[hop].stale <= 1'b1;
      end
    end
  end

  assign meta_decide = meta_hop[HOP_COUNT-1];
  assign corr_decide = corr_hop[HOP_COUNT-1];

  // normalized plateau test
  ok_detect_metric u_metric (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(metric_delay[0]),
      .corr_re(corr_re),
      .corr_im(corr_im),
      .power(power),
      .threshold(cfg.mode[cfg.active_bank].det_threshold),
      .min_power(cfg.mode[cfg.active_bank].min_power),
      .out_valid(metric_valid),
      .pass(pass)
  );

  // re-arm wait, ended at the live stage by the beat of the sample before the resume index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_seen <= 1'b0;
    end else if (live.valid) begin
      live_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (live.valid) begin
      live_last <= live.index;
    end
  end

  assign resume_from = acq.rearm ? acq.rearm_index : resume_index;
  assign resume_distance = (live.valid ? live.index : live_last) - resume_from;
  assign resume_reached = (live.valid || live_seen)
      && (!resume_distance[INDEX_W-1] || resume_distance == '1);

  // Samples before the resume index are not decided. The comparison is registered a cycle ahead,
  // which holds because the decided sample's metadata settles two cycles before its decision, and
  // it stops with the first sample decided, so the index wrap cannot reopen it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      before_resume <= 1'b0;
    end else begin
      before_resume <= (acq.rearm || resume_gate) && $signed(meta_decide.index - resume_from) < 0;
    end
  end

  assign held = before_resume && !acq.rearm;

  // rise dwell, fall dwell and timeout
  assign test = pass && meta_decide.decide && meta_decide.active && !meta_decide.stale
      && !bank_change;
  // a sample taken while the AGC settles, or decided while the ACTIVE bank has its most bursts
  // open, never counts towards a rise
  assign rising = test && !meta_decide.settling && !cfg.active_full;
  // Each count is compared before its increment, with the limits less one taken a cycle ahead.
  // A zero limit acts as one. The settings of a bank in use never change, so the lag is unseen.
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      rise_last[bank] <= cfg.mode[bank].rise_dwell == '0 ? '0 : cfg.mode[bank].rise_dwell - 1'b1;
      fall_last[bank] <= cfg.mode[bank].fall_dwell == '0 ? '0 : cfg.mode[bank].fall_dwell - 1'b1;
      timeout_last[bank] <= cfg.mode[bank].fall_timeout == '0 ? '0
          : cfg.mode[bank].fall_timeout - 1'b1;
    end
  end

  assign run_next = run == '1 ? run : run + 1'b1;
  assign age_next = age == '1 ? age : age + 1'b1;
  assign rise_reached = run >= rise_last[meta_decide.bank];
  assign fall_reached = run >= fall_last[meta_decide.bank];
  assign timed_out = age >= timeout_last[meta_decide.bank];
  assign deciding = metric_valid && state == SEARCH && !held && rising && rise_reached
      && !acq.rearm;
  assign falling = metric_valid && state == PLATEAU && !test && fall_reached && !acq.rearm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEARCH;
      run <= '0;
      age <= '0;
      next_id <= '0;
      acq.detect <= 1'b0;
      acq.fall <= 1'b0;
      acq.timeout <= 1'b0;
      acq.corr_valid <= 1'b0;
    end else begin
      acq.detect <= 1'b0;
      acq.fall <= 1'b0;
      acq.timeout <= 1'b0;
      acq.corr_valid <= metric_valid;
      if (acq.rearm) begin
        state <= resume_reached ? SEARCH : WAIT;
        run   <= '0;
      end else if (state == WAIT) begin
        if (resume_reached) begin
          state <= SEARCH;
        end
      end else if (metric_valid && !held) begin
        unique case (state)
          SEARCH: begin
            run <= rising ? run_next : '0;
            if (rising && rise_reached) begin
              state <= PLATEAU;
              run <= '0;
              age <= '0;
              next_id <= next_id + 1'b1;
              acq.detect <= 1'b1;
            end
          end
          PLATEAU: begin
            run <= !test ? run_next : '0;
            age <= age_next;
            if (!test && fall_reached) begin
              state <= HOLD;
              acq.fall <= 1'b1;
            end else if (timed_out) begin
              state <= HOLD;
              acq.timeout <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (metric_valid) begin
      acq.corr_index <= meta_decide.index;
      acq.corr <= corr_decide;
      acq.corr_pass <= test;
      if (deciding) begin
        acq.detect_index <= meta_decide.index;
        acq.burst_id <= next_id;
        acq.bank <= meta_decide.bank;
      end
      if (falling) begin
        acq.fall_index <= meta_decide.index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resume_gate <= 1'b0;
    end else if (acq.rearm) begin
      resume_gate <= 1'b1;
    end else if (metric_valid && state == SEARCH && !held) begin
      resume_gate <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (acq.rearm) begin
      resume_index <= acq.rearm_index;
    end
  end

  // the front end's freeze ends with the pulse, and the register file waits for the resume
  assign acq.busy = state == PLATEAU || state == HOLD;

  assign status.burst_open = acq.detect;
  assign status.burst_open_bank = acq.bank;
  assign status.burst_open_id = acq.burst_id;
  assign status.detector_busy = state != SEARCH;
  assign status.detector_deciding = deciding;

endmodule
