module tb_fft #(
    parameter int SLOTS = 3
);
  import ok_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int STIMULUS_KINDS = 6;

  typedef struct packed {
    logic bubble;
    logic marker;
    job_header_t header;
    logic antenna;
    dero_t sample;
    logic first;
    logic last;
  } in_beat_t;

  typedef struct packed {
    job_header_t header;
    logic marker;
    bin_kind_e kind;
    logic [BIN_IDX_W-1:0] bin;
    logic pilot_negative;
    bin_t [NANT-1:0] data;
    logic first;
    logic last;
  } payload_t;

  typedef struct {
    job_header_t header;
    logic marker;
    bin_kind_e kind;
    int bin;
    logic pilot_negative;
    int data_re[NANT];
    int data_im[NANT];
    real ref_re[NANT];
    real ref_im[NANT];
    real job_power;
    int job_count;
    logic first;
    logic last;
  } expect_t;

  import "DPI-C" function void fft_model(
    input  int log2n,
    input  int in_re [NMAX],
    input  int in_im [NMAX],
    output int out_re[NMAX],
    output int out_im[NMAX]
  );
  import "DPI-C" function void fft_reference(
    input  int  log2n,
    input  int  in_re [NMAX],
    input  int  in_im [NMAX],
    output real out_re[NMAX],
    output real out_im[NMAX]
  );

  logic clk;
  logic rst_n = 1'b0;

  ok_cfg_if cfg ();
  ok_job_if job ();
  ok_bin_if bin_port ();

  ok_fft #(
      .SLOTS(SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.fft),
      .job(job.sink),
      .bin_out(bin_port.source)
  );

  always begin
    clk = 1'b0;
    #(CLOCK_HALF);
    clk = 1'b1;
    #(CLOCK_HALF);
  end

  // run settings
  int seed = 1;
  int job_count = 20;
  int log2n_low = 6;
  int log2n_high = 6;
  int two_ant_mode = 2;
  int data_percent = 30;
  int marker_percent = 10;
  int gap_percent = 0;
  int bubble_max = 4;
  int stall_percent = 0;
  int long_stall = 0;
  int check_rate = 0;
  int change_pairs = 0;
  int kind_only = -1;
  int drain = 1;
  int reset_every = 0;
  int empty_lists = 0;
  int verbose = 0;
  int inner_bubbles = 0;
  real job_error_power = 0.0;
  real job_worst = 0.0;
  int job_values = 0;
  int resets_done = 0;
  longint max_cycles = 2000000;

  // statistics
  int errors = 0;
  int beats_seen = 0;
  int jobs_checked = 0;
  int markers_checked = 0;
  int flush_cycles;
  int first_stalls = 0;
  int no_wait = 0;
  int real_time = 0;
  int forced_type = -1;
  int pilot_pass = 0;
  bit pilots_open = 1'b0;
  longint worst_lag = 0;
  longint start_cycle[$];
  int start_log2n[$];
  int jobs_sent = 0;
  longint cycle;
  real worst_error[LOG2N_MAX+1];
  real error_power[LOG2N_MAX+1];
  real signal_power[LOG2N_MAX+1];
  int error_count[LOG2N_MAX+1];
  int signal_count[LOG2N_MAX+1];
  int saturated_bins = 0;

  expect_t expected[$];
  logic held;
  logic in_readout;
  logic [BIN_IDX_W:0] pilot_list[2][PILOT_MAX];
  logic [BIN_IDX_W:0] data_list[2][NMAX];
  int previous_log2n = -1;

  // configuration list port, data CFG_RD_LATENCY cycles after the request
  logic list_valid[CFG_RD_LATENCY];
  logic list_bank[CFG_RD_LATENCY];
  logic list_pilot[CFG_RD_LATENCY];
  logic [BIN_IDX_W-1:0] list_addr[CFG_RD_LATENCY];

  always_ff @(posedge clk) begin
    list_valid[0] <= cfg.list_rd_en;
    list_bank[0]  <= cfg.list_rd_bank;
    list_pilot[0] <= cfg.list_rd_pilot;
    list_addr[0]  <= cfg.list_rd_addr;
    for (int i = 1; i < CFG_RD_LATENCY; i++) begin
      list_valid[i] <= list_valid[i-1];
      list_bank[i]  <= list_bank[i-1];
      list_pilot[i] <= list_pilot[i-1];
      list_addr[i]  <= list_addr[i-1];
    end
  end

  always_comb begin
    if (!list_valid[CFG_RD_LATENCY-1]) begin
      cfg.list_rd_data = 'x;
    end else if (list_pilot[CFG_RD_LATENCY-1]) begin
      cfg.list_rd_data = pilot_list[list_bank[CFG_RD_LATENCY-1]][list_addr[CFG_RD_LATENCY-1][7:0]];
    end else begin
      cfg.list_rd_data = data_list[list_bank[CFG_RD_LATENCY-1]][list_addr[CFG_RD_LATENCY-1]];
    end
  end

  // cycle count and watchdog
  initial begin
    cycle = 0;
    flush_cycles = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (dut.flush) begin
        flush_cycles++;
      end
      if (cycle > max_cycles) begin
        $display("FAIL watchdog after %0d cycles, %0d beats outstanding", cycle, expected.size());
        $fatal(1);
      end
    end
  end

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real max_of(real a, real b);
    return a > b ? a : b;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("FAIL %s (cycle %0d)", text, cycle);
    if (errors > 20) begin
      $fatal(1);
    end
  endfunction

  // stimulus
  function automatic void make_samples(int log2n, int kind, output int re[NMAX],
                                       output int im[NMAX]);
    int  n = 1 << log2n;
    int  amplitude = random_range(256, 32767);
    int  where = random_range(0, n - 1);
    int  tone = random_range(0, n - 1);
    real phase = real'($urandom % 1000) / 1000.0;
    for (int i = 0; i < NMAX; i++) begin
      re[i] = 0;
      im[i] = 0;
    end
    for (int i = 0; i < n; i++) begin
      case (kind)
        0: begin
          re[i] = random_range(-32768, 32767);
          im[i] = random_range(-32768, 32767);
        end
        1: begin
          re[i] = random_range(-amplitude, amplitude);
          im[i] = random_range(-amplitude, amplitude);
        end
        2: begin
          if (i == where) begin
            re[i] = random_range(-32768, 32767);
            im[i] = random_range(-32768, 32767);
          end
        end
        3: begin
          real angle = 2.0 * 3.14159265358979323846 * (real'(tone) * real'(i) / real'(n) + phase);
          re[i] = int'($floor(amplitude * $cos(angle) + 0.5));
          im[i] = int'($floor(amplitude * $sin(angle) + 0.5));
        end
        4: begin
          re[i] = 32767;
          im[i] = -32768;
        end
        default: begin
          re[i] = random_range(-64, 64);
          im[i] = random_range(-64, 64);
        end
      endcase
    end
  endfunction

  // expected bins of one job
  task automatic expect_job(job_header_t header, int re[NANT][NMAX], int im[NANT][NMAX]);
    int n = 1 << header.log2n;
    int out_re[NANT][NMAX];
    int out_im[NANT][NMAX];
    real ref_re[NANT][NMAX];
    real ref_im[NANT][NMAX];
    int bins_of_job[$];
    bin_kind_e kinds[$];
    logic negative[$];
    real job_power;
    int job_count;
    for (int a = 0; a < NANT; a++) begin
      if (a == 0 || header.two_ant) begin
        fft_model(int'(header.log2n), re[a], im[a], out_re[a], out_im[a]);
        fft_reference(int'(header.log2n), re[a], im[a], ref_re[a], ref_im[a]);
      end else begin
        for (int k = 0; k < NMAX; k++) begin
          out_re[a][k] = 0;
          out_im[a][k] = 0;
          ref_re[a][k] = 0.0;
          ref_im[a][k] = 0.0;
        end
      end
    end
    if (header.job_type == JOB_DATA) begin
      for (int i = 0; i < int'(cfg.mode[header.bank].npilot); i++) begin
        bins_of_job.push_back(int'(pilot_list[header.bank][i][BIN_IDX_W-1:0]) & (n - 1));
        kinds.push_back(BIN_PILOT);
        negative.push_back(pilot_list[header.bank][i][BIN_IDX_W]);
      end
      for (int i = 0; i < int'(cfg.mode[header.bank].ndata); i++) begin
        bins_of_job.push_back(int'(data_list[header.bank][i][BIN_IDX_W-1:0]) & (n - 1));
        kinds.push_back(BIN_DATA);
        negative.push_back(1'b0);
      end
    end else begin
      for (int i = 0; i < n; i++) begin
        bins_of_job.push_back((i + n / 2) % n);
        kinds.push_back(BIN_ALL);
        negative.push_back(1'b0);
      end
    end
    // power of the whole exact spectrum, the scale of the accuracy bound
    job_power = 0.0;
    job_count = 0;
    for (int a = 0; a < (header.two_ant ? 2 : 1); a++) begin
      for (int k = 0; k < n; k++) begin
        job_power += ref_re[a][k] * ref_re[a][k] + ref_im[a][k] * ref_im[a][k];
        job_count += 2;
      end
    end
    foreach (bins_of_job[i]) begin
      expect_t e;
      int k = bins_of_job[i];
      e.header = header;
      e.marker = 1'b0;
      e.kind = kinds[i];
      e.bin = k;
      e.pilot_negative = negative[i];
      for (int a = 0; a < NANT; a++) begin
        e.data_re[a] = out_re[a][k];
        e.data_im[a] = out_im[a][k];
        e.ref_re[a]  = ref_re[a][k];
        e.ref_im[a]  = ref_im[a][k];
      end
      e.first = i == 0;
      e.last = i == bins_of_job.size() - 1;
      e.job_power = e.last ? job_power : 0.0;
      e.job_count = e.last ? job_count : 0;
      expected.push_back(e);
    end
  endtask

  // job port driver, payload set after the falling edge
  task automatic put(in_beat_t beat);
    job.valid = 1'b1;
    job.bubble = beat.bubble;
    job.marker = beat.marker;
    job.header = beat.header;
    job.antenna = beat.antenna;
    job.index = index_t'($urandom);
    job.sample = beat.sample;
    job.first = beat.first;
    job.last = beat.last;
    #1;
    while (!job.ready) begin
      if (beat.first && !beat.bubble && !beat.marker && jobs_sent > 0) begin
        first_stalls++;
      end
      @(negedge clk);
      #1;
    end
    if (beat.first && !beat.bubble && !beat.marker) begin
      start_cycle.push_back(cycle);
      start_log2n.push_back(int'(beat.header.log2n));
    end
    @(negedge clk);
    job.valid  = 1'b0;
    job.bubble = 1'bx;
    job.marker = 1'bx;
    job.first  = 1'bx;
    job.last   = 1'bx;
    job.sample = 'x;
  endtask

  task automatic idle(int cycles);
    job.valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic bubbles(int count);
    in_beat_t beat = '0;
    beat.bubble = 1'b1;
    beat.header = job_header_t'({$urandom, $urandom});
    repeat (count) put(beat);
  endtask

  task automatic send_marker();
    in_beat_t beat = '0;
    expect_t  e;
    beat.marker = 1'b1;
    beat.header = job_header_t'({$urandom, $urandom});
    beat.header.job_type = JOB_END;
    e.header = beat.header;
    e.marker = 1'b1;
    e.kind = BIN_ALL;
    e.bin = 0;
    e.pilot_negative = 1'b0;
    for (int a = 0; a < NANT; a++) begin
      e.data_re[a] = 0;
      e.data_im[a] = 0;
    end
    e.first = 1'b1;
    e.last  = 1'b1;
    expected.push_back(e);
    put(beat);
  endtask

  // reset in the middle of a job, the next beat is presented in the first cycle after it
  task automatic reset_now();
    rst_n = 1'b0;
    job.valid = 1'b0;
    repeat (4) @(negedge clk);
    expected.delete();
    held = 1'b0;
    in_readout = 1'b0;
    rst_n = 1'b1;
    resets_done++;
  endtask

  task automatic send_job(int log2n);
    int n = 1 << log2n;
    int re[NANT][NMAX];
    int im[NANT][NMAX];
    int reset_at = -1;
    int poison_from;
    job_header_t header;
    in_beat_t beat;
    if (reset_every > 0 && random_range(1, reset_every) == 1) begin
      reset_at = random_range(0, n - 1);
    end
    header = job_header_t'({$urandom, $urandom});
    header.log2n = LOG2N_W'(log2n);
    header.two_ant = two_ant_mode == 2 ? 1'($urandom) : 1'(two_ant_mode);
    if (forced_type >= 0) begin
      header.job_type = job_type_e'(forced_type);
    end else if (random_range(0, 99) < data_percent) begin
      header.job_type = JOB_DATA;
    end else begin
      case ($urandom % 3)
        0: header.job_type = JOB_LTS1;
        1: header.job_type = JOB_LTS2;
        default: header.job_type = JOB_SYNC_REFRESH;
      endcase
    end
    for (int a = 0; a < NANT; a++) begin
      int kind;
      kind = kind_only >= 0 ? kind_only : random_range(0, STIMULUS_KINDS - 1);
      make_samples(log2n, kind, re[a], im[a]);
      if (verbose != 0) begin
        $display("send log2n %0d antenna %0d stimulus %0d", log2n, a, kind);
      end
    end
    // poison raised partway through, as the framer does on an overwritten read
    poison_from = -1;
    if (!header.poison && random_range(0, 3) == 0) begin
      poison_from   = random_range(1, (header.two_ant ? 2 * n : n) - 1);
      header.poison = 1'b1;
    end
    expect_job(header, re, im);
    if (poison_from >= 0) begin
      header.poison = 1'b0;
    end
    for (int a = 0; a < (header.two_ant ? 2 : 1); a++) begin
      for (int i = 0; i < n; i++) begin
        beat = '0;
        beat.header = header;
        if (poison_from >= 0 && a * n + i >= poison_from) begin
          beat.header.poison = 1'b1;
        end
        beat.antenna = 1'(a);
        beat.sample.re = DERO_W'(re[a][i]);
        beat.sample.im = DERO_W'(im[a][i]);
        beat.first = a == 0 && i == 0;
        beat.last = i == n - 1 && a == (header.two_ant ? 1 : 0);
        if (a == 0 && i == reset_at) begin
          reset_now();
          return;
        end
        put(beat);
        // bubbles inside a job are taken and ignored
        if (!beat.last && inner_bubbles > 0 && random_range(0, 99) < inner_bubbles) begin
          bubbles(random_range(1, 3));
        end
        if (gap_percent > 0 && random_range(0, 99) < gap_percent) begin
          idle(random_range(1, 3));
        end
      end
    end
    previous_log2n = log2n;
    jobs_sent++;
  endtask

  // output side
  payload_t held_payload;
  int stall_left;

  function automatic payload_t payload();
    return {
      bin_port.header,
      bin_port.marker,
      bin_port.kind,
      bin_port.bin,
      bin_port.pilot_negative,
      bin_port.data,
      bin_port.first,
      bin_port.last
    };
  endfunction

  task automatic check_beat();
    expect_t e;
    if (expected.size() == 0) begin
      fail("unexpected output beat");
      return;
    end
    e = expected.pop_front();
    beats_seen++;
    if (bin_port.marker !== e.marker || bin_port.header !== e.header || bin_port.first !== e.first
        || bin_port.last !== e.last || bin_port.kind !== e.kind) begin
      fail($sformatf(
           "beat %0d framing: marker %b/%b first %b/%b last %b/%b kind %0d/%0d hdr %h/%h",
           beats_seen,
           bin_port.marker,
           e.marker,
           bin_port.first,
           e.first,
           bin_port.last,
           e.last,
           bin_port.kind,
           e.kind,
           bin_port.header,
           e.header
           ));
      return;
    end
    if (e.marker) begin
      markers_checked++;
      return;
    end
    if (int'(bin_port.bin) != e.bin || bin_port.pilot_negative !== e.pilot_negative) begin
      fail($sformatf(
           "beat %0d bin %0d expected %0d, negative %b expected %b",
           beats_seen,
           bin_port.bin,
           e.bin,
           bin_port.pilot_negative,
           e.pilot_negative
           ));
    end
    for (int a = 0; a < NANT; a++) begin
      int got_re = int'(bin_port.data[a].re);
      int got_im = int'(bin_port.data[a].im);
      if (got_re != e.data_re[a] || got_im != e.data_im[a]) begin
        fail($sformatf(
             "beat %0d log2n %0d bin %0d antenna %0d got (%0d, %0d) model (%0d, %0d)",
             beats_seen,
             e.header.log2n,
             e.bin,
             a,
             got_re,
             got_im,
             e.data_re[a],
             e.data_im[a]
             ));
      end
      if (a == 0 || e.header.two_ant) begin
        real limit = real'((1 << (BIN_W - 1)) - 1);
        if (magnitude(e.ref_re[a]) < limit && magnitude(e.ref_im[a]) < limit) begin
          real dr = real'(got_re) - e.ref_re[a];
          real di = real'(got_im) - e.ref_im[a];
          worst_error[e.header.log2n] = max_of(worst_error[e.header.log2n], magnitude(dr));
          worst_error[e.header.log2n] = max_of(worst_error[e.header.log2n], magnitude(di));
          error_power[e.header.log2n] += dr * dr + di * di;
          error_count[e.header.log2n] += 2;
          job_error_power += dr * dr + di * di;
          job_values += 2;
          job_worst = magnitude(dr) > job_worst ? magnitude(dr) : job_worst;
          job_worst = magnitude(di) > job_worst ? magnitude(di) : job_worst;
        end else begin
          saturated_bins++;
        end
      end
    end
    if (e.last) begin
      signal_power[e.header.log2n] += e.job_power;
      signal_count[e.header.log2n] += e.job_count;
      if (verbose != 0) begin
        $display("job %0d log2n %0d type %0d: %0d values, rms error %f, max error %f",
                 jobs_checked, e.header.log2n, e.header.job_type, job_values,
                 job_values == 0 ? 0.0 : $sqrt(job_error_power / job_values), job_worst);
      end
      job_error_power = 0.0;
      job_worst = 0.0;
      job_values = 0;
      jobs_checked++;
    end
  endtask

  initial
    forever begin
      @(negedge clk);
      if (real_time != 0 && pilots_open && bin_port.valid && bin_port.kind == BIN_DATA) begin
        pilots_open = 1'b0;
        stall_left  = pilot_pass;
      end
      if (real_time != 0 && bin_port.valid && bin_port.header.job_type == JOB_SYNC_REFRESH) begin
        bin_port.ready = cycle[0];
      end else if (stall_left > 0) begin
        stall_left--;
        bin_port.ready = 1'b0;
      end else if (long_stall > 0 && random_range(0, 999) < 2) begin
        stall_left = random_range(50, long_stall);
        bin_port.ready = 1'b0;
      end else begin
        bin_port.ready = random_range(0, 99) >= stall_percent;
      end
      #1;
      if (!rst_n) begin
        held = 1'b0;
        in_readout = 1'b0;
        if (bin_port.valid) begin
          fail("output valid during reset");
        end
        if (job.ready) begin
          fail("job ready during reset");
        end
      end else begin
        if (held && (!bin_port.valid || payload() !== held_payload)) begin
          fail("output payload changed while stalled");
        end
        held = bin_port.valid && !bin_port.ready;
        held_payload = payload();
        if (bin_port.valid && bin_port.ready) begin
          if (check_rate != 0 && bin_port.first) begin
            in_readout = 1'b1;
          end
          if (bin_port.kind == BIN_PILOT) pilots_open = 1'b1;
          check_beat();
          if (bin_port.last) begin
            in_readout = 1'b0;
          end
        end else if (check_rate != 0 && in_readout && bin_port.ready && !bin_port.valid) begin
          fail("gap inside a readout with the output ready");
        end
      end
    end

  // configuration banks
  task automatic set_lists();
    for (int b = 0; b < 2; b++) begin
      cfg.mode[b] = '0;
      cfg.mode[b].npilot = NPILOT_W'(random_range(0, 16));
      cfg.mode[b].ndata = NDATA_W'(random_range(1, 80));
      for (int i = 0; i < PILOT_MAX; i++) begin
        pilot_list[b][i] = (BIN_IDX_W + 1)'($urandom);
      end
      for (int i = 0; i < NMAX; i++) begin
        data_list[b][i] = (BIN_IDX_W + 1)'($urandom);
      end
    end
    if (empty_lists != 0) begin
      cfg.mode[1].npilot = '0;
      cfg.mode[1].ndata  = '0;
      cfg.mode[0].npilot = '0;
    end
    cfg.active_valid = 1'b1;
    cfg.active_bank = 1'b0;
    cfg.bank_activate = 1'b0;
    cfg.global_cfg = '0;
    cfg.soft_reset = 1'b0;
  endtask

  initial begin
    int unused_seed;
    held = 1'b0;
    in_readout = 1'b0;
    stall_left = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("jobs=%d", job_count));
    void'($value$plusargs("log2n_low=%d", log2n_low));
    void'($value$plusargs("log2n_high=%d", log2n_high));
    void'($value$plusargs("two_ant=%d", two_ant_mode));
    void'($value$plusargs("data=%d", data_percent));
    void'($value$plusargs("markers=%d", marker_percent));
    void'($value$plusargs("gaps=%d", gap_percent));
    void'($value$plusargs("bubbles=%d", bubble_max));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("long_stall=%d", long_stall));
    void'($value$plusargs("check_rate=%d", check_rate));
    void'($value$plusargs("no_wait=%d", no_wait));
    void'($value$plusargs("real_time=%d", real_time));
    void'($value$plusargs("change=%d", change_pairs));
    void'($value$plusargs("kind=%d", kind_only));
    void'($value$plusargs("drain=%d", drain));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("empty_lists=%d", empty_lists));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("inner_bubbles=%d", inner_bubbles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    unused_seed = $urandom(seed);
    for (int m = 0; m <= LOG2N_MAX; m++) begin
      worst_error[m]  = 0.0;
      error_power[m]  = 0.0;
      signal_power[m] = 0.0;
      error_count[m]  = 0;
    end

    set_lists();
    job.valid = 1'b0;
    bin_port.ready = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (change_pairs > 0) begin
      // a long job closely followed by a short one, with the drain the framer sends
      for (int p = 0; p < change_pairs; p++) begin
        int big;
        big = LOG2N_MAX - p % 3;
        send_job(big);
        if (drain != 0) begin
          bubbles((1 << big) + 64);
        end
        send_job(6);
        send_job(6);
        bubbles(64 + 64);
      end
    end

    // tightest sync setting at 20 MSps: G = 0, a 31-chip word after every data symbol and a
    // refresh job per word, issued after the next data job; the equalizer stalls a data
    // readout for its pilot pass and the channel estimator takes refresh bins every other cycle
    if (real_time != 0) begin
      longint period;
      longint origin;
      int n;
      n = 1 << log2n_low;
      period = 4 * (longint'(n) + 31);
      for (int b = 0; b < 2; b++) begin
        cfg.mode[b].npilot = NPILOT_W'(n / 16);
        cfg.mode[b].ndata  = NDATA_W'(3 * n / 4);
      end
      pilot_pass = 20 + n / 16 + 48;
      origin = cycle;
      for (int m = 0; m < job_count; m++) begin
        longint arrival;
        arrival = origin + longint'(m) * period;
        while (cycle < arrival) @(negedge clk);
        forced_type = int'(JOB_DATA);
        send_job(log2n_low);
        if (start_cycle[$] - arrival > worst_lag) worst_lag = start_cycle[$] - arrival;
        if (m > 0) begin
          forced_type = int'(JOB_SYNC_REFRESH);
          send_job(log2n_low);
        end
      end
      $display("real time: %0d data jobs, widest lag of a data job behind its window %0d cycles",
               job_count, worst_lag);
      if (worst_lag > period)
        fail($sformatf("data jobs fall behind real time by %0d cycles", worst_lag));
      job_count = 0;
    end

    for (int j = 0; j < job_count; j++) begin
      int log2n;
      log2n = random_range(log2n_low, log2n_high);
      if (drain != 0 && previous_log2n >= 0 && log2n != previous_log2n) begin
        bubbles((1 << previous_log2n) + 64);
      end
      if (random_range(0, 99) < marker_percent) begin
        send_marker();
      end
      send_job(log2n);
      if (bubble_max > 0) begin
        bubbles(random_range(0, bubble_max));
      end
      if (gap_percent > 0) begin
        idle(random_range(0, 4));
      end
    end
    if (marker_percent > 0) begin
      send_marker();
    end

    // final drain, then nothing more is sent
    if (previous_log2n >= 0) begin
      bubbles((1 << previous_log2n) + 64);
    end
    idle(1);
    while (expected.size() != 0) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (bin_port.valid) begin
      fail("output valid after the last expected beat");
    end

    for (int m = LOG2N_MIN; m <= LOG2N_MAX; m++) begin
      if (error_count[m] != 0) begin
        real rms;
        real signal;
        real rms_bound;
        real max_bound;
        rms = $sqrt(error_power[m] / error_count[m]);
        signal = $sqrt(signal_power[m] / signal_count[m]);
        rms_bound = 0.5 + 8.0e-5 * signal;
        max_bound = 2.0 + 1.5e-4 * signal * $sqrt(real'(1 << m));
        $display(
            "log2n %0d: %0d values, rms error %f (bound %f), max error %f (bound %f), rms signal %f",
            m, error_count[m], rms, rms_bound, worst_error[m], max_bound, signal);
        if (rms > rms_bound) begin
          fail($sformatf("log2n %0d rms error above bound", m));
        end
        if (worst_error[m] > max_bound) begin
          fail($sformatf("log2n %0d max error above bound", m));
        end
      end
    end
    if (reset_every > 0 && resets_done == 0) begin
      fail("no reset was applied");
    end
    // real time with a sync word of 31 chips and a refresh after every data symbol at G = 0
    // needs two jobs in 4 (N + 31) cycles
    if (check_rate != 0) begin
      longint worst;
      longint allowed;
      worst   = 0;
      allowed = 0;
      for (int i = 1; i < start_cycle.size(); i++) begin
        if (start_log2n[i] == start_log2n[i-1] && start_cycle[i] - start_cycle[i-1] > worst) begin
          worst   = start_cycle[i] - start_cycle[i-1];
          allowed = 2 * ((longint'(1) << start_log2n[i]) + 31);
        end
      end
      $display("back-to-back jobs: %0d starts, widest interval %0d cycles, real time needs %0d",
               start_cycle.size(), worst, allowed);
      if (start_cycle.size() < 3) fail("too few jobs to measure the job rate");
      if (worst > allowed) fail($sformatf("job interval %0d cycles above %0d", worst, allowed));
    end
    if (no_wait != 0 && first_stalls != 0) begin
      fail($sformatf("first beats stalled %0d times in back-to-back jobs", first_stalls));
    end
    $display("jobs %0d markers %0d beats %0d saturated values %0d first-beat stalls %0d",
             jobs_checked, markers_checked, beats_seen, saturated_bins, first_stalls);
    $display("cycles %0d self-flush cycles %0d resets %0d", cycle, flush_cycles, resets_done);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
