module tb_eq;
  import ok_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int FACTOR_CYCLES = 17;
  localparam int BURSTS = 1 << BURST_ID_W;

  typedef struct {
    int   symbol;
    logic none;
    logic last;
    int   freq;
    int   re;
    int   im;
  } pilot_t;

  typedef struct {
    logic marker;
    int   burst;
    int   symbol;
    logic final_symbol;
    logic last;
    int   re;
    int   im;
    int   weight;
  } output_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  ok_cfg_if cfg ();
  ok_bin_if data_bins ();
  ok_store_rd_if store ();
  ok_pilot_if pilots ();
  ok_symbol_if symbols ();

  ok_eq dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .data_bins(data_bins.sink),
      .store(store.reader),
      .pilots(pilots.equalizer),
      .symbols(symbols.source)
  );

  int seed;
  pilot_t expected_pilots[$];
  int posts[$];
  output_t expected[$];
  int received;
  int pilots_checked;
  int posts_made;
  fp16c_t [NANT-1:0] channel[NMAX];
  bit burst_valid;
  job_header_t header;
  bit driving_done;

  // window pairs: 1 marks a burst cut short, 2 the next one, which must reach the head in time
  int window[BURSTS];
  int window_bursts;
  int window_checks;
  longint cycle;
  bit seen[BURSTS];
  bit accepted[BURSTS];
  longint latch_cycle[BURSTS];

  task automatic read_expected();
    int file;
    int fields;
    file = $fopen("eq_pilots.txt", "r");
    while (!$feof(
        file
    )) begin
      pilot_t p;
      int none;
      int last;
      fields = $fscanf(file, "%d %d %d %d %d %d", p.symbol, none, last, p.freq, p.re, p.im);
      if (fields != 6) break;
      p.none = none != 0;
      p.last = last != 0;
      expected_pilots.push_back(p);
    end
    $fclose(file);
    file = $fopen("eq_posts.txt", "r");
    while (!$feof(
        file
    )) begin
      int cpe;
      int slope;
      fields = $fscanf(file, "%d %d", cpe, slope);
      if (fields != 2) break;
      posts.push_back(cpe);
      posts.push_back(slope);
    end
    $fclose(file);
    file = $fopen("eq_symbols.txt", "r");
    while (!$feof(
        file
    )) begin
      output_t o;
      int marker;
      int final_symbol;
      int last;
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d",
          marker,
          o.burst,
          o.symbol,
          final_symbol,
          last,
          o.re,
          o.im,
          o.weight
      );
      if (fields != 8) break;
      o.marker = marker != 0;
      o.final_symbol = final_symbol != 0;
      o.last = last != 0;
      expected.push_back(o);
    end
    $fclose(file);
  endtask

  typedef struct {
    string kind;
    int value[13];
  } record_t;

  record_t records[$];

  task automatic read_inputs();
    int file;
    string kind;
    file = $fopen("eq_input.txt", "r");
    if (file == 0) $fatal(1, "FAIL eq: no input file");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      record_t r;
      int count;
      r.kind = kind;
      count  = kind == "burst" ? 11 : kind == "chan" ? 5 : 12;
      for (int i = 0; i < count; i++) void'($fscanf(file, "%d", r.value[i]));
      if (kind == "burst") begin
        window[r.value[0]] = r.value[10];
        if (r.value[10] == 2) window_bursts++;
      end
      records.push_back(r);
    end
    $fclose(file);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_expected();
    read_inputs();
    cfg.mode = '0;
    data_bins.valid = 1'b0;
    data_bins.header = '0;
    data_bins.marker = 1'b0;
    data_bins.kind = BIN_ALL;
    data_bins.bin = '0;
    data_bins.pilot_negative = 1'b0;
    data_bins.data = '0;
    data_bins.first = 1'b0;
    data_bins.last = 1'b0;
    store.noise_var = '0;
    store.burst_id = '0;
    header = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // bin source: settings and the store change only once the previous burst has left
  always @(posedge clk) begin
    if (rst_n && (!data_bins.valid || data_bins.ready)) begin
      data_bins.valid <= 1'b0;
      while (records.size() != 0 && records[0].kind == "chan") begin
        channel[records[0].value[0]][0] = '{
            re: FP16_W'(records[0].value[1]),
            im: FP16_W'(records[0].value[2])
        };
        channel[records[0].value[0]][1] = '{
            re: FP16_W'(records[0].value[3]),
            im: FP16_W'(records[0].value[4])
        };
        void'(records.pop_front());
      end
      if (records.size() == 0) begin
        driving_done = 1'b1;
      end else if (records[0].kind == "burst") begin
        if (!data_bins.valid && received >= records[0].value[8]) begin
          int bank;
          bank = records[0].value[1];
          cfg.mode[bank].npilot <= NPILOT_W'(records[0].value[4]);
          cfg.mode[bank].ndata <= NDATA_W'(records[0].value[5]);
          cfg.mode[bank].llr_scale <= 16'(records[0].value[6]);
          store.noise_var <= FP16_W'(records[0].value[7]);
          store.burst_id <= burst_id_t'(records[0].value[0]);
          header = '0;
          header.burst_id = burst_id_t'(records[0].value[0]);
          header.bank = bank[0];
          header.log2n = LOG2N_W'(records[0].value[3]);
          header.two_ant = records[0].value[2] != 0;
          if (records[0].value[9] == 0) begin
            foreach (channel[i]) channel[i] = {$urandom(), $urandom()};
          end
          void'(records.pop_front());
        end
      end else if (window[header.burst_id] != 0 || $urandom_range(0, 5) != 0) begin
        record_t r;
        r = records.pop_front();
        data_bins.valid <= 1'b1;
        data_bins.header <= header;
        data_bins.header.job_type <= r.value[0] != 0 ? JOB_END : JOB_DATA;
        data_bins.header.symbol <= NSYM_W'(r.value[5]);
        data_bins.header.last <= r.value[6] != 0;
        data_bins.header.poison <= r.value[4] != 0;
        data_bins.header.end_kind <= end_kind_e'(r.value[7]);
        data_bins.marker <= r.value[0] != 0;
        data_bins.kind <= bin_kind_e'(r.value[1]);
        data_bins.bin <= BIN_IDX_W'(r.value[2]);
        data_bins.pilot_negative <= r.value[3] != 0;
        data_bins.data[0] <= '{re: BIN_W'(r.value[8]), im: BIN_W'(r.value[9])};
        data_bins.data[1] <= '{re: BIN_W'(r.value[10]), im: BIN_W'(r.value[11])};
      end
    end
  end

  // the latch of a burst is the cycle before its first beat is taken, since that beat waits for
  // nothing else in these pairs, and the next burst must reach the head before the factor is formed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && data_bins.valid && !data_bins.marker) begin
      int id;
      id = int'(data_bins.header.burst_id);
      if (!seen[id]) begin
        seen[id] = 1'b1;
        if (window[id] == 2) begin
          if (id == 0 || !accepted[id-1] || cycle >= latch_cycle[id-1] + FACTOR_CYCLES) begin
            $fatal(1, "FAIL eq: burst %0d reaches the head %0d cycles after the latch of burst %0d",
                   id, cycle - latch_cycle[id-1], id - 1);
          end
          window_checks++;
        end
      end
      if (data_bins.ready && !accepted[id]) begin
        accepted[id] = 1'b1;
        latch_cycle[id] = cycle - 1;
      end
    end
  end

  // channel store, three cycles from request to data
  logic [STORE_RD_LATENCY-1:0] request;
  logic [BIN_IDX_W-1:0] request_bin[STORE_RD_LATENCY];

  always @(posedge clk) begin
    request <= {request[STORE_RD_LATENCY-2:0], store.req};
    request_bin[0] <= store.bin;
    for (int i = 1; i < STORE_RD_LATENCY; i++) request_bin[i] <= request_bin[i-1];
    if (request[STORE_RD_LATENCY-2]) begin
      store.channel <= channel[request_bin[STORE_RD_LATENCY-2]];
    end else begin
      store.channel <= {$urandom(), $urandom()};
    end
  end

  assign store.rsp_valid = request[STORE_RD_LATENCY-1];

  // tracker stand-in: checks the pilots and posts the correction after a random delay
  initial begin
    pilots.post_valid = 1'b0;
    pilots.cpe = '0;
    pilots.slope = '0;
    forever begin
      @(posedge clk);
      if (rst_n && pilots.pilot_valid) begin
        pilot_t want;
        if (expected_pilots.size() == 0) $fatal(1, "FAIL eq: unexpected pilot");
        want = expected_pilots.pop_front();
        if (pilots.pilot_none !== want.none || pilots.pilot_last !== want.last ||
            pilots.header.symbol !== NSYM_W'(want.symbol) ||
            (!want.none && (pilots.pilot_freq !== (BIN_IDX_W + 1)'(want.freq) ||
            pilots.pilot_value.re !== EQ_W'(want.re) || pilots.pilot_value.im !== EQ_W'(want.im))))
        begin
          $fatal(1, "FAIL eq: pilot %0d of symbol %0d got (%0d,%0d) k=%0d want (%0d,%0d) k=%0d",
                 pilots_checked, want.symbol, $signed(pilots.pilot_value.re),
                 $signed(pilots.pilot_value.im), $signed(pilots.pilot_freq), want.re, want.im,
                 want.freq);
        end
        pilots_checked++;
        if (want.last) begin
          // in the window pairs the post comes two cycles after the pilot, as early as the tracker
          // posts, so the first data bin is taken as soon as the factor allows
          if (window[pilots.header.burst_id] == 2) begin
            @(posedge clk);
          end else begin
            repeat ($urandom_range(1, 60)) @(posedge clk);
          end
          pilots.post_valid <= 1'b1;
          pilots.cpe <= 16'(posts.pop_front());
          pilots.slope <= 20'(posts.pop_front());
          @(posedge clk);
          pilots.post_valid <= 1'b0;
          posts_made++;
        end
      end
    end
  end

  // sink with short and long holds
  initial begin
    symbols.ready = 1'b0;
    forever begin
      int choice;
      @(posedge clk);
      choice = $urandom_range(0, 99);
      if (choice < 3) begin
        symbols.ready <= 1'b0;
        repeat ($urandom_range(20, 300)) @(posedge clk);
      end else begin
        symbols.ready <= choice < 75;
      end
    end
  end

  // compare with the model
  int errors;

  always @(posedge clk) begin
    if (rst_n && symbols.valid && symbols.ready) begin
      output_t want;
      logic signed [EQ_W-1:0] got_re;
      logic signed [EQ_W-1:0] got_im;
      got_re = symbols.symbol.re;
      got_im = symbols.symbol.im;
      if (expected.size() == received) $fatal(1, "FAIL eq: extra output");
      want = expected[received];
      if (symbols.marker !== want.marker || symbols.header.burst_id !== burst_id_t'(want.burst) ||
          (!want.marker && (symbols.header.symbol !== NSYM_W'(want.symbol) ||
          symbols.header.last !== want.final_symbol || symbols.last !== want.last ||
          symbols.symbol.re !== EQ_W'(want.re) || symbols.symbol.im !== EQ_W'(want.im) ||
          symbols.weight !== WEIGHT_W'(want.weight)))) begin
        if (errors < 20) begin
          $display(
              "FAIL eq: output %0d burst %0d symbol %0d got (%0d,%0d) w=%0d last=%b want (%0d,%0d) w=%0d last=%b",
              received, want.burst, want.symbol, got_re, got_im, symbols.weight, symbols.last,
              want.re, want.im, want.weight, want.last);
        end
        errors++;
      end
      received++;
    end
  end

  initial begin
    wait (driving_done && received == expected.size());
    repeat (50) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL eq: %0d mismatches", errors);
    if (expected_pilots.size() != 0 || posts.size() != 0) begin
      $fatal(1, "FAIL eq: %0d pilots and %0d posts left", expected_pilots.size(), posts.size() / 2);
    end
    if (window_checks != window_bursts) begin
      $fatal(1, "FAIL eq: %0d of %0d latches checked in a factor window", window_checks,
             window_bursts);
    end
    $display("PASS eq: %0d outputs, %0d pilots, %0d posts, %0d latches in a factor window",
             received, pilots_checked, posts_made, window_checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL eq: watchdog, %0d of %0d outputs", received, expected.size());
  end

endmodule
