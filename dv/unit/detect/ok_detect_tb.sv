module ok_detect_tb;
  import ok_pkg::*;

  localparam int REARM_OFFSET = 35;
  localparam int WATCHDOG = 400_000;
  localparam int RESET_AT = 2100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ok_cfg_if cfg ();
  ok_sample_if live ();
  ok_acq_if acq ();
  ok_status_if status ();

  ok_detect u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .live(live.sink),
      .acq(acq.detector),
      .status(status.detector)
  );

  always #5 clk = !clk;

  longint cycle = 0;
  int errors = 0;
  int stimulus_file;
  int expected_file;
  int summary_file;
  int modes_file;
  int beats_total;
  int detects_total;
  int falls_total;
  int timeouts_total;
  int beats_sent = 0;
  int beats_checked = 0;
  int detects = 0;
  int falls = 0;
  int timeouts = 0;
  longint rearm_cycle[$];
  index_t rearm_resume[$];
  int rearm_activate[$];
  int spacing = 5;
  int start_repeat = 16;
  bit settings_on_beat = 1'b0;
  int activation = -1;
  bit reset_done = 1'b0;
  int reset_cycles = 2;
  int reset_after_detect = -1;
  longint first_detect_cycle = -1;
  bit replay_first = 1'b0;

  task automatic fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  task automatic set_mode(int bank, int repeat_len, int two);
    cfg.mode[bank].repeat_len = 10'(repeat_len);
    cfg.mode[bank].two_ant = 1'(two);
    cfg.active_bank = 1'(bank);
  endtask

  // expected results, read in sample order
  always @(negedge clk) begin
    if (rst_n && acq.corr_valid) begin
      longint index;
      longint p_re;
      longint p_im;
      int detect;
      int fall;
      int timeout;
      int burst_id;
      int bank;
      if ($fscanf(
              expected_file,
              "%d %d %d %d %d %d %d %d",
              index,
              p_re,
              p_im,
              detect,
              fall,
              timeout,
              burst_id,
              bank
          ) != 8) begin
        fail("corr beat beyond the expected results");
      end else begin
        beats_checked++;
        if (acq.corr_index != 32'(index))
          fail($sformatf("corr_index %0d, expected %0d", acq.corr_index, index));
        if (acq.corr.re != CORR_W'(p_re) || acq.corr.im != CORR_W'(p_im))
          fail($sformatf(
               "corr at %0d is %0d %0d, expected %0d %0d",
               index,
               $signed(
                   acq.corr.re
               ),
               $signed(
                   acq.corr.im
               ),
               p_re,
               p_im
               ));
        if (acq.detect != 1'(detect) || acq.fall != 1'(fall) || acq.timeout != 1'(timeout))
          fail($sformatf(
               "events %0b%0b%0b at %0d, expected %0d%0d%0d",
               acq.detect,
               acq.fall,
               acq.timeout,
               index,
               detect,
               fall,
               timeout
               ));
        if (acq.detect) begin
          detects++;
          if (first_detect_cycle < 0) first_detect_cycle = cycle;
          if (acq.detect_index != 32'(index) || acq.burst_id != 8'(burst_id)
              || acq.bank != 1'(bank))
            fail($sformatf(
                 "detection fields %0d %0d %0d, expected %0d %0d %0d",
                 acq.detect_index,
                 acq.burst_id,
                 acq.bank,
                 index,
                 burst_id,
                 bank
                 ));
          if (!status.burst_open || status.burst_open_id != acq.burst_id
              || status.burst_open_bank != acq.bank)
            fail("burst_open does not match the detection");
        end
        if (acq.fall) begin
          falls++;
          if (acq.fall_index != 32'(index))
            fail($sformatf("fall_index %0d, expected %0d", acq.fall_index, index));
        end
        if (acq.timeout) timeouts++;
      end
    end else if (rst_n && (acq.detect || acq.fall || acq.timeout)) begin
      fail("event outside a corr beat");
    end
    if (rst_n && acq.busy && !status.detector_busy) fail("busy without detector_busy");
  end

  initial begin
    cfg.mode = '0;
    cfg.active_valid = 1'b1;
    cfg.bank_activate = 1'b0;
    cfg.active_full = 1'b0;
    cfg.soft_reset = 1'b0;
    cfg.global_cfg = '0;
    void'($value$plusargs("spacing=%d", spacing));
    void'($value$plusargs("start_repeat=%d", start_repeat));
    void'($value$plusargs("settings_on_beat=%d", settings_on_beat));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("reset_after_detect=%d", reset_after_detect));
    if (spacing < 4) $fatal(1, "FAIL live beats closer than four cycles");
    modes_file = $fopen("modes.txt", "r");
    if (modes_file == 0) $fatal(1, "FAIL modes.txt missing");
    for (int bank = 0; bank < 2; bank++) begin
      int threshold;
      int rise;
      int fall;
      int min_power;
      int timeout;
      int repeat_len;
      if ($fscanf(
              modes_file, "%h %d %d %d %d %d", threshold, rise, fall, min_power, timeout, repeat_len
          ) != 6)
        $fatal(1, "FAIL modes.txt has no line for bank %0d", bank);
      cfg.mode[bank].repeat_len = 10'(repeat_len);
      cfg.mode[bank].two_ant = 1'b1;
      cfg.mode[bank].det_threshold = 16'(threshold);
      cfg.mode[bank].rise_dwell = 10'(rise);
      cfg.mode[bank].fall_dwell = 10'(fall);
      cfg.mode[bank].min_power = 32'(min_power);
      cfg.mode[bank].fall_timeout = 16'(timeout);
    end
    set_mode(0, start_repeat, 1);
    live.valid = 1'b0;
    acq.rearm = 1'b0;
    acq.settling = 1'b0;
    stimulus_file = $fopen("stimulus.txt", "r");
    expected_file = $fopen("expected.txt", "r");
    summary_file = $fopen("summary.txt", "r");
    if (stimulus_file == 0 || expected_file == 0 || summary_file == 0)
      $fatal(1, "FAIL vector files missing");
    void'($fscanf(
        summary_file, "%d %d %d %d", beats_total, detects_total, falls_total, timeouts_total
    ));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    forever begin
      longint index;
      int bank;
      int repeat_len;
      int two;
      int active;
      int rearm;
      longint resume;
      int activate;
      int settling;
      int values[12];
      if ($fscanf(
              stimulus_file,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              index,
              bank,
              repeat_len,
              two,
              active,
              rearm,
              resume,
              activate,
              settling,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11]
          ) != 21)
        break;
      // reset in mid-burst once, then replay from the start in the first cycle after it
      if (!reset_done && (reset_after_detect < 0 ? beats_sent == RESET_AT
          : first_detect_cycle >= 0 && cycle >= first_detect_cycle + reset_after_detect)) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (reset_cycles) @(negedge clk);
        reset_done = 1'b1;
        rearm_cycle.delete();
        rearm_resume.delete();
        rearm_activate.delete();
        activation = -1;
        // every stimulus starts on bank 0 with the starting D, and the replay's first beat is
        // sent in the first cycle after reset
        set_mode(0, start_repeat, 1);
        void'($fseek(stimulus_file, 0, 0));
        void'($fseek(expected_file, 0, 0));
        beats_checked = 0;
        detects = 0;
        falls = 0;
        timeouts = 0;
        rst_n = 1'b1;
        replay_first = 1'b1;
        continue;
      end
      // settings change two cycles ahead of the beat, or with it
      if (replay_first) begin
        replay_first = 1'b0;
      end else if (settings_on_beat) begin
        repeat (spacing - 1) @(negedge clk);
        if (bank != cfg.active_bank || repeat_len != cfg.mode[bank].repeat_len
            || two != cfg.mode[bank].two_ant)
          set_mode(bank, repeat_len, two);
        cfg.active_valid = 1'(active);
      end else begin
        repeat (spacing - 3) @(negedge clk);
        if (bank != cfg.active_bank || repeat_len != cfg.mode[bank].repeat_len
            || two != cfg.mode[bank].two_ant)
          set_mode(bank, repeat_len, two);
        cfg.active_valid = 1'(active);
        repeat (2) @(negedge clk);
      end
      live.valid   = 1'b1;
      live.index   = 32'(index);
      acq.settling = 1'(settling);
      for (int a = 0; a < NANT; a++) begin
        live.current[a] = '{re: 12'(values[2*a]), im: 12'(values[2*a+1])};
        live.lag_one[a] = '{re: 12'(values[4+2*a]), im: 12'(values[4+2*a+1])};
        live.lag_two[a] = '{re: 12'(values[8+2*a]), im: 12'(values[8+2*a+1])};
      end
      if (rearm != 0) begin
        rearm_cycle.push_back(cycle + REARM_OFFSET);
        rearm_resume.push_back(32'(resume));
        rearm_activate.push_back(activate);
      end
      beats_sent++;
      @(negedge clk);
      live.valid = 1'b0;
    end
    repeat (40) @(negedge clk);
    $display("beats %0d sent, %0d of %0d checked, detections %0d of %0d, falls %0d of %0d, %s",
             beats_sent, beats_checked, beats_total, detects, detects_total, falls, falls_total,
             $sformatf("timeouts %0d of %0d", timeouts, timeouts_total));
    if (beats_checked != beats_total || detects != detects_total || falls != falls_total
        || timeouts != timeouts_total)
      fail("counts differ from the model");
    if (reset_after_detect >= 0 && !reset_done) fail("no reset after the first detection");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL %0d errors", errors);
    $finish;
  end

  // rearm pulses between the decisions of two samples
  always @(negedge clk) begin
    acq.rearm = rearm_cycle.size() > 0 && rearm_cycle[0] == cycle;
    acq.rearm_index = 'x;
    if (acq.rearm) begin
      void'(rearm_cycle.pop_front());
      acq.rearm_index = rearm_resume.pop_front();
      activation = rearm_activate.pop_front();
    end
  end

  // a bank named with a re-arm becomes active as the register file makes it, in the first cycle
  // in which busy is low, and is seen from the next
  always @(posedge clk) begin
    cfg.bank_activate <= 1'b0;
    if (rst_n && activation >= 0 && !status.detector_busy) begin
      cfg.active_bank   <= 1'(activation);
      cfg.bank_activate <= 1'b1;
      activation = -1;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG * 1000) $fatal(1, "FAIL watchdog");
  end

endmodule
