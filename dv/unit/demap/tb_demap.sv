module tb_demap;
  import ok_pkg::*;

  localparam int LANES = LLR_PER_BEAT;
  localparam int WATCHDOG_CYCLES = 400_000;

  typedef struct {
    logic marker;
    int   burst;
    int   bank;
    int   constellation;
    int   symbol;
    logic last;
    logic final_symbol;
    int   re;
    int   im;
    int   weight;
    int   llr[LANES];
  } vector_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  ok_cfg_if cfg ();
  ok_symbol_if symbols ();
  ok_llr_if llrs ();

  ok_demap dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .symbols(symbols.sink),
      .llrs(llrs.source)
  );

  vector_t vectors[$];
  int received;
  int errors;
  int seed;
  int ready_mode;

  task automatic read_vectors();
    int handle;
    int fields;
    vector_t v;
    handle = $fopen("demap_vectors.txt", "r");
    if (handle == 0) $fatal(1, "FAIL demap: no vector file");
    while (!$feof(
        handle
    )) begin
      int marker;
      int last;
      int final_symbol;
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d",
          marker,
          v.burst,
          v.bank,
          v.constellation,
          v.symbol,
          last,
          final_symbol,
          v.re,
          v.im,
          v.weight
      );
      if (fields != 10) break;
      for (int i = 0; i < LANES; i++) begin
        fields = $fscanf(handle, "%d", v.llr[i]);
      end
      v.marker = marker != 0;
      v.last = last != 0;
      v.final_symbol = final_symbol != 0;
      vectors.push_back(v);
    end
    $fclose(handle);
  endtask

  // stimulus with random gaps, settings written at each burst's first beat
  int next;
  int previous_burst;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors();
    cfg.mode = '0;
    symbols.valid = 1'b0;
    symbols.header = '0;
    symbols.marker = 1'b0;
    symbols.symbol = '0;
    symbols.weight = '0;
    symbols.last = 1'b0;
    previous_burst = -1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && (!symbols.valid || symbols.ready)) begin
      if (next < vectors.size() && $urandom_range(0, 3) != 0) begin
        vector_t v;
        v = vectors[next];
        if (v.burst != previous_burst) begin
          cfg.mode[v.bank].constellation <= const_e'(v.constellation);
          previous_burst = v.burst;
        end
        symbols.valid <= 1'b1;
        symbols.header <= '0;
        symbols.header.burst_id <= burst_id_t'(v.burst);
        symbols.header.bank <= v.bank[0];
        symbols.header.job_type <= v.marker ? JOB_END : JOB_DATA;
        symbols.header.symbol <= NSYM_W'(v.symbol);
        symbols.header.last <= v.final_symbol;
        symbols.marker <= v.marker;
        symbols.symbol.re <= EQ_W'(v.re);
        symbols.symbol.im <= EQ_W'(v.im);
        symbols.weight <= WEIGHT_W'(v.weight);
        symbols.last <= v.last;
        next++;
      end else begin
        symbols.valid <= 1'b0;
      end
    end
  end

  // sink with short and long holds
  initial begin
    llrs.ready = 1'b0;
    forever begin
      @(posedge clk);
      ready_mode = $urandom_range(0, 99);
      if (ready_mode < 3) begin
        llrs.ready <= 1'b0;
        repeat ($urandom_range(20, 200)) @(posedge clk);
      end else begin
        llrs.ready <= ready_mode < 70;
      end
    end
  end

  // compare with the model
  always @(posedge clk) begin
    if (rst_n && llrs.valid && llrs.ready) begin
      vector_t v;
      if (received >= vectors.size()) $fatal(1, "FAIL demap: extra beat");
      v = vectors[received];
      if (llrs.marker !== v.marker || llrs.header.burst_id !== burst_id_t'(v.burst) ||
          llrs.header.symbol !== NSYM_W'(v.symbol) || llrs.last !== v.last ||
          llrs.header.last !== v.final_symbol ||
          (!v.marker && llrs.constellation !== const_e'(v.constellation))) begin
        $display("FAIL demap: beat %0d header or flags differ", received);
        errors++;
      end
      for (int i = 0; i < LANES; i++) begin
        if ($signed(llrs.llr[i]) !== LLR_W'(v.llr[i])) begin
          if (errors < 20) begin
            $display("FAIL demap: beat %0d const %0d x=(%0d,%0d) w=%0d lane %0d got %0d want %0d",
                     received, v.constellation, v.re, v.im, v.weight, i, $signed(llrs.llr[i]),
                     v.llr[i]);
          end
          errors++;
        end
      end
      received++;
      if (received == vectors.size()) begin
        if (errors == 0) begin
          $display("PASS demap: %0d beats, %0d bursts", received, vectors[$].burst + 1);
          $finish;
        end else begin
          $fatal(1, "FAIL demap: %0d mismatches", errors);
        end
      end
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL demap: watchdog, %0d of %0d beats received", received, vectors.size());
  end

endmodule
