module tb_eq_chain;
  import ok_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;

  typedef struct {
    string kind;
    int value[13];
  } record_t;

  typedef struct {
    logic close;
    int burst;
    int symbol;
    logic final_symbol;
    int constellation;
    string bits;
    int bank;
    int end_kind;
    int symbols;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  ok_cfg_if cfg ();
  ok_status_if status ();
  ok_bin_if data_bins ();
  ok_store_rd_if store ();
  ok_pilot_if pilots ();
  ok_phase_if loop_phase ();
  ok_symbol_if symbols ();
  ok_llr_if llrs ();

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [31:0] m_axis_tuser;

  ok_pilot u_pilot (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .pilots(pilots.tracker),
      .loop_update(loop_phase.source),
      .status(status.pilot)
  );

  ok_eq u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .data_bins(data_bins.sink),
      .store(store.reader),
      .pilots(pilots.equalizer),
      .symbols(symbols.source)
  );

  ok_demap u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .symbols(symbols.sink),
      .llrs(llrs.source)
  );

  ok_packer u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .datapath_rst_n(rst_n),
      .cfg(cfg.reader),
      .llrs(llrs.sink),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .status(status.packer)
  );

  int seed;
  bit full_rate;
  bit reset_run;
  int current_burst;
  int resets;
  record_t records[$];
  expected_t expected[$];
  int outputs;
  int beats_checked;
  int bit_errors;
  int bits_checked;
  int erasures;
  int closes_checked;
  fp16c_t [NANT-1:0] channel[NMAX];
  job_header_t header;
  bit driving_done;
  longint last_bin_cycle;
  longint cycle;
  int worst_latency;

  // stage times of each symbol: pilot pass, equalizer data, demapper and packer
  longint first_pilot_cycle;
  longint last_pilot_cycle;
  longint post_cycle;
  longint eq_last_cycle;
  bit pilot_open;
  int worst_pilot_pass;
  int worst_tracker;
  int worst_eq_data;
  int worst_tail;

  task automatic read_files();
    int file;
    string kind;
    file = $fopen("chain_input.txt", "r");
    if (file == 0) $fatal(1, "FAIL eq_chain: no input file");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      record_t r;
      int count;
      r.kind = kind;
      count  = kind == "burst" ? 10 : kind == "chan" ? 5 : 12;
      for (int i = 0; i < count; i++) void'($fscanf(file, "%d", r.value[i]));
      records.push_back(r);
    end
    $fclose(file);
    file = $fopen("chain_expected.txt", "r");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      expected_t e;
      e.close = kind == "close";
      if (e.close) begin
        void'($fscanf(file, "%d %d %d %d", e.burst, e.bank, e.end_kind, e.symbols));
      end else begin
        e.burst = kind.atoi();
        void'($fscanf(file, "%d %d %d %s", e.symbol, e.final_symbol, e.constellation, e.bits));
      end
      expected.push_back(e);
    end
    $fclose(file);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    full_rate = $test$plusargs("full_rate");
    reset_run = $test$plusargs("reset_mid_burst");
    void'($urandom(seed));
    read_files();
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

  always @(posedge clk) cycle <= cycle + 1;

  // bin source, a burst starts once the previous one has left the stream
  always @(posedge clk) begin
    // a beat offered in the cycle the reset starts belongs to the burst that is dropped
    if (!rst_n) data_bins.valid <= 1'b0;
    if (rst_n && data_bins.valid && data_bins.ready && !data_bins.marker) last_bin_cycle <= cycle;
    if (rst_n && data_bins.valid && data_bins.ready && !data_bins.marker &&
        data_bins.kind == BIN_PILOT && !data_bins.header.poison) begin
      if (!pilot_open) first_pilot_cycle <= cycle;
      last_pilot_cycle <= cycle;
      pilot_open <= 1'b1;
    end
    if (rst_n && pilots.post_valid) begin
      post_cycle <= cycle;
      if (pilot_open) begin
        if (int'(cycle - first_pilot_cycle) > worst_pilot_pass) begin
          worst_pilot_pass <= int'(cycle - first_pilot_cycle);
        end
        if (int'(cycle - last_pilot_cycle) > worst_tracker) begin
          worst_tracker <= int'(cycle - last_pilot_cycle);
        end
      end
      pilot_open <= 1'b0;
    end
    if (rst_n && symbols.valid && symbols.ready && !symbols.marker && symbols.last) begin
      eq_last_cycle <= cycle;
      if (int'(cycle - post_cycle) > worst_eq_data) worst_eq_data <= int'(cycle - post_cycle);
    end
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
        if (!data_bins.valid && (expected.size() == 0 || expected[0].burst >= records[0].value[0]))
        begin
          int bank;
          bank = records[0].value[1];
          cfg.mode[bank].two_ant <= records[0].value[2] != 0;
          cfg.mode[bank].log2n <= LOG2N_W'(records[0].value[3]);
          cfg.mode[bank].npilot <= NPILOT_W'(records[0].value[4]);
          cfg.mode[bank].ndata <= NDATA_W'(records[0].value[5]);
          cfg.mode[bank].constellation <= const_e'(records[0].value[6]);
          cfg.mode[bank].llr_scale <= 16'(records[0].value[7]);
          store.noise_var <= FP16_W'(records[0].value[8]);
          store.burst_id <= burst_id_t'(records[0].value[0]);
          header = '0;
          header.burst_id = burst_id_t'(records[0].value[0]);
          current_burst = records[0].value[0];
          header.bank = bank[0];
          header.log2n = LOG2N_W'(records[0].value[3]);
          header.two_ant = records[0].value[2] != 0;
          foreach (channel[i]) channel[i] = {$urandom(), $urandom()};
          void'(records.pop_front());
        end
      end else if (full_rate || $urandom_range(0, 5) != 0) begin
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

  // stream sink
  always @(posedge clk) begin
    int choice;
    choice = $urandom_range(0, 99);
    if (full_rate) begin
      m_axis_tready <= 1'b1;
    end else if (choice < 2) begin
      m_axis_tready <= 1'b0;
      repeat ($urandom_range(20, 300)) @(posedge clk);
    end else begin
      m_axis_tready <= choice < 70;
    end
  end

  // hard decisions against the transmitted bits, headers against the burst
  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      expected_t e;
      int m;
      if (expected.size() == 0 || expected[0].close) $fatal(1, "FAIL eq_chain: unexpected beat");
      e = expected.pop_front();
      m = e.bits.len();
      if (m_axis_tuser[7:0] != 8'(e.burst) || m_axis_tuser[23:8] != 16'(e.symbol) ||
          m_axis_tuser[26:24] != 3'(e.constellation) || m_axis_tuser[27] != e.final_symbol ||
          m_axis_tuser[31:28] != 4'b0 || m_axis_tkeep != 8'((1 << m) - 1) ||
          m_axis_tlast != (expected.size() == 0 || expected[0].close ||
                           expected[0].symbol != e.symbol)) begin
        $fatal(1, "FAIL eq_chain: beat %0d header user=%h keep=%h last=%b", beats_checked,
               m_axis_tuser, m_axis_tkeep, m_axis_tlast);
      end
      for (int i = 0; i < m; i++) begin
        logic signed [7:0] llr;
        llr = m_axis_tdata[8*i+:8];
        bits_checked++;
        if (llr == 0) begin
          erasures++;
        end else if ((llr > 0) != (e.bits[i] == "1")) begin
          if (bit_errors < 10) begin
            $display("bit error: burst %0d symbol %0d bit %0d llr %0d", e.burst, e.symbol, i, llr);
          end
          bit_errors++;
        end
      end
      if (m_axis_tlast) begin
        if (cycle - last_bin_cycle > worst_latency) worst_latency = int'(cycle - last_bin_cycle);
        if (cycle - eq_last_cycle > worst_tail) worst_tail = int'(cycle - eq_last_cycle);
      end
      beats_checked++;
      outputs++;
    end
    if (rst_n && status.burst_close) begin
      expected_t e;
      if (expected.size() == 0 || !expected[0].close) $fatal(1, "FAIL eq_chain: unexpected close");
      e = expected.pop_front();
      if (status.burst_close_id != 8'(e.burst) || status.burst_close_bank != e.bank[0] ||
          status.burst_close_kind != end_kind_e'(e.end_kind) ||
          status.burst_close_symbols != 16'(e.symbols)) begin
        $fatal(1, "FAIL eq_chain: close of burst %0d wrong, %0d symbols", e.burst,
               status.burst_close_symbols);
      end
      closes_checked++;
      outputs++;
    end
  end

  // reset in the middle of a burst: what is in flight is lost, the next burst must be exact
  initial begin
    if (reset_run) begin
      for (int target = 1; target <= 3; target += 2) begin
        wait (current_burst == target && beats_checked > 0);
        repeat ($urandom_range(30, 120)) @(posedge clk);
        rst_n <= 1'b0;
        data_bins.valid <= 1'b0;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        while (records.size() != 0 && records[0].kind != "burst") void'(records.pop_front());
        while (expected.size() != 0 && expected[0].burst <= target) void'(expected.pop_front());
        resets++;
        rst_n <= 1'b1;
      end
    end
  end

  initial begin
    wait (driving_done && expected.size() == 0);
    repeat (20) @(posedge clk);
    if (bit_errors != 0) $fatal(1, "FAIL eq_chain: %0d bit errors", bit_errors);
    if (erasures * 100 > bits_checked) begin
      $fatal(1, "FAIL eq_chain: %0d of %0d LLRs are zero", erasures, bits_checked);
    end
    $display("PASS eq_chain: %0d beats, %0d closes, %0d bits, no bit errors, %0d zero LLRs",
             beats_checked, closes_checked, bits_checked, erasures);
    $display("worst latency from a symbol's last bin to its last beat: %0d cycles", worst_latency);
    $display("MEASURE pilot_pass_cycles %0d", worst_pilot_pass);
    $display("MEASURE last_pilot_to_post_cycles %0d", worst_tracker);
    $display("MEASURE post_to_last_equalized_cycles %0d", worst_eq_data);
    $display("MEASURE last_equalized_to_last_beat_cycles %0d", worst_tail);
    // equalizer pilot latency of 20 cycles and the tracker's longest post time of 51 cycles
    if (full_rate && worst_tracker > 20 + 51 + 1) begin
      $fatal(1, "FAIL eq_chain: post %0d cycles after the last pilot", worst_tracker);
    end
    if (reset_run && resets != 2) $fatal(1, "FAIL eq_chain: %0d resets made", resets);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL eq_chain: watchdog, %0d beats, %0d bit errors", beats_checked, bit_errors);
  end

endmodule
