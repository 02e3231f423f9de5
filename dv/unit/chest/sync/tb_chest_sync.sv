module tb_chest_sync;
  import ok_pkg::*;

  localparam int DUTS = 2;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int PRODUCT_CYCLES[DUTS] = '{1032, 264};
  localparam int DECIDE_CYCLES = 5;
  localparam int PHASE_CYCLES = 55;
  localparam int MAX_WORDS = 256;
  localparam int MAX_SETS = 256;
  localparam int PARTS = 2 * NANT;

  typedef struct {
    int   burst;
    int   bank;
    int   symbol;
    int   kind;
    int   period;
    int   weight;
    int   change;
    logic reset;
    int   value[CIR_TAPS][PARTS];
  } word_t;

  typedef struct {
    int burst;
    int symbol;
    int value[CIR_TAPS][PARTS];
  } change_set_t;

  localparam int RESET_DELAY = 100;
  localparam int RESET_CYCLES = 3;

  logic clk;
  logic rst_n;
  logic unit_rst_n[DUTS];
  int reset_at[DUTS];
  int cycle;
  int errors;
  int ready_pct;
  int gap_pct;

  logic [FP16_W-1:0] matrix[2][SYNC_MATRIX_SIZE];
  int bank_period[2];
  int bank_weight[2];
  int bank_change[2];
  logic [REFRESH_W-1:0] refresh_period[DUTS][2];
  logic [AVG_WEIGHT_W-1:0] avg_weight[DUTS][2];
  logic [SYNC_CHANGE_W-1:0] sync_change_shift[DUTS][2];
  word_t words[MAX_WORDS];
  int word_count;
  change_set_t sets[MAX_SETS];
  int set_count;

  // per testbench lane: one one-lane and one four-lane product
  logic tap_valid[DUTS];
  logic tap_ready[DUTS];
  job_header_t tap_header[DUTS];
  logic [$clog2(CIR_TAPS)-1:0] tap_index[DUTS];
  logic signed [NANT-1:0][1:0][SYNC_CORR_W-1:0] tap_value[DUTS];
  logic tap_last[DUTS];
  logic cir_valid[DUTS];
  logic cir_ready[DUTS];
  job_header_t cir_header[DUTS];
  logic [$clog2(CIR_TAPS)-1:0] cir_tap[DUTS];
  logic signed [NANT-1:0][1:0][DERO_W-1:0] cir_value[DUTS];
  logic cir_last[DUTS];
  // covered by the full-unit test, which sends end markers
  /* verilator lint_off UNUSEDSIGNAL */
  logic product_busy[DUTS];
  /* verilator lint_on UNUSEDSIGNAL */

  logic one_rd_en;
  logic one_rd_bank;
  logic [$clog2(SYNC_MATRIX_SIZE)-1:0] one_rd_addr;
  logic [0:0][FP16_W-1:0] one_rd_data;
  logic [FP16_W-1:0] one_stage;
  logic four_rd_en;
  logic four_rd_bank;
  logic [$clog2(SYNC_MATRIX_SIZE/4)-1:0] four_rd_addr;
  logic [3:0][FP16_W-1:0] four_rd_data;
  logic [3:0][FP16_W-1:0] four_stage;

  ok_chest_sync #(
      .LANES(1)
  ) u_one (
      .clk(clk),
      .rst_n(unit_rst_n[0]),
      .tap_valid(tap_valid[0]),
      .tap_ready(tap_ready[0]),
      .tap_header(tap_header[0]),
      .tap_index(tap_index[0]),
      .tap_value(tap_value[0]),
      .tap_last(tap_last[0]),
      .refresh_period(refresh_period[0]),
      .avg_weight(avg_weight[0]),
      .sync_change_shift(sync_change_shift[0]),
      .closing(1'b0),
      .closing_burst('0),
      .closed_held(1'b0),
      .closed_burst('0),
      .product_busy(product_busy[0]),
      .matrix_rd_en(one_rd_en),
      .matrix_rd_bank(one_rd_bank),
      .matrix_rd_addr(one_rd_addr),
      .matrix_rd_data(one_rd_data),
      .cir_valid(cir_valid[0]),
      .cir_ready(cir_ready[0]),
      .cir_header(cir_header[0]),
      .cir_tap(cir_tap[0]),
      .cir_value(cir_value[0]),
      .cir_last(cir_last[0])
  );

  ok_chest_sync #(
      .LANES(4)
  ) u_four (
      .clk(clk),
      .rst_n(unit_rst_n[1]),
      .tap_valid(tap_valid[1]),
      .tap_ready(tap_ready[1]),
      .tap_header(tap_header[1]),
      .tap_index(tap_index[1]),
      .tap_value(tap_value[1]),
      .tap_last(tap_last[1]),
      .refresh_period(refresh_period[1]),
      .avg_weight(avg_weight[1]),
      .sync_change_shift(sync_change_shift[1]),
      .closing(1'b0),
      .closing_burst('0),
      .closed_held(1'b0),
      .closed_burst('0),
      .product_busy(product_busy[1]),
      .matrix_rd_en(four_rd_en),
      .matrix_rd_bank(four_rd_bank),
      .matrix_rd_addr(four_rd_addr),
      .matrix_rd_data(four_rd_data),
      .cir_valid(cir_valid[1]),
      .cir_ready(cir_ready[1]),
      .cir_header(cir_header[1]),
      .cir_tap(cir_tap[1]),
      .cir_value(cir_value[1]),
      .cir_last(cir_last[1])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // matrix ports, two cycles, element (r, c) at lane c mod lanes
  always_ff @(posedge clk) begin
    if (one_rd_en) begin
      one_stage <= matrix[one_rd_bank][one_rd_addr];
    end
    one_rd_data <= one_stage;
    if (four_rd_en) begin
      for (int l = 0; l < 4; l++) begin
        four_stage[l] <= matrix[four_rd_bank][4*int'(four_rd_addr)+l];
      end
    end
    four_rd_data <= four_stage;
  end

  function automatic void fail(string message);
    $display("FAIL sync: %s (cycle %0d)", message, cycle);
    errors++;
  endfunction

  task automatic load(string path_stim, string path_expect);
    int file;
    int code;
    string line;
    int value[10];
    int tap;
    int pending_kind;
    file = $fopen(path_stim, "r");
    if (file == 0) begin
      fail({"cannot open ", path_stim});
      return;
    end
    word_count   = 0;
    pending_kind = 0;
    while ($fgets(
        line, file
    ) > 0) begin
      case (line.substr(
          0, 0
      ))
        "Y": begin
          code = $sscanf(line, "Y %d %d %d", value[0], value[1], value[2]);
          matrix[value[0]][value[1]] = FP16_W'(value[2]);
        end
        "P": begin
          code = $sscanf(line, "P %d %d %d %d", value[0], value[1], value[2], value[3]);
          bank_period[value[0]] = value[1];
          bank_weight[value[0]] = value[2];
          bank_change[value[0]] = value[3];
        end
        "X": begin
          words[word_count-1].reset = 1'b1;
        end
        "K": begin
          code = $sscanf(line, "K %d", pending_kind);
        end
        "Z": begin
          code = $sscanf(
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
          );
          tap = value[3];
          words[word_count].burst = value[0];
          words[word_count].bank = value[1];
          words[word_count].symbol = value[2];
          words[word_count].kind = pending_kind;
          words[word_count].reset = 1'b0;
          words[word_count].period = bank_period[value[1]];
          words[word_count].weight = bank_weight[value[1]];
          words[word_count].change = bank_change[value[1]];
          for (int p = 0; p < PARTS; p++) words[word_count].value[tap][p] = value[4+p];
          if (value[8] != 0) word_count++;
        end
        default: begin
        end
      endcase
    end
    $fclose(file);

    file = $fopen(path_expect, "r");
    if (file == 0) begin
      fail({"cannot open ", path_expect});
      return;
    end
    set_count = 0;
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.substr(0, 0) != "C") continue;
      code = $sscanf(
          line,
          "C %d %d %d %d %d %d %d",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6]
      );
      tap = value[2];
      sets[set_count].burst = value[0];
      sets[set_count].symbol = value[1];
      for (int p = 0; p < PARTS; p++) sets[set_count].value[tap][p] = value[3+p];
      if (tap == CIR_TAPS - 1) set_count++;
    end
    $fclose(file);
    if (word_count == 0 || set_count == 0) fail("empty stimulus");
  endtask

  // word driver of one product, with random gaps between taps
  task automatic drive(int dut);
    for (int w = 0; w < word_count; w++) begin
      refresh_period[dut][words[w].bank] = REFRESH_W'(words[w].period);
      avg_weight[dut][words[w].bank] = AVG_WEIGHT_W'(words[w].weight);
      sync_change_shift[dut][words[w].bank] = SYNC_CHANGE_W'(words[w].change);
      for (int t = 0; t < CIR_TAPS; t++) begin
        while ($urandom_range(99) < gap_pct) @(negedge clk);
        tap_header[dut] = '0;
        tap_header[dut].burst_id = burst_id_t'(words[w].burst);
        tap_header[dut].bank = words[w].bank[0];
        tap_header[dut].job_type = JOB_SYNC_CORR;
        tap_header[dut].symbol = NSYM_W'(words[w].symbol);
        tap_index[dut] = 5'(t);
        for (int a = 0; a < NANT; a++) begin
          tap_value[dut][a][0] = SYNC_CORR_W'(words[w].value[t][2*a]);
          tap_value[dut][a][1] = SYNC_CORR_W'(words[w].value[t][2*a+1]);
        end
        tap_last[dut]  = t == CIR_TAPS - 1;
        tap_valid[dut] = 1'b1;
        forever begin
          #1;
          if (tap_ready[dut]) break;
          @(negedge clk);
        end
        @(negedge clk);
        tap_valid[dut] = 1'b0;
      end
    end
    driven[dut] = 1'b1;
  endtask

  // checks of one product: payload, timing of the first change and tap hold-off
  int set_index[DUTS];
  int beat_index[DUTS];
  int word_index[DUTS];
  int due[DUTS];
  int product_end[DUTS];
  int active_kind[DUTS];
  int waiting_kind[DUTS];
  logic waiting_reset[DUTS];
  int waits[DUTS];
  logic seen_first[DUTS];
  logic driven[DUTS];

  // a channel word is multiplied from the cycle after its last tap, or after the last change of
  // the word before it while that word is still busy, and it cannot wait during a product
  task automatic start_word(int d, int kind, logic reset);
    active_kind[d] = kind;
    product_end[d] = cycle + PRODUCT_CYCLES[d];
    due[d] = cycle + PRODUCT_CYCLES[d] + PHASE_CYCLES + DECIDE_CYCLES + 1;
    if (reset) reset_at[d] = cycle + RESET_DELAY;
  endtask

  task automatic finish_word(int d);
    active_kind[d] = 0;
    if (waiting_kind[d] != 0) begin
      start_word(d, waiting_kind[d], waiting_reset[d]);
      waiting_kind[d] = 0;
    end
  endtask

  // a reset in the middle of a product drops the word, and the next word starts a burst again
  task automatic reset_unit(int d);
    if (reset_at[d] >= 0 && cycle == reset_at[d]) begin
      unit_rst_n[d]   = 1'b0;
      product_end[d]  = -1;
      active_kind[d]  = 0;
      waiting_kind[d] = 0;
      seen_first[d]   = 1'b0;
    end else if (reset_at[d] >= 0 && cycle == reset_at[d] + RESET_CYCLES) begin
      unit_rst_n[d] = 1'b1;
      reset_at[d]   = -1;
    end
  endtask

  // sampled once the inputs of the cycle have settled, for the transfer at the next edge
  task automatic check_cycle();
    begin
      for (int d = 0; d < DUTS; d++) begin
        if (!unit_rst_n[d]) begin
          if (tap_ready[d] || cir_valid[d])
            fail($sformatf("lanes %0d: handshake in reset", d == 0 ? 1 : 4));
          continue;
        end
        if (product_end[d] >= cycle && tap_ready[d]) begin
          fail($sformatf("lanes %0d: sync_taps ready during a product", d == 0 ? 1 : 4));
        end
        if (waiting_kind[d] != 0 && tap_ready[d]) begin
          fail($sformatf("lanes %0d: sync_taps ready while a word waits", d == 0 ? 1 : 4));
        end
        if (active_kind[d] != 0 && cycle == product_end[d] + 1 && !tap_ready[d]) begin
          fail($sformatf("lanes %0d: ready late after a product", d == 0 ? 1 : 4));
        end
        if (active_kind[d] == 1 && cycle == due[d] - 1) begin
          finish_word(d);
        end
        if (cir_valid[d] && !seen_first[d]) begin
          seen_first[d] = 1'b1;
          if (active_kind[d] != 2 || cycle != due[d]) begin
            fail($sformatf(
                 "lanes %0d: first change in cycle %0d, expected %0d", d == 0 ? 1 : 4, cycle, due[d]
                 ));
          end
        end
        if (cir_valid[d] && cir_ready[d]) begin
          if (set_index[d] >= set_count) begin
            fail($sformatf(
                 "lanes %0d: change set beyond the expected %0d", d == 0 ? 1 : 4, set_count));
          end else begin
            if (int'(cir_header[d].burst_id) != sets[set_index[d]].burst
                || int'(cir_header[d].symbol) != sets[set_index[d]].symbol
                || cir_header[d].job_type != JOB_SYNC_REFRESH || int'(cir_tap[d]) != beat_index[d]
                || cir_last[d] != (beat_index[d] == CIR_TAPS - 1)) begin
              fail($sformatf(
                   "lanes %0d: set %0d beat %0d header", d == 0 ? 1 : 4, set_index[d], beat_index[d]
                   ));
            end
            for (int a = 0; a < NANT; a++) begin
              for (int p = 0; p < 2; p++) begin
                if (int'($signed(
                        cir_value[d][a][p]
                    )) != sets[set_index[d]].value[beat_index[d]][2*a+p]) begin
                  fail($sformatf(
                       "lanes %0d: set %0d tap %0d part %0d is %0d, expected %0d",
                       d == 0 ? 1 : 4,
                       set_index[d],
                       beat_index[d],
                       2 * a + p,
                       int'($signed(
                           cir_value[d][a][p]
                       )),
                       sets[set_index[d]].value[beat_index[d]][2*a+p]
                       ));
                end
              end
            end
          end
          if (cir_last[d]) begin
            beat_index[d] = 0;
            set_index[d]++;
            seen_first[d] = 1'b0;
            finish_word(d);
          end else begin
            beat_index[d]++;
          end
        end
        // every channel word spends the same cycles on its decisions after the product
        if (tap_valid[d] && tap_ready[d] && tap_last[d]) begin
          if (words[word_index[d]].kind == 0) begin
            if (words[word_index[d]].reset) reset_at[d] = cycle + RESET_DELAY;
          end else if (active_kind[d] != 0) begin
            waits[d]++;
            waiting_kind[d]  = words[word_index[d]].kind;
            waiting_reset[d] = words[word_index[d]].reset;
          end else begin
            start_word(d, words[word_index[d]].kind, words[word_index[d]].reset);
          end
          word_index[d]++;
        end
      end
    end
  endtask

  initial begin
    string folder;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    for (int d = 0; d < DUTS; d++) begin
      unit_rst_n[d] = 1'b0;
      reset_at[d] = -1;
      tap_valid[d] = 1'b0;
      tap_header[d] = '0;
      tap_index[d] = '0;
      tap_value[d] = '0;
      tap_last[d] = 1'b0;
      cir_ready[d] = 1'b0;
      set_index[d] = 0;
      beat_index[d] = 0;
      word_index[d] = 0;
      due[d] = 0;
      product_end[d] = -1;
      active_kind[d] = 0;
      waiting_kind[d] = 0;
      waiting_reset[d] = 1'b0;
      waits[d] = 0;
      seen_first[d] = 1'b0;
      driven[d] = 1'b0;
      for (int b = 0; b < 2; b++) begin
        refresh_period[d][b] = '0;
        avg_weight[d][b] = '0;
        sync_change_shift[d][b] = '0;
      end
    end
    if (!$value$plusargs("stim=%s", folder)) folder = "sync";
    load({folder, "_stim.txt"}, {folder, "_expect.txt"});
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int d = 0; d < DUTS; d++) unit_rst_n[d] = 1'b1;
    fork
      drive(0);
      drive(1);
    join_none
    forever begin
      @(negedge clk);
      cycle++;
      for (int d = 0; d < DUTS; d++) begin
        cir_ready[d] = $urandom_range(99) < ready_pct;
        reset_unit(d);
      end
      #2;
      check_cycle();
      if (driven[0] && driven[1] && set_index[0] == set_count && set_index[1] == set_count) break;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        break;
      end
    end
    repeat (PRODUCT_CYCLES[0] + 100) begin
      @(negedge clk);
      cycle++;
      #2;
      check_cycle();
    end
    for (int d = 0; d < DUTS; d++) begin
      if (waits[d] == 0)
        fail($sformatf("lanes %0d: no word waited for a busy word", d == 0 ? 1 : 4));
      if (set_index[d] != set_count) begin
        fail($sformatf("lanes %0d: %0d change sets of %0d", d == 0 ? 1 : 4, set_index[d], set_count
             ));
      end
    end
    $display("sync products: %0d words, %0d change sets per product, %0d and %0d words waited",
             word_count, set_count, waits[0], waits[1]);
    $display("%0d errors", errors);
    if (errors == 0) $display("PASS sync");
    $finish;
  end

endmodule
