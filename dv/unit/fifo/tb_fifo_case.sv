module tb_fifo_case #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 40000
) (
    input  logic clk,
    output logic done
);

  logic                       rst_n;
  logic                       flush;
  logic                       in_valid;
  logic                       in_ready;
  logic [          WIDTH-1:0] in_data;
  logic                       out_valid;
  logic                       out_ready;
  logic [          WIDTH-1:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  ok_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic [WIDTH-1:0] model[$];
  int pushes;
  int pops;
  int full_cycles;
  int flushes;
  int flushed_words;

  initial begin
    int in_rate;
    int out_rate;
    done = 0;
    rst_n = 0;
    flush = 0;
    in_valid = 0;
    out_ready = 0;
    in_data = '0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    flushes = 0;
    flushed_words = 0;
    in_rate = 2;
    out_rate = 2;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of slow and fast producers and consumers
      if (cycle % 500 == 0) begin
        in_rate  = 1 + $urandom % 4;
        out_rate = 1 + $urandom % 4;
      end
      // reset in mid-traffic now and then
      if (cycle % 9973 == 9000) begin
        rst_n = 0;
        @(negedge clk);
        model.delete();
        rst_n = 1;
      end
      if (count != $bits(count)'(model.size())) begin
        $fatal(1, "FAIL fifo %0d: count %0d, model holds %0d", DEPTH, count, model.size());
      end
      if (in_ready != (model.size() < DEPTH) || out_valid != (model.size() > 0)) begin
        $fatal(1, "FAIL fifo %0d: in_ready %0d out_valid %0d with %0d held", DEPTH, in_ready,
               out_valid, model.size());
      end
      if (out_valid && out_data !== model[0]) begin
        $fatal(1, "FAIL fifo %0d: out_data %h expected %h", DEPTH, out_data, model[0]);
      end
      if (!in_ready) full_cycles++;
      in_valid  = ($urandom % 4) < in_rate;
      out_ready = ($urandom % 4) < out_rate;
      in_data   = WIDTH'($urandom);
      flush     = ($urandom % 200) == 0;
      @(posedge clk);
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
      // a flush drops what is left, including the word pushed with it
      if (flush) begin
        flushes++;
        flushed_words += model.size();
        model.delete();
      end
      @(negedge clk);
    end
    if (pops < CYCLES / 8 || full_cycles < CYCLES / 50 || flushed_words < CYCLES / 1000) begin
      $fatal(1, "FAIL fifo %0d: too little traffic (%0d pops, %0d full cycles, %0d flushed)",
             DEPTH, pops, full_cycles, flushed_words);
    end
    $display("fifo %0dx%0d: %0d pushes, %0d pops, %0d full cycles, %0d flushes (%0d words)", DEPTH,
             WIDTH, pushes, pops, full_cycles, flushes, flushed_words);
    done = 1;
  end

endmodule
