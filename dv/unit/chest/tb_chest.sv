module tb_chest;
  import ok_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SIZE_MAX = NMAX;
  localparam int MAX_UPDATES = 16;
  // status.snr_valid after the cycle in which copy 2's last bin is accepted
  localparam int UPDATE_CYCLES = 30;

  typedef struct {
    job_header_t header;
    logic marker;
    bin_kind_e kind;
    logic [BIN_IDX_W-1:0] bin;
    logic pilot_negative;
    bin_t [NANT-1:0] data;
    logic first;
    logic last;
    int epoch;
  } beat_t;

  typedef struct {
    int  burst;
    int  noise_var;
    int  snr;
    real noise_true;
    real snr_true;
    real bound;
    int  antennas;
    int  points;
    int  parts[SIZE_MAX][4];
    int  used[SIZE_MAX];
    real truth[SIZE_MAX][4];
    real nmse_max;
    real gain_min;
    real gain_max;
  } update_t;

  typedef struct {
    int burst;
    int tap;
    int value[4];
  } cir_t;

  typedef struct {
    int bin;
    bit full;
    int due;
  } read_t;

  logic clk;
  logic rst_n;

  ok_cfg_if cfg ();
  ok_bin_if fft_bins ();
  ok_bin_if data_bins ();
  ok_tap_if #(.WIDTH(SYNC_CORR_W)) sync_taps ();
  ok_tap_if #(.WIDTH(DERO_W)) cir ();
  ok_store_rd_if store ();
  ok_status_if status ();

  ok_chest dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.chest),
      .fft_bins(fft_bins.sink),
      .sync_taps(sync_taps.sink),
      .cir(cir.source),
      .data_bins(data_bins.source),
      .store(store.store),
      .status(status.chest)
  );

  // test state
  string case_name;
  int ready_pct;
  int gap_pct;
  int cycle;
  bit driver_done;
  bit in_reset;
  beat_t forward_queue[$];
  read_t read_queue[$];
  read_t response_queue[$];
  update_t updates[MAX_UPDATES];
  int update_count;
  int update_index;
  int image[SIZE_MAX][4];
  int last_update_burst;
  int full_reads_left;
  int full_read_size;
  int full_responses_left;
  real error_sum;
  real truth_sum;
  real estimate_sum;
  int beats_forwarded;
  int copy2_done_cycle;
  int last_tap_cycle;
  int last_set_cycle;
  int last_read_cycle;
  int product_start;
  bit cir_started;
  int product_checks;
  bit burst_closed;
  int closed_burst;
  int word_burst;
  int marker_wait_reads;
  int refresh_parts[MAX_UPDATES][SIZE_MAX][4];
  int refresh_count;
  int image_epoch;
  int copy2_epochs[$];
  int epoch;
  bit last_was_refresh;
  cir_t cir_queue[$];
  int cir_received;
  logic [15:0] sync_matrix[2][SYNC_MATRIX_SIZE];
  localparam int SYNC_LANES = $bits(cfg.sync_rd_data) / FP16_W;
  localparam int PRODUCT_CYCLES = SYNC_MATRIX_SIZE / SYNC_LANES + 8;
  localparam int PHASE_CYCLES = 55;
  localparam int DECIDE_CYCLES = 5;
  logic [SYNC_LANES-1:0][FP16_W-1:0] sync_stage;
  int read_due;
  int read_delay_max;
  int resets;
  int reads_checked;
  logic [3:0] lts_table[2][NMAX];
  logic [3:0] lts_stage;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // LTS value port, two cycles
  always_ff @(posedge clk) begin
    if (cfg.lts_rd_en) begin
      lts_stage <= lts_table[cfg.lts_rd_bank][cfg.lts_rd_addr];
    end
    cfg.lts_rd_data <= lts_stage;
  end

  // sync matrix port, two cycles
  always_ff @(posedge clk) begin
    if (cfg.sync_rd_en) begin
      for (int l = 0; l < SYNC_LANES; l++) begin
        sync_stage[l] <= sync_matrix[cfg.sync_rd_bank][SYNC_LANES*int'(cfg.sync_rd_addr)+l];
      end
    end
    cfg.sync_rd_data <= sync_stage;
  end

  function automatic real half_to_real(int bits);
    int  exponent = (bits >> 10) & 31;
    int  fraction = bits & 1023;
    real value;
    if (exponent == 0) begin
      value = fraction * 2.0 ** (-24);
    end else begin
      value = (1024 + fraction) * 2.0 ** (exponent - 25);
    end
    return bits[15] ? -value : value;
  endfunction

  function automatic void fail(string message);
    $display("FAIL %s: %s (cycle %0d)", case_name, message, cycle);
    $fatal(1, "%s", message);
  endfunction

  function automatic int channel_part(fp16c_t [NANT-1:0] channel, int part);
    case (part)
      0: return int'(channel[0].re);
      1: return int'(channel[0].im);
      2: return int'(channel[1].re);
      default: return int'(channel[1].im);
    endcase
  endfunction

  // expected results
  task automatic load_expect(string path);
    int file;
    string line;
    int value[6];
    real number[6];
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    update_count = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.substr(0, 0) == "R") begin
        update_t update;
        void'($sscanf(
            line,
            "R %d %d %d %f %f %f %d %d",
            value[0],
            value[1],
            value[2],
            number[0],
            number[1],
            number[2],
            value[3],
            value[4]
        ));
        update.burst = value[0];
        update.noise_var = value[1];
        update.snr = value[2];
        update.noise_true = number[0];
        update.snr_true = number[1];
        update.bound = number[2];
        update.antennas = value[3];
        update.points = value[4];
        updates[update_count] = update;
        update_count++;
        last_was_refresh = 1'b0;
      end else if (line.substr(0, 0) == "U") begin
        refresh_count++;
        last_was_refresh = 1'b1;
      end else if (line.substr(0, 0) == "C") begin
        cir_t expected_cir;
        void'($sscanf(
            line, "C %d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4], value[5]
        ));
        expected_cir.burst = value[0];
        expected_cir.tap   = value[1];
        for (int p = 0; p < 4; p++) expected_cir.value[p] = value[p+2];
        cir_queue.push_back(expected_cir);
      end else if (line.substr(0, 0) == "S") begin
        void'($sscanf(line, "S %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4]));
        for (int p = 0; p < 4; p++) begin
          if (last_was_refresh) refresh_parts[refresh_count-1][value[0]][p] = value[p+1];
          else updates[update_count-1].parts[value[0]][p] = value[p+1];
        end
      end else if (line.substr(0, 0) == "T") begin
        void'($sscanf(
            line,
            "T %d %d %f %f %f %f",
            value[0],
            value[1],
            number[0],
            number[1],
            number[2],
            number[3]
        ));
        updates[update_count-1].used[value[0]] = value[1];
        for (int p = 0; p < 4; p++) updates[update_count-1].truth[value[0]][p] = number[p];
      end else if (line.substr(0, 0) == "G") begin
        void'($sscanf(line, "G %f %f %f", number[0], number[1], number[2]));
        updates[update_count-1].nmse_max = number[0];
        updates[update_count-1].gain_min = number[1];
        updates[update_count-1].gain_max = number[2];
      end
    end
    $fclose(file);
  endtask

  // stimulus
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    fft_bins.valid = 1'b1;
    repeat (cycles) begin
      #1;
      if (fft_bins.ready) fail("bin accepted in reset");
      @(negedge clk);
    end
    fft_bins.valid = 1'b0;
    forward_queue.delete();
    copy2_epochs.delete();
    read_queue.delete();
    response_queue.delete();
    full_reads_left = 0;
    full_responses_left = 0;
    rst_n = 1'b1;
    in_reset = 1'b0;
    last_update_burst = -1;
    #1;
    if (data_bins.valid || store.rsp_valid || status.snr_valid || store.burst_id != '0
        || store.noise_var != '0 || status.snr != '0 || status.noise_var != '0) begin
      fail("outputs not at their reset values");
    end
    resets++;
  endtask

  task automatic drive(string path);
    int file;
    string line;
    int value[20];
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, file
    ) != 0) begin
      case (line.substr(
          0, 0
      ))
        "M": begin
          void'($sscanf(
              line,
              "M %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5],
              value[6],
              value[7],
              value[8],
              value[9],
              value[10],
              value[11],
              value[12],
              value[13]
          ));
          cfg.mode[value[0]].refresh_period = REFRESH_W'(value[11]);
          cfg.mode[value[0]].avg_weight = AVG_WEIGHT_W'(value[12]);
          cfg.mode[value[0]].sync_change_shift = SYNC_CHANGE_W'(value[13]);
          cfg.mode[value[0]].log2n = LOG2N_W'(value[1]);
          cfg.mode[value[0]].two_ant = value[2][0];
          cfg.mode[value[0]].backoff = GUARD_W'(value[3]);
          cfg.mode[value[0]].smooth_en = value[4][0];
          for (int i = 0; i < SMOOTH_TAPS; i++) cfg.mode[value[0]].smooth_coef[i] = 8'(value[5+i]);
          cfg.mode[value[0]].lts_used = NDATA_W'(value[9]);
          cfg.mode[value[0]].lts_used_recip = RECIP_W'(value[10]);
        end
        "Y": begin
          void'($sscanf(line, "Y %d %d %d", value[0], value[1], value[2]));
          sync_matrix[value[0]][value[1]] = 16'(value[2]);
        end
        "I": epoch++;
        "W": begin
          void'($sscanf(line, "W %d", value[0]));
          while (cir_received < value[0]) @(negedge clk);
        end
        "Z": begin
          void'($sscanf(
              line,
              "Z %d %d %d %d %d %d %d %d %d",
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5],
              value[6],
              value[7],
              value[8]
          ));
          while ($urandom_range(99) < gap_pct) @(negedge clk);
          sync_taps.header = '0;
          sync_taps.header.burst_id = burst_id_t'(value[0]);
          sync_taps.header.bank = value[1][0];
          sync_taps.header.job_type = JOB_SYNC_CORR;
          sync_taps.header.symbol = NSYM_W'(value[2]);
          sync_taps.tap = 5'(value[3]);
          sync_taps.value[0][0] = SYNC_CORR_W'(value[4]);
          sync_taps.value[0][1] = SYNC_CORR_W'(value[5]);
          sync_taps.value[1][0] = SYNC_CORR_W'(value[6]);
          sync_taps.value[1][1] = SYNC_CORR_W'(value[7]);
          sync_taps.last = value[8][0];
          sync_taps.valid = 1'b1;
          forever begin
            #1;
            if (sync_taps.ready) break;
            @(negedge clk);
          end
          @(negedge clk);
          sync_taps.valid = 1'b0;
        end
        "L": begin
          void'($sscanf(line, "L %d %d %d", value[0], value[1], value[2]));
          lts_table[value[0]][value[1]] = 4'(value[2]);
        end
        "X": begin
          void'($sscanf(line, "X %d", value[0]));
          apply_reset(value[0]);
        end
        "B": begin
          beat_t beat;
          void'($sscanf(
              line,
              "B %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5],
              value[6],
              value[7],
              value[8],
              value[9],
              value[10],
              value[11],
              value[12],
              value[13],
              value[14],
              value[15],
              value[16],
              value[17]
          ));
          beat.header = '0;
          beat.header.burst_id = burst_id_t'(value[0]);
          beat.header.bank = value[1][0];
          beat.header.job_type = job_type_e'(value[2]);
          beat.header.symbol = NSYM_W'(value[3]);
          beat.header.log2n = LOG2N_W'(value[13]);
          beat.header.two_ant = value[11][0];
          beat.header.poison = value[10][0];
          beat.header.end_kind = end_kind_e'(value[12]);
          beat.marker = value[4][0];
          beat.kind = bin_kind_e'(value[5]);
          beat.bin = BIN_IDX_W'(value[6]);
          beat.pilot_negative = value[7][0];
          beat.first = value[8][0];
          beat.last = value[9][0];
          beat.data[0].re = BIN_W'(value[14]);
          beat.data[0].im = BIN_W'(value[15]);
          beat.data[1].re = BIN_W'(value[16]);
          beat.data[1].im = BIN_W'(value[17]);
          while ($urandom_range(
              99
          ) < gap_pct) begin
            @(negedge clk);
          end
          fft_bins.header = beat.header;
          fft_bins.marker = beat.marker;
          fft_bins.kind = beat.kind;
          fft_bins.bin = beat.bin;
          fft_bins.pilot_negative = beat.pilot_negative;
          fft_bins.data = beat.data;
          fft_bins.first = beat.first;
          fft_bins.last = beat.last;
          fft_bins.valid = 1'b1;
          forever begin
            #1;
            if (fft_bins.ready) break;
            @(negedge clk);
          end
          if (beat.header.job_type == JOB_LTS2 && beat.last) begin
            copy2_done_cycle = cycle;
            copy2_epochs.push_back(epoch);
          end
          if (beat.marker || beat.header.job_type == JOB_DATA) begin
            beat.epoch = epoch;
            forward_queue.push_back(beat);
          end
          @(negedge clk);
          fft_bins.valid = 1'b0;
        end
        default: ;
      endcase
    end
    $fclose(file);
    driver_done = 1'b1;
  endtask

  // equalizer side, sampled once the cycle's inputs have settled
  task automatic check_forward();
    beat_t expected;
    if (forward_queue.size() == 0) fail("unexpected beat on data_bins");
    expected = forward_queue.pop_front();
    // data behind a refresh is read against the refreshed store
    if (!expected.marker) begin
      while (image_epoch < expected.epoch) begin
        image = refresh_parts[image_epoch];
        image_epoch++;
      end
    end
    if (data_bins.header !== expected.header || data_bins.marker !== expected.marker
        || data_bins.kind !== expected.kind || data_bins.bin !== expected.bin
        || data_bins.pilot_negative !== expected.pilot_negative || data_bins.data !== expected.data
        || data_bins.first !== expected.first || data_bins.last !== expected.last) begin
      fail($sformatf(
           "forwarded beat differs: burst %0d bin %0d marker %0d",
           expected.header.burst_id,
           expected.bin,
           expected.marker
           ));
    end
    if (!expected.marker && int'(expected.header.burst_id) != last_update_burst) begin
      fail($sformatf("data of burst %0d forwarded before its estimate", expected.header.burst_id));
    end
    if (!expected.marker) begin
      // the equalizer may read up to STORE_GUARD cycles after it accepts a bin
      read_due = read_due + 1 > cycle + 1 + $urandom_range(read_delay_max) ? read_due + 1 :
          cycle + 1 + $urandom_range(read_delay_max);
      read_queue.push_back('{bin: int'(expected.bin), full: 1'b0, due: read_due});
    end
    beats_forwarded++;
  endtask

  task automatic check_response();
    read_t read;
    if (response_queue.size() == 0) fail("store response without request");
    read = response_queue.pop_front();
    for (int p = 0; p < 4; p++) begin
      if (channel_part(store.channel, p) != image[read.bin][p]) begin
        fail($sformatf(
             "store bin %0d part %0d is %04h, expected %04h",
             read.bin,
             p,
             channel_part(
                 store.channel, p
             ),
             image[read.bin][p]
             ));
      end
    end
    reads_checked++;
    if (read.full) begin
      update_t update = updates[update_index-1];
      for (int a = 0; a < update.antennas; a++) begin
        if (update.used[read.bin] != 0) begin
          real estimate_re = half_to_real(channel_part(store.channel, 2 * a));
          real estimate_im = half_to_real(channel_part(store.channel, 2 * a + 1));
          real truth_re = update.truth[read.bin][2*a];
          real truth_im = update.truth[read.bin][2*a+1];
          error_sum += (estimate_re - truth_re) ** 2 + (estimate_im - truth_im) ** 2;
          truth_sum += truth_re ** 2 + truth_im ** 2;
          estimate_sum += estimate_re ** 2 + estimate_im ** 2;
        end
      end
      full_responses_left--;
      if (full_responses_left == 0 && update.nmse_max > 0.0) begin
        real nmse = error_sum / truth_sum;
        real gain = estimate_sum / truth_sum;
        $display("burst %0d: estimate NMSE %.1f dB, power gain %.3f", update.burst, 10.0 * $log10
                 (nmse), gain);
        if (nmse > update.nmse_max) fail($sformatf("NMSE %.4f above %.4f", nmse, update.nmse_max));
        if (gain < update.gain_min || gain > update.gain_max)
          fail($sformatf("power gain %.3f", gain));
      end
    end
  endtask

  task automatic check_cir();
    cir_t expected;
    if (cir_queue.size() == 0) fail("unexpected CIR beat");
    expected = cir_queue.pop_front();
    if (int'(cir.header.burst_id) != expected.burst || cir.header.job_type != JOB_SYNC_REFRESH
        || int'(cir.tap) != expected.tap || cir.last != (expected.tap == CIR_TAPS - 1)) begin
      fail($sformatf("CIR beat header: burst %0d tap %0d", cir.header.burst_id, cir.tap));
    end
    for (int a = 0; a < NANT; a++) begin
      for (int p = 0; p < 2; p++) begin
        if (int'($signed(cir.value[a][p])) != expected.value[2*a+p]) begin
          fail($sformatf(
               "CIR tap %0d antenna %0d part %0d is %0d, expected %0d",
               expected.tap,
               a,
               p,
               $signed(
                   cir.value[a][p]
               ),
               expected.value[2*a+p]
               ));
        end
      end
    end
    cir_received++;
  endtask

  task automatic check_update();
    update_t update;
    real noise;
    real snr;
    if (update_index >= update_count) fail("unexpected estimate update");
    update = updates[update_index];
    update_index++;
    if (int'(status.noise_var) != update.noise_var || int'(status.snr) != update.snr) begin
      fail($sformatf(
           "burst %0d noise_var %04h snr %04h, expected %04h %04h",
           update.burst,
           status.noise_var,
           status.snr,
           update.noise_var,
           update.snr
           ));
    end
    if (store.noise_var !== status.noise_var || int'(store.burst_id) != update.burst) begin
      fail($sformatf("store burst %0d noise_var %04h", store.burst_id, store.noise_var));
    end
    noise = half_to_real(update.noise_var);
    snr   = half_to_real(update.snr);
    $display(
        "burst %0d: noise_var %.3f (true %.3f), snr %.1f (true %.1f), %0d cycles after copy 2",
        update.burst, noise, update.noise_true, snr, update.snr_true, cycle - copy2_done_cycle);
    if (cycle - copy2_done_cycle != UPDATE_CYCLES) fail("estimate update not on time");
    if (update.bound > 0.0) begin
      if (noise / update.noise_true - 1.0 > update.bound || 1.0 - noise / update.noise_true > update.bound) begin
        fail("noise variance outside its bound");
      end
      if (snr / update.snr_true - 1.0 > update.bound || 1.0 - snr / update.snr_true > update.bound) begin
        fail("SNR outside its bound");
      end
    end
    image = update.parts;
    if (copy2_epochs.size() != 0) image_epoch = copy2_epochs.pop_front();
    last_update_burst = update.burst;
    full_reads_left = update.points;
    full_read_size = update.points;
    full_responses_left = update.points;
    error_sum = 0.0;
    truth_sum = 0.0;
    estimate_sum = 0.0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("case=%s", case_name)) case_name = "two_ant";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("read_delay=%d", read_delay_max)) read_delay_max = 0;
    void'($urandom(seed));
    load_expect({case_name, "_expect.txt"});
    cfg.mode = '0;
    cfg.active_valid = 1'b0;
    cfg.active_bank = 1'b0;
    cfg.bank_activate = 1'b0;
    cfg.global_cfg = '0;
    cfg.soft_reset = 1'b0;
    cfg.list_rd_data = '0;
    fft_bins.valid = 1'b0;
    sync_taps.valid = 1'b0;
    sync_taps.header = '0;
    sync_taps.tap = '0;
    sync_taps.value = '0;
    sync_taps.last = 1'b0;
    cir.ready = 1'b1;
    store.req = 1'b0;
    store.bin = '0;
    data_bins.ready = 1'b0;
    last_update_burst = -1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive({case_name, "_stim.txt"});
  end

  // one pass per cycle
  initial begin
    int idle_cycles;
    read_t read;
    cycle = 0;
    idle_cycles = 0;
    last_tap_cycle = -1;
    last_set_cycle = -1;
    last_read_cycle = -1;
    product_start = -1;
    cir_started = 1'b0;
    product_checks = 0;
    burst_closed = 1'b0;
    closed_burst = -1;
    word_burst = -1;
    marker_wait_reads = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) fail("watchdog");
      if (in_reset || !rst_n) begin
        store.req = 1'b0;
        data_bins.ready = 1'b0;
        cir_started = 1'b0;
        last_tap_cycle = -1;
        last_set_cycle = -1;
        last_read_cycle = -1;
        product_start = -1;
        burst_closed = 1'b0;
        word_burst = -1;
        continue;
      end
      cir.ready = $urandom_range(99) < ready_pct;
      data_bins.ready = full_reads_left == 0 && full_responses_left == 0 &&
          $urandom_range(99) < ready_pct;
      if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
        read = read_queue.pop_front();
        store.req = 1'b1;
        store.bin = BIN_IDX_W'(read.bin);
        response_queue.push_back(read);
      end else if (full_reads_left != 0) begin
        store.req = 1'b1;
        store.bin = BIN_IDX_W'(full_read_size - full_reads_left);
        response_queue.push_back('{bin: full_read_size - full_reads_left, full: 1'b1, due: cycle
                                 });
        full_reads_left--;
      end else begin
        store.req = 1'b0;
      end
      #2;
      if ($test$plusargs(
              "trace"
          ) && (store.req || dut.store_write || status.snr_valid || dut.engine != 0))
        $display(
            "%0d req %0d bin %0d write %0d engine %0d snr_valid %0d fifo %0d guard %0d",
            cycle,
            store.req,
            store.bin,
            dut.store_write,
            dut.engine,
            status.snr_valid,
            dut.fifo_count,
            dut.guard_count
        );
      if (data_bins.valid && data_bins.ready) check_forward();
      if (store.rsp_valid) check_response();
      if (status.snr_valid) check_update();
      // a product starts after the last tap of its word, after the last change of the set before
      // it, or after the decisions of a word 1 before it
      if (cfg.sync_rd_en && last_read_cycle != cycle - 1) begin
        if (last_tap_cycle != cycle - 1 && last_set_cycle != cycle - 1 && (product_start < 0
            || product_start + PRODUCT_CYCLES + PHASE_CYCLES + DECIDE_CYCLES != cycle - 1)) begin
          fail("matrix product started after no last tap, change set or decision");
        end
        product_start = cycle - 1;
      end
      if (cfg.sync_rd_en) last_read_cycle = cycle;

      // the product reads SYNC_LANES matrix entries a cycle and has eight pipeline stages, and the
      // tap decisions take five more
      if (cir.valid && !cir_started) begin
        cir_started = 1'b1;
        if (product_start < 0 || cycle - product_start != PRODUCT_CYCLES + PHASE_CYCLES + DECIDE_CYCLES + 1) begin
          fail($sformatf(
               "first CIR change %0d cycles after its product started, expected %0d",
               cycle - product_start,
               PRODUCT_CYCLES + PHASE_CYCLES + DECIDE_CYCLES + 1
               ));
        end
        product_checks++;
      end
      if (cir.valid && cir.ready && cir.last) begin
        cir_started = 1'b0;
        last_set_cycle = cycle;
      end
      if (sync_taps.valid && sync_taps.ready && sync_taps.last) last_tap_cycle = cycle;

      // once a burst's end marker is in, its bank may be freed, so no matrix read may follow
      if (cfg.sync_rd_en && burst_closed) begin
        fail($sformatf("matrix read after the end marker of burst %0d", closed_burst));
      end
      if (cfg.sync_rd_en && fft_bins.valid && fft_bins.marker && !fft_bins.ready) begin
        marker_wait_reads++;
      end
      // the marker closes the burst of the last word, and the next word starts another burst
      if (fft_bins.valid && fft_bins.ready && fft_bins.marker &&
          int'(fft_bins.header.burst_id) == word_burst) begin
        burst_closed = 1'b1;
        closed_burst = word_burst;
      end
      if (sync_taps.valid && sync_taps.ready && sync_taps.last) begin
        burst_closed = 1'b0;
        word_burst   = int'(sync_taps.header.burst_id);
      end
      if (cir.valid && cir.ready) check_cir();
      if (driver_done && forward_queue.size() == 0 && read_queue.size() == 0 && response_queue.size() == 0
          && full_reads_left == 0 && full_responses_left == 0 && cir_queue.size() == 0) begin
        idle_cycles++;
      end else begin
        idle_cycles = 0;
      end
      if (idle_cycles == 200) begin
        if (update_index != update_count)
          fail($sformatf("%0d of %0d updates seen", update_index, update_count));
        if (cir_received != 0 && product_checks == 0) fail("no product time checked");
        if (case_name == "sync" && marker_wait_reads == 0)
          fail("no end marker met a running product");
        if (image_epoch != refresh_count)
          fail($sformatf("%0d of %0d refreshes checked", image_epoch, refresh_count));
        $display(
            "PASS %s: %0d updates, %0d refreshes, %0d CIR taps, %0d products timed, %0d reads with a marker waiting, %0d beats forwarded, %0d store reads checked, %0d resets",
            case_name, update_index, image_epoch, cir_received, product_checks, marker_wait_reads,
            beats_forwarded, reads_checked, resets);
        $finish;
      end
    end
  end

endmodule
