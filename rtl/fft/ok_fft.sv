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

  typedef struct packed {
    job_header_t header;
    logic bubble;
    logic marker;
    dero_t sample;
    logic first;
    logic last;
  } beat_t;

  logic running;
  logic [LOG2N_W-1:0] engine_log2n;
  logic job_open;
  logic in_job;
  logic [BIN_IDX_W-1:0] sample_count;
  logic [BIN_IDX_W-1:0] sample_position;
  logic in_sample;
  logic in_opens;
  logic size_match;
  logic open_ready;
  logic accepted;
  logic load;
  logic held_valid;
  beat_t held;
  logic held_sample;
  logic held_opens;
  logic take;
  logic resize;
  logic clear;
  logic flush;
  logic stepped;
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

  // input beat classes
  assign in_sample = !job.marker && !job.bubble;
  assign in_opens = in_sample && job.first && !job_open;
  assign size_match = job.header.log2n == engine_log2n;

  // a first sample enters only when it can leave the register in the next cycle, so its job
  // never stalls there, and a marker still held could take the queue room it was checked on
  assign open_ready = engine_ready && size_match && slot_free && queue_ready
      && !(held_valid && held.marker);

  assign load = !held_valid || take;

  always_comb begin
    if (!rst_n || !running || clear || !load) begin
      job.ready = 1'b0;
    end else if (job.marker) begin
      job.ready = !job_open;
    end else if (in_opens) begin
      job.ready = open_ready;
    end else begin
      job.ready = 1'b1;
    end
  end

  assign accepted = job.valid && job.ready;

  // the delay lengths change with the size, so the engine is cleared once it is empty
  assign resize   = running && !clear && job.valid && in_opens && !size_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      clear <= 1'b0;
      engine_log2n <= LOG2N_W'(LOG2N_MIN);
      job_open <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      running <= 1'b1;
      clear   <= resize && !writing;
      if (resize && !writing) begin
        engine_log2n <= job.header.log2n;
      end
      if (accepted && in_sample) begin
        job_open <= !job.last;
      end
      held_valid <= accepted || (held_valid && !take);
    end
  end

  // input register, read by the engine and the reorder
  always_ff @(posedge clk) begin
    if (load) begin
      held.header <= job.header;
      held.bubble <= job.bubble;
      held.marker <= job.marker;
      held.sample <= job.sample;
      held.first  <= job.first;
      held.last   <= job.last;
    end
  end

  assign held_sample = !held.marker && !held.bubble;
  assign held_opens  = held_sample && held.first && !in_job;

  always_comb begin
    if (!held_valid || !running || clear) begin
      take = 1'b0;
    end else if (held.marker) begin
      take = !in_job && queue_ready;
    end else begin
      take = engine_ready;
    end
  end

  // between jobs the engine advances by itself while a job is still being written, so a job
  // never waits on a reorder slot held by its own predecessor
  assign stepped = held_valid && running && !clear && !held.marker && engine_ready
      && (held_sample || !in_job);
  assign flush = running && !clear && !in_job && writing && engine_ready && !stepped;
  assign adv = stepped || flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job <= 1'b0;
      sample_count <= '0;
    end else if (take && held_sample) begin
      in_job <= !held.last;
      sample_count <= (sample_position + 1'b1) & BIN_IDX_W'((1 << engine_log2n) - 1);
    end
  end

  // block starts are flagged through the engine
  assign sample_position = held.first ? '0 : sample_count;
  assign engine_flag_in  = take && held_sample && sample_position == '0;
  assign engine_sample   = take && held_sample ? held.sample : '0;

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
      .accept_job   (take && held_opens),
      .accept_marker(take && held.marker),
      .accept_poison(take && held_sample && held.header.poison),
      .accept_header(held.header),
      .queue_ready  (queue_ready),
      .slot_free    (slot_free),
      .writing      (writing),
      .adv          (adv),
      .engine_bin   (engine_bin),
      .engine_flag  (engine_flag)
  );

endmodule
