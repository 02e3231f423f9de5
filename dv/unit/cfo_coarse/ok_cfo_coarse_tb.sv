module ok_cfo_coarse_tb;
  import ok_pkg::*;

  localparam longint WATCHDOG = 5_000_000;
  localparam int ANGLE_W = 18;
  // the CORDIC's 1.5 LSB and the rounding of the frequency word, at most 1/64 LSB
  localparam real ANGLE_TOLERANCE = 1.52;
  localparam int LATENCY = 69;
  localparam int MIN_ESTIMATES = 41;
  localparam int MIN_REJECTIONS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ok_cfg_if cfg ();
  ok_acq_if acq ();
  ok_phase_if coarse ();
  ok_status_if status ();

  ok_cfo_coarse u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .acq(acq.coarse),
      .coarse(coarse.source),
      .status(status.coarse)
  );

  always #5 clk = !clk;

  longint cycle = 0;
  int errors = 0;
  int estimates = 0;
  int rejections = 0;
  real worst_model = 0.0;
  real worst_true = 0.0;
  int seen_valid[$];
  longint seen_freq[$];
  int seen_id[$];
  longint seen_cycle[$];
  int reject_id[$];
  longint reject_cycle[$];
  longint fall_cycle;
  int spacing;

  task automatic fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  always @(negedge clk) begin
    if (rst_n && coarse.valid) begin
      seen_valid.push_back(1);
      seen_freq.push_back(longint'($signed(coarse.freq)));
      seen_id.push_back(int'(coarse.burst_id));
      seen_cycle.push_back(cycle);
      if (coarse.symbol != '0 || coarse.slip != '0) fail("coarse symbol or slip not zero");
    end
    if (rst_n && acq.coarse_reject) begin
      reject_id.push_back(int'(acq.coarse_reject_id));
      reject_cycle.push_back(cycle);
      if (coarse.valid) fail("rejection and estimate in one cycle");
    end
    if (rst_n && acq.corr_valid && acq.fall) fall_cycle = cycle;
    if (rst_n && (status.coarse_valid != coarse.valid || status.coarse_freq != coarse.freq))
      fail("status differs from the coarse port");
  end

  task automatic beat(longint index, longint re, longint im, int pass);
    acq.corr_valid = 1'b1;
    acq.corr_index = 32'(index);
    acq.corr.re = CORR_W'(re);
    acq.corr.im = CORR_W'(im);
    acq.corr_pass = 1'(pass);
    @(negedge clk);
    acq.corr_valid = 1'b0;
    acq.detect = 1'b0;
    acq.fall = 1'b0;
    acq.timeout = 1'b0;
    repeat (spacing - 1) @(negedge clk);
  endtask

  initial begin
    int file;
    int count;
    cfg.mode = '0;
    cfg.active_valid = 1'b1;
    cfg.active_bank = 1'b0;
    cfg.bank_activate = 1'b0;
    cfg.soft_reset = 1'b0;
    cfg.global_cfg = '0;
    acq.detect = 1'b0;
    acq.fall = 1'b0;
    acq.timeout = 1'b0;
    acq.rearm = 1'b0;
    acq.busy = 1'b0;
    acq.corr_valid = 1'b0;
    acq.corr_pass = 1'b0;
    file = $fopen("bursts.txt", "r");
    if (file == 0) $fatal(1, "FAIL bursts.txt missing");
    void'($fscanf(file, "%d", count));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int burst = 0; burst < count; burst++) begin
      int repeat_len;
      int recip;
      int dwell;
      int clean;
      int kept;
      int bank;
      int id;
      string ending;
      int detect;
      int last;
      real angle;
      real cfo;
      longint base;
      longint word;
      longint re;
      longint im;
      int pass;
      real expected;
      real error_turns;
      real error_lsb;
      void'($fscanf(
          file,
          "%d %d %d %d %d %s %d %d %d %f %f %d %d %d %d",
          repeat_len,
          recip,
          dwell,
          bank,
          id,
          ending,
          detect,
          last,
          spacing,
          angle,
          cfo,
          clean,
          kept,
          base,
          word
      ));
      cfg.mode[bank].repeat_len = 10'(repeat_len);
      cfg.mode[bank].repeat_recip = RECIP_W'(recip);
      cfg.mode[bank].fall_dwell = 10'(dwell);
      cfg.mode[!bank].repeat_len = 10'(repeat_len == 16 ? 64 : 16);
      cfg.mode[!bank].repeat_recip = '0;
      cfg.mode[!bank].fall_dwell = 10'(dwell == 1 ? 1023 : 1);
      seen_valid.delete();
      seen_freq.delete();
      seen_id.delete();
      seen_cycle.delete();
      reject_id.delete();
      reject_cycle.delete();
      fall_cycle = -1;
      for (int k = detect - 3; k <= last + 3; k++) begin
        void'($fscanf(file, "%d %d %d", re, im, pass));
        if (k == detect) begin
          acq.detect = 1'b1;
          acq.detect_index = 32'(base + k);
          acq.burst_id = 8'(id);
          acq.bank = 1'(bank);
          acq.busy = 1'b1;
        end
        if (k == last && (ending == "fall" || ending == "reset")) begin
          acq.fall = 1'b1;
          acq.fall_index = 32'(base + k);
        end
        if (k == last && ending == "timeout") acq.timeout = 1'b1;
        // reset in mid-collection, the burst then owes nothing
        if (ending == "reset" && k == detect + 2 * repeat_len) begin
          rst_n = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
        end
        beat(base + k, re, im, pass);
        if (k == last && ending == "rearm") begin
          acq.rearm = 1'b1;
          @(negedge clk);
          acq.rearm = 1'b0;
        end
      end
      // a cut burst is followed at once by the next detection
      if (ending != "cut") begin
        repeat (80) @(negedge clk);
        acq.rearm = 1'b1;
        acq.busy  = 1'b0;
        @(negedge clk);
        acq.rearm = 1'b0;
      end

      if (ending != "fall") begin
        if (seen_valid.size() != 0 || reject_id.size() != 0)
          fail($sformatf("burst %0d (%s) gave an estimate or a rejection", burst, ending));
        continue;
      end
      // no kept term: one rejection where the estimate would have come, and no estimate
      if (kept == 0) begin
        if (seen_valid.size() != 0 || reject_id.size() != 1) begin
          fail($sformatf(
               "burst %0d gave %0d estimates and %0d rejections, expected one rejection",
               burst,
               seen_valid.size(),
               reject_id.size()
               ));
          continue;
        end
        rejections++;
        if (reject_id[0] != id)
          fail($sformatf("burst %0d rejected with id %0d, expected %0d", burst, reject_id[0], id));
        if (reject_cycle[0] - fall_cycle != LATENCY)
          fail($sformatf(
               "burst %0d rejected %0d cycles after the fall, expected %0d",
               burst,
               reject_cycle[0] - fall_cycle,
               LATENCY
               ));
        continue;
      end
      if (reject_id.size() != 0) fail($sformatf("burst %0d was rejected", burst));
      if (seen_valid.size() != 1) begin
        fail($sformatf("burst %0d gave %0d estimates", burst, seen_valid.size()));
        continue;
      end
      estimates++;
      if (seen_id[0] != id)
        fail($sformatf("burst %0d has id %0d, expected %0d", burst, seen_id[0], id));
      if (seen_cycle[0] - fall_cycle != LATENCY)
        fail($sformatf(
             "burst %0d estimate %0d cycles after the fall, expected %0d",
             burst,
             seen_cycle[0] - fall_cycle,
             LATENCY
             ));
      if (seen_freq[0] != word)
        fail($sformatf("burst %0d freq %0d, chapter's word %0d", burst, seen_freq[0], word));
      // against the model's binary16 sum, within the CORDIC's angle error, modulo one turn
      expected  = angle * (2.0 ** ANGLE_W) * recip / 1024.0;
      error_lsb = (seen_freq[0] - expected) / (recip / 1024.0);
      error_lsb = error_lsb - (2.0 ** ANGLE_W) * $floor(error_lsb / (2.0 ** ANGLE_W) + 0.5);
      if (error_lsb < 0) error_lsb = -error_lsb;
      if (error_lsb > worst_model) worst_model = error_lsb;
      if (error_lsb > ANGLE_TOLERANCE)
        fail($sformatf(
             "burst %0d (D %0d, dwell %0d, %0d terms) freq %0d, model %f",
             burst,
             repeat_len,
             dwell,
             kept,
             seen_freq[0],
             expected
             ));
      if (clean == 0) continue;
      // against the true offset, modulo the alias spacing 1/D
      error_turns = (seen_freq[0] / (2.0 ** 32) - cfo) * repeat_len;
      error_turns = error_turns - $floor(error_turns + 0.5);
      if (error_turns < 0) error_turns = -error_turns;
      if (error_turns > worst_true) worst_true = error_turns;
      if (error_turns > 0.05)
        fail($sformatf(
             "burst %0d freq %0d is %f turns of D from the offset %f",
             burst,
             seen_freq[0],
             error_turns,
             cfo
             ));
    end
    $display(
        "estimates %0d, worst error against the model %f angle LSB, against the offset %f turns",
        estimates, worst_model, worst_true);
    $display("rejections %0d", rejections);
    if (estimates < MIN_ESTIMATES) fail("too few estimates");
    if (rejections < MIN_REJECTIONS) fail("too few rejections");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "FAIL watchdog");
  end

endmodule
