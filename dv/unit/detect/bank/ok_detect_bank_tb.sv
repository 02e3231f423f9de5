module ok_detect_bank_tb;
  import ok_pkg::*;
  import ok_regs_pkg::*;

  localparam int HISTORY = 4096;
  localparam int AMPLITUDE = 300;
  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ok_cfg_if cfg ();
  ok_sample_if live ();
  ok_acq_if acq ();
  ok_status_if status ();

  logic commit_done = 1'b0;
  logic commit_bank = 1'b0;
  logic burst_close = 1'b0;
  logic burst_close_bank = 1'b0;
  bank_state_e [1:0] state;
  logic [1:0][OPEN_COUNT_W-1:0] open_count;
  logic active_bank;
  logic active_valid;
  logic bank_activate;
  logic activate;
  logic active_full;

  ok_detect u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .live(live.sink),
      .acq(acq.detector),
      .status(status.detector)
  );

  ok_regs_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(1'b0),
      .stage(2'b00),
      .commit_done(commit_done),
      .commit_bank(commit_bank),
      .commit_passed(1'b1),
      .burst_open(status.burst_open),
      .burst_open_bank(status.burst_open_bank),
      .burst_close(burst_close),
      .burst_close_bank(burst_close_bank),
      .detector_busy(status.detector_busy),
      .detector_deciding(status.detector_deciding),
      .state(state),
      .open_count(open_count),
      .active_bank(active_bank),
      .active_valid(active_valid),
      .bank_activate(bank_activate),
      .activate(activate),
      .active_full(active_full)
  );

  assign cfg.active_bank   = active_bank;
  assign cfg.active_valid  = active_valid;
  assign cfg.bank_activate = bank_activate;
  assign cfg.active_full   = active_full;

  always #5 clk = !clk;

  longint cycle = 0;
  int errors = 0;
  int detections = 0;
  logic level = 1'b0;
  longint sample_count = 0;
  sample_t history[HISTORY];
  logic burst_bank;
  int burst_repeat;

  task automatic fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  // live stream, one beat every four cycles with taps at D and 2D of the active bank
  initial begin
    live.valid = 1'b0;
    for (int n = 0; n < HISTORY; n++) history[n] = '{re: '0, im: '0};
    wait (rst_n);
    forever begin
      sample_t value;
      int repeat_len;
      repeat (CYCLES_PER_SAMPLE - 1) @(negedge clk);
      repeat_len = int'(cfg.mode[cfg.active_bank].repeat_len);
      value = level ? '{re: 12'(AMPLITUDE), im: 12'(AMPLITUDE / 2)} : '{re: '0, im: '0};
      history[sample_count%HISTORY] = value;
      live.valid = 1'b1;
      live.index = index_t'(sample_count);
      for (int a = 0; a < NANT; a++) begin
        live.current[a] = value;
        live.lag_one[a] = history[(sample_count-repeat_len+HISTORY)%HISTORY];
        live.lag_two[a] = history[(sample_count-2*repeat_len+HISTORY)%HISTORY];
      end
      sample_count++;
      @(negedge clk);
      live.valid = 1'b0;
    end
  end

  // the rules of the register checker, and settings held through each burst
  always @(negedge clk) begin
    if (rst_n) begin
      if (status.burst_open && (!active_valid || status.burst_open_bank != active_bank))
        fail("detection not on the active bank");
      for (int b = 0; b < 2; b++) begin
        if (open_count[b] != '0 && state[b] != BANK_ACTIVE && state[b] != BANK_DRAINING)
          fail($sformatf("burst open on bank %0d in state %0d", b, state[b]));
      end
      if (acq.detect) begin
        detections++;
        burst_bank   = acq.bank;
        burst_repeat = int'(cfg.mode[acq.bank].repeat_len);
      end
      if (acq.busy && (active_bank != burst_bank || u_dut.used_repeat != 10'(burst_repeat)))
        fail("detector settings changed in a burst");
    end
  end

  // open bursts counted from the detections and end markers, compared at every edge
  int expected_open[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        logic opened;
        logic closed;
        opened = status.burst_open && status.burst_open_bank == 1'(b);
        closed = burst_close && burst_close_bank == 1'(b);
        if (int'(open_count[b]) != expected_open[b])
          fail($sformatf("bank %0d open count %0d, expected %0d", b, open_count[b], expected_open[b]
               ));
        if (opened && expected_open[b] >= OPEN_BURSTS_MAX)
          fail($sformatf("detection on bank %0d with %0d bursts open", b, expected_open[b]));
        if (opened && !closed) expected_open[b]++;
        else if (closed && !opened && expected_open[b] > 0) expected_open[b]--;
      end
    end
  end

  // from the re-arm of case C to the live beat of its index
  index_t resume_index;
  logic   watching = 1'b0;
  logic   restart_on_index = 1'b0;

  always @(posedge clk) begin
    if (watching && live.valid) begin
      if ($signed(live.index - resume_index) < 0) begin
        if (!status.detector_busy)
          fail($sformatf("case C: detector_busy low at the live beat of %0d", live.index));
        if (u_dut.restart_sample) fail("case C: sums restarted before the index");
      end else begin
        if (status.detector_busy) fail("case C: still busy at the index");
        if (u_dut.used_repeat != 10'd32) fail("case C: D of bank 1 not in force at the index");
        restart_on_index <= u_dut.restart_sample;
        watching <= 1'b0;
      end
    end
  end

  task automatic wait_samples(int count);
    repeat (count * CYCLES_PER_SAMPLE) @(negedge clk);
  endtask

  task automatic commit(logic bank);
    commit_bank = bank;
    commit_done = 1'b1;
    @(negedge clk);
    commit_done = 1'b0;
  endtask

  // re-arm with the first sample to decide after it
  task automatic rearm(index_t first);
    acq.rearm = 1'b1;
    acq.rearm_index = first;
    @(negedge clk);
    acq.rearm = 1'b0;
    acq.rearm_index = 'x;
  endtask

  task automatic close_burst(logic bank);
    burst_close_bank = bank;
    burst_close = 1'b1;
    @(negedge clk);
    burst_close = 1'b0;
  endtask

  task automatic wait_detect();
    int guard = 0;
    while (!acq.detect) begin
      @(negedge clk);
      if (++guard > WATCHDOG) $fatal(1, "FAIL no detection");
    end
  endtask

  task automatic wait_idle_end();
    int guard = 0;
    while (!(acq.fall || acq.timeout)) begin
      @(negedge clk);
      if (++guard > WATCHDOG) $fatal(1, "FAIL no end of plateau");
    end
  endtask

  // one short training, re-armed once the plateau has left the sums
  task automatic training(output bit found);
    int guard = 0;
    found = 1'b0;
    level = 1'b1;
    while (!found && guard < 160 * CYCLES_PER_SAMPLE) begin
      @(negedge clk);
      found = acq.detect;
      guard++;
    end
    if (found) wait_idle_end();
    level = 1'b0;
    wait_samples(100);
    if (found) rearm(index_t'(sample_count));
    wait_samples(4);
  endtask

  task automatic expect_state(int bank, bank_state_e want, string what);
    if (state[bank] != want) fail($sformatf("%s: bank %0d in state %0d", what, bank, state[bank]));
  endtask

  initial begin
    bit hit;
    index_t first;
    cfg.mode = '0;
    cfg.soft_reset = 1'b0;
    cfg.global_cfg = '0;
    for (int bank = 0; bank < 2; bank++) begin
      cfg.mode[bank].two_ant = 1'b1;
      cfg.mode[bank].det_threshold = 16'h3800;
      cfg.mode[bank].min_power = 32'd1000;
      cfg.mode[bank].fall_dwell = 10'd4;
    end
    cfg.mode[0].repeat_len = 10'd16;
    cfg.mode[0].rise_dwell = 10'd4;
    cfg.mode[0].fall_timeout = 16'd2000;
    cfg.mode[1].repeat_len = 10'd32;
    cfg.mode[1].rise_dwell = 10'd1;
    cfg.mode[1].fall_timeout = 16'd50;
    acq.rearm = 1'b0;
    acq.rearm_index = '0;
    acq.settling = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    commit(1'b0);
    @(negedge clk);
    expect_state(0, BANK_ACTIVE, "first commit");
    wait_samples(100);

    // case A: commit of bank 1 (new D) completes in the deciding cycle of a bank 0 detection
    level = 1'b1;
    hit   = 1'b0;
    while (!hit) begin
      @(negedge clk);
      if (status.detector_deciding) begin
        hit = 1'b1;
        commit_bank = 1'b1;
        commit_done = 1'b1;
        @(negedge clk);
        commit_done = 1'b0;
        if (!acq.detect || acq.bank != 1'b0) fail("case A: detection not on bank 0");
        expect_state(1, BANK_COMMITTED, "case A: bank 1 waits");
        expect_state(0, BANK_ACTIVE, "case A: bank 0 stays active");
        @(negedge clk);
        if (open_count[0] != 1) fail("case A: burst not counted on bank 0");
      end
    end
    wait_samples(80);
    level = 1'b0;
    wait_idle_end();
    expect_state(1, BANK_COMMITTED, "case A: bank 1 waits through the burst");
    wait_samples(10);
    rearm(index_t'(sample_count));
    @(negedge clk);
    @(negedge clk);
    expect_state(1, BANK_ACTIVE, "case A: bank 1 active after the re-arm");
    expect_state(0, BANK_DRAINING, "case A: bank 0 draining");
    close_burst(1'b0);
    @(negedge clk);
    expect_state(0, BANK_FREE, "case A: bank 0 free");
    @(negedge clk);
    if (u_dut.used_repeat != 10'd32) fail("case A: detector did not take D of bank 1");

    // case B: bank 0 committed in a bank 1 burst, and the first decision after the re-arm
    // detects again with RISE = 1
    level = 1'b1;
    wait_detect();
    if (acq.bank != 1'b1) fail("case B: first detection not on bank 1");
    wait_samples(4);
    commit(1'b0);
    expect_state(0, BANK_COMMITTED, "case B: bank 0 waits");
    wait_idle_end();
    if (!acq.timeout) fail("case B: plateau should time out");
    wait_samples(4);
    // re-arm three cycles after a decision, so the next decision falls in the first idle cycle
    while (!acq.corr_valid) @(negedge clk);
    first = acq.corr_index + 1'b1;
    repeat (2) @(negedge clk);
    rearm(first);
    #1;
    if (acq.busy || !status.detector_deciding) fail("case B: decision missed the first idle cycle");
    if (active_bank != 1'b1) fail("case B: bank changed before the decision");
    @(negedge clk);
    if (!acq.detect || acq.bank != 1'b1) fail("case B: second detection not on bank 1");
    expect_state(0, BANK_COMMITTED, "case B: bank 0 still waits");
    expect_state(1, BANK_ACTIVE, "case B: bank 1 stays active");
    @(negedge clk);
    if (open_count[1] != 2) fail("case B: two bursts open on bank 1");
    level = 1'b0;
    wait_idle_end();
    wait_samples(4);
    rearm(index_t'(sample_count));
    @(negedge clk);
    @(negedge clk);
    expect_state(0, BANK_ACTIVE, "case B: bank 0 active after the next re-arm");
    close_burst(1'b1);
    close_burst(1'b1);
    @(negedge clk);
    expect_state(1, BANK_FREE, "case B: bank 1 free");
    @(negedge clk);
    if (u_dut.used_repeat != 10'd16) fail("case B: detector did not take D of bank 0");

    // case C: a re-arm well ahead of its index, with bank 1 (new D) committed in the burst
    level = 1'b1;
    wait_detect();
    if (acq.bank != 1'b0) fail("case C: detection not on bank 0");
    wait_samples(4);
    commit(1'b1);
    level = 1'b0;
    wait_idle_end();
    wait_samples(4);
    resume_index = index_t'(sample_count + 6);
    watching = 1'b1;
    rearm(resume_index);
    while (watching) @(negedge clk);
    expect_state(1, BANK_ACTIVE, "case C: bank 1 active from the index");
    if (!restart_on_index) fail("case C: sums did not restart on the index");
    close_burst(1'b0);
    if (detections != 4) fail("expected four detections in cases A to C");

    // case D: trainings on bank 1 with no end markers, so the detector holds at the bound
    for (int n = 0; n < 20; n++) begin
      bit found;
      bit expected;
      expected = expected_open[1] < OPEN_BURSTS_MAX;
      training(found);
      if (found != expected)
        fail($sformatf(
             "case D: training %0d detected %0d with %0d bursts open", n, found, expected_open[1]));
    end
    if (expected_open[1] != OPEN_BURSTS_MAX) fail("case D: bank 1 not at the bound");
    expect_state(1, BANK_ACTIVE, "case D: bank 1 at the bound");

    // one end marker lets the next training through
    close_burst(1'b1);
    training(hit);
    if (!hit) fail("case D: no detection after an end marker");

    // the other bank takes over while bank 1 drains its bursts
    commit(1'b0);
    @(negedge clk);
    expect_state(0, BANK_ACTIVE, "case D: bank 0 active");
    expect_state(1, BANK_DRAINING, "case D: bank 1 draining at the bound");
    training(hit);
    if (!hit) fail("case D: no detection on bank 0");
    for (int n = OPEN_BURSTS_MAX; n > 0; n--) begin
      expect_state(1, BANK_DRAINING, "case D: bank 1 draining");
      close_burst(1'b1);
    end
    @(negedge clk);
    expect_state(1, BANK_FREE, "case D: bank 1 free after its last end marker");
    close_burst(1'b0);
    @(negedge clk);

    $display("detections %0d", detections);
    if (detections != 4 + OPEN_BURSTS_MAX + 2) fail("case D: detection count");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > 10 * WATCHDOG) $fatal(1, "FAIL watchdog");
  end

endmodule
