module ok_fft
  import ok_pkg::*;
#(
    parameter int SLOTS = 3
) (
    input logic clk,
    input logic rst_n,
    ok_cfg_if.fft cfg,
    ok_job_if.sink job,
    ok_bin_if.source bin_out
);

  logic running;
  logic [LOG2N_W-1:0] engine_log2n;
  logic in_job;
  logic [BIN_IDX_W-1:0] sample_count;
  logic [BIN_IDX_W-1:0] sample_position;
  logic is_marker;
  logic is_bubble;
  logic is_sample;
  logic opens_job;
  logic size_match;
  logic resize;
  logic clear;
  logic flush;
  logic stepped;
  logic accepted;
  logic adv;
  logic engine_ready;
  logic queue_ready;
  logic slot_free;
  logic writing;
  dero_t engine_sample;
  logic engine_flag_in;
  bin_t engine_bin;
  logic engine_flag;

  // the sample index and antenna are implied by the beat count
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_job;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_job = ^{job.index, job.antenna};

  // beat classes
  assign is_marker  = job.marker;
  assign is_bubble  = job.bubble && !job.marker;
  assign is_sample  = !job.marker && !job.bubble;
  assign opens_job  = is_sample && job.first && !in_job;
  assign size_match = job.header.log2n == engine_log2n;

  always_comb begin
    if (!rst_n || !running || clear) begin
      job.ready = 1'b0;
    end else if (is_marker) begin
      job.ready = !in_job && queue_ready;
    end else if (is_bubble || in_job) begin
      job.ready = engine_ready;
    end else begin
      job.ready = engine_ready && size_match && slot_free && queue_ready;
    end
  end

  assign accepted = job.valid && job.ready;

  // between jobs the engine advances by itself while a job is still being written, so a job
  // never waits on a reorder slot held by its own predecessor
  assign resize = running && !clear && job.valid && opens_job && !size_match;
  assign stepped = accepted && !is_marker && (is_sample || !in_job);
  assign flush = running && !clear && !in_job && writing && engine_ready && !stepped;
  assign adv = stepped || flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      clear <= 1'b0;
      engine_log2n <= LOG2N_W'(LOG2N_MIN);
      in_job <= 1'b0;
      sample_count <= '0;
    end else begin
      running <= 1'b1;
      // the delay lengths change with the size, so the engine is cleared once it is empty
      clear   <= resize && !writing;
      if (resize && !writing) begin
        engine_log2n <= job.header.log2n;
      end
      if (accepted && is_sample) begin
        in_job <= !job.last;
        sample_count <= (sample_position + 1'b1) & BIN_IDX_W'((1 << engine_log2n) - 1);
      end
    end
  end

  // block starts are flagged through the engine
  assign sample_position = job.first ? '0 : sample_count;
  assign engine_flag_in  = accepted && is_sample && sample_position == '0;
  assign engine_sample   = accepted && is_sample ? job.sample : '0;

  ok_fft_engine u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .adv      (adv),
      .log2n    (engine_log2n),
      .in_sample(engine_sample),
      .in_flag  (engine_flag_in),
      .out_bin  (engine_bin),
      .out_flag (engine_flag),
      .ready    (engine_ready)
  );

  ok_fft_reorder #(
      .SLOTS(SLOTS)
  ) u_reorder (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .bin_out      (bin_out),
      .accept_job   (accepted && opens_job),
      .accept_marker(accepted && is_marker),
      .accept_poison(accepted && is_sample && job.header.poison),
      .accept_header(job.header),
      .queue_ready  (queue_ready),
      .slot_free    (slot_free),
      .writing      (writing),
      .adv          (adv),
      .engine_bin   (engine_bin),
      .engine_flag  (engine_flag)
  );

endmodule
