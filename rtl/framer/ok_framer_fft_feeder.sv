module ok_framer_fft_feeder
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cmd_valid,
    output logic cmd_ready,
    input logic cmd_marker,
    input logic cmd_refresh,
    input job_header_t cmd_header,
    input index_t cmd_start,
    input logic [PHASE_W-1:0] cmd_phase,
    input logic signed [PHASE_W-1:0] cmd_freq,

    output logic done,
    output logic poisoned,

    output logic tap_antenna,
    output logic [$clog2(CIR_TAPS)-1:0] tap_index,
    input dero_t tap_value,

    ok_ring_rd_if.reader ring,
    ok_job_if.source job
);

  localparam int HEAD = 20;
  localparam int BUFFER_DEPTH = 2 * HEAD + 4;
  localparam int TAGS = 4;
  localparam int DRAIN_EXTRA = 64;
  localparam int LENGTH_W = LOG2N_MAX + 2;
  localparam int SETTLE = 8;
  localparam int TAP_W = $clog2(CIR_TAPS);

  typedef enum logic [3:0] {
    R_IDLE,
    R_DRAIN,
    R_HEAD,
    R_HOLD,
    R_REST,
    R_SECOND,
    R_SETTLE,
    R_GEN_HEAD,
    R_GEN_HOLD,
    R_GEN_REST
  } read_state_e;

  typedef struct packed {
    dero_t sample;
    logic antenna;
    logic first;
    logic last;
    logic bad;
  } beat_t;

  // one per ring request, popped with its last response
  typedef struct packed {
    logic antenna;
    logic restart;
    logic final_read;
    logic unsafe;
    logic [PHASE_W-1:0] phase;
    logic signed [PHASE_W-1:0] freq;
  } read_tag_t;

  typedef struct packed {
    logic antenna;
    logic first;
    logic last;
    logic bad;
  } rotate_tag_t;

  read_state_e read_state;
  logic [LOG2N_W-1:0] log2n;
  logic two_ant;
  logic refresh;
  index_t start;
  logic [PHASE_W-1:0] phase;
  logic signed [PHASE_W-1:0] freq;
  logic [LOG2N_W-1:0] previous_log2n;
  logic previous_valid;
  logic [LENGTH_W-1:0] drain_left;
  logic [LENGTH_W-1:0] length;
  logic unsafe;
  logic request;
  logic accepted;
  logic first_accepted;
  logic entry_free;
  logic output_idle;
  logic bubble_taken;

  assign length = LENGTH_W'(1) << log2n;
  assign request = ring.req_valid && ring.req_ready;
  assign accepted = job.valid && job.ready;
  assign first_accepted = accepted && job.first && !job.bubble && !job.marker;
  assign bubble_taken = accepted && job.bubble;

  // bubbles since the last sample left count towards the drain before a size change, so a job
  // that follows a long idle time starts at once
  logic [LENGTH_W-1:0] flushed;
  logic [LENGTH_W-1:0] drain_needed;

  assign drain_needed = (LENGTH_W'(1) << previous_log2n) + LENGTH_W'(DRAIN_EXTRA);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed <= '0;
    end else if (accepted && !job.bubble && !job.marker) begin
      flushed <= '0;
    end else if (bubble_taken && output_idle && flushed != '1) begin
      flushed <= flushed + 1'b1;
    end
  end

  // jobs waiting for the output, at most the one being sent and the next
  logic [1:0] entry_valid;
  job_header_t entry_header[2];
  logic entry_marker[2];
  index_t entry_start[2];
  logic entry_push;
  logic entry_pop;

  assign entry_free = !entry_valid[1];
  assign cmd_ready  = read_state == R_IDLE && entry_free;
  assign entry_push = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      case ({
        entry_push, entry_pop
      })
        2'b10: entry_valid <= {entry_valid[0], 1'b1};
        2'b01: entry_valid <= {1'b0, entry_valid[1]};
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (entry_pop) begin
      entry_header[0] <= entry_header[1];
      entry_marker[0] <= entry_marker[1];
      entry_start[0]  <= entry_start[1];
    end
    if (entry_push) begin
      if (entry_pop ? entry_valid[1] : entry_valid[0]) begin
        entry_header[1] <= cmd_header;
        entry_marker[1] <= cmd_marker;
        entry_start[1]  <= cmd_refresh ? '0 : cmd_start;
      end else begin
        entry_header[0] <= cmd_header;
        entry_marker[0] <= cmd_marker;
        entry_start[0]  <= cmd_refresh ? '0 : cmd_start;
      end
    end
  end

  // ring requests
  logic tag_push;
  logic tag_pop;
  logic tag_valid;
  logic tag_in_ready;
  read_tag_t tag_in;
  read_tag_t tag_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TAGS+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // the head runs to a ring-word boundary, so the rest of antenna 0 starts on a whole word and
  // its reads leave no gap after their first word
  logic [LENGTH_W-1:0] head_count;

  assign head_count = LENGTH_W'(HEAD) + LENGTH_W'(2'(-start[1:0]));

  always_comb begin
    ring.req_valid = 1'b0;
    ring.req_start = start;
    ring.req_count = RING_COUNT_W'(head_count);
    ring.req_antennas = 2'b01;
    case (read_state)
      R_HEAD: begin
        ring.req_valid = tag_in_ready;
      end
      R_REST: begin
        ring.req_valid = tag_in_ready;
        ring.req_start = start + index_t'(head_count);
        ring.req_count = RING_COUNT_W'(length - head_count);
      end
      R_SECOND: begin
        ring.req_valid = tag_in_ready;
        ring.req_count = RING_COUNT_W'(length);
        ring.req_antennas = 2'b10;
      end
      default: begin
      end
    endcase
  end

  // overrun check at job start covers the whole read time at the highest input rate
  index_t limit;
  logic start_unsafe;

  logic [LENGTH_W-1:0] cmd_length;
  logic [LENGTH_W:0] cmd_reads;

  assign cmd_length = LENGTH_W'(1) << cmd_header.log2n;
  assign cmd_reads  = cmd_header.two_ant ? {cmd_length, 1'b0} : {1'b0, cmd_length};

  index_t cmd_limit;
  index_t limit_margin;

  ok_framer_distance #(
      .OFFSET(RING_SPAN)
  ) u_cmd_limit (
      .minuend(cmd_start),
      .subtrahend((index_t'(cmd_reads) + index_t'(START_SLACK)) >> 2),
      .addend('0),
      .distance(cmd_limit)
  );

  always_ff @(posedge clk) begin
    if (entry_push) begin
      limit <= cmd_limit;
    end
  end

  // past the limit when wr_index - limit - 1 is not negative, so only the sign is needed
  ok_framer_distance #(
      .OFFSET(-1)
  ) u_limit_margin (
      .minuend(ring.wr_index),
      .subtrahend(limit),
      .addend('0),
      .distance(limit_margin)
  );

  assign start_unsafe = !limit_margin[INDEX_W-1];

  assign tag_push = request;
  assign tag_in = '{
          antenna: read_state == R_SECOND,
          restart: read_state != R_REST,
          final_read: read_state == R_SECOND || (read_state == R_REST && !two_ant),
          unsafe: read_state == R_HEAD ? start_unsafe : unsafe,
          phase: phase,
          freq: freq
      };
  assign tag_pop = ring.rsp_valid && ring.rsp_last;

  ok_fifo #(
      .WIDTH($bits(read_tag_t)),
      .DEPTH(TAGS)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(tag_push),
      .in_ready(tag_in_ready),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data(tag_head),
      .count(tag_count)
  );

  // refresh positions
  logic [LENGTH_W-1:0] position;
  logic position_antenna;
  logic [LENGTH_W-1:0] tap_offset;
  logic tap_hit;
  logic generate_beat;
  logic generate_final;
  logic [$clog2(SETTLE+1)-1:0] settle_count;
  logic buffer_in_ready;

  assign tap_offset = (position - LENGTH_W'(start)) & (length - 1'b1);
  assign tap_hit = tap_offset < LENGTH_W'(CIR_TAPS);
  assign tap_antenna = position_antenna;
  assign tap_index = TAP_W'(tap_offset);
  assign generate_final = position == length - 1'b1 && (position_antenna || !two_ant);
  assign generate_beat = buffer_in_ready && ((read_state == R_GEN_HEAD) ||
      (read_state == R_GEN_REST));

  // the FFT can take a generated first beat before the head is complete
  logic first_seen;
  logic first_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || entry_push) begin
      first_seen <= 1'b0;
    end else if (first_accepted) begin
      first_seen <= 1'b1;
    end
  end

  assign first_taken = first_seen || first_accepted;

  // read sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= R_IDLE;
      previous_valid <= 1'b0;
      previous_log2n <= '0;
      drain_left <= '0;
      settle_count <= '0;
    end else begin
      case (read_state)
        R_IDLE: begin
          if (entry_push && !cmd_marker) begin
            if (previous_valid && cmd_header.log2n != previous_log2n &&
                flushed < drain_needed) begin
              read_state <= R_DRAIN;
              drain_left <= drain_needed - flushed;
            end else begin
              read_state <= cmd_refresh ? R_SETTLE : R_HEAD;
            end
            previous_valid <= 1'b1;
            previous_log2n <= cmd_header.log2n;
          end
        end
        R_DRAIN: begin
          if (output_idle && bubble_taken) begin
            drain_left <= drain_left - 1'b1;
            if (drain_left == LENGTH_W'(1)) begin
              read_state <= refresh ? R_SETTLE : R_HEAD;
            end
          end
        end
        R_HEAD: begin
          if (request) begin
            read_state <= R_HOLD;
          end
        end
        R_HOLD: begin
          if (first_taken) begin
            read_state <= R_REST;
          end
        end
        R_REST: begin
          if (request) begin
            read_state <= two_ant ? R_SECOND : R_IDLE;
          end
        end
        R_SECOND: begin
          if (request) begin
            read_state <= R_IDLE;
          end
        end
        // generated beats share the buffer input with the derotator, so it must be empty
        R_SETTLE: begin
          if (tag_valid) begin
            settle_count <= '0;
          end else if (settle_count == ($clog2(SETTLE + 1))'(SETTLE)) begin
            settle_count <= '0;
            read_state   <= R_GEN_HEAD;
          end else begin
            settle_count <= settle_count + 1'b1;
          end
        end
        R_GEN_HEAD: begin
          if (generate_beat && position == LENGTH_W'(HEAD - 1)) begin
            read_state <= R_GEN_HOLD;
          end
        end
        R_GEN_HOLD: begin
          if (first_taken) begin
            read_state <= R_GEN_REST;
          end
        end
        R_GEN_REST: begin
          if (generate_beat && generate_final) begin
            read_state <= R_IDLE;
          end
        end
        default: begin
          read_state <= R_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (entry_push && !cmd_marker) begin
      log2n <= cmd_header.log2n;
      two_ant <= cmd_header.two_ant;
      refresh <= cmd_refresh;
      start <= cmd_start;
      phase <= cmd_phase;
      freq <= cmd_freq;
    end
    if (read_state == R_HEAD && request) begin
      unsafe <= start_unsafe;
    end
  end

  always_ff @(posedge clk) begin
    if (read_state == R_SETTLE) begin
      position <= '0;
      position_antenna <= 1'b0;
    end else if (generate_beat) begin
      if (position == length - 1'b1) begin
        position <= '0;
        position_antenna <= 1'b1;
      end else begin
        position <= position + 1'b1;
      end
    end
  end

  // responses in request order
  logic response_started;
  logic read_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_started <= 1'b0;
    end else if (ring.rsp_valid) begin
      response_started <= !ring.rsp_last;
    end
  end

  assign read_restart = tag_head.restart && !response_started;

  // derotation
  sample_t [0:0] read_sample;
  rotate_tag_t read_tag;
  logic rotated_valid;
  dero_t [0:0] rotated_sample;
  rotate_tag_t rotated_tag;

  assign read_sample[0] = ring.rsp_sample[tag_head.antenna];
  assign read_tag = '{
          antenna: tag_head.antenna,
          first: read_restart && !tag_head.antenna,
          last: ring.rsp_last && tag_head.final_read,
          bad: ring.rsp_overwritten || tag_head.unsafe
      };

  ok_framer_derotator #(
      .LANES(1),
      .TAG_W($bits(rotate_tag_t))
  ) u_derotator (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ring.rsp_valid),
      .in_restart(read_restart),
      .in_phase(tag_head.phase),
      .in_freq(tag_head.freq),
      .in_sample(read_sample),
      .in_tag(read_tag),
      .out_valid(rotated_valid),
      .out_sample(rotated_sample),
      .out_tag(rotated_tag)
  );

  assign poisoned = (read_state == R_HEAD && request && start_unsafe) ||
      (ring.rsp_valid && ring.rsp_overwritten);

  // the head waits here while the FFT has no reorder bank, and the next head queues behind a job
  beat_t buffer_in;
  beat_t buffer_out;
  logic buffer_push;
  logic buffer_out_valid;
  logic buffer_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BUFFER_DEPTH+1)-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    buffer_push = rotated_valid || generate_beat;
    if (rotated_valid) begin
      buffer_in = '{
          sample : rotated_sample[0],
          antenna: rotated_tag.antenna,
          first: rotated_tag.first,
          last: rotated_tag.last,
          bad: rotated_tag.bad
      };
    end else begin
      buffer_in = '{
          sample : tap_hit ? tap_value : '0,
          antenna: position_antenna,
          first: position == '0 && !position_antenna,
          last: generate_final,
          bad: 1'b0
      };
    end
  end

  ok_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(buffer_push),
      .in_ready(buffer_in_ready),
      .in_data(buffer_in),
      .out_valid(buffer_out_valid),
      .out_ready(buffer_pop),
      .out_data(buffer_out),
      .count(buffer_count)
  );

  // output beat
  logic load;
  logic open;
  logic in_job;
  logic send_marker;
  logic send_bubble;
  logic closing;
  logic next_valid;
  logic next_marker;
  job_header_t next_header;
  index_t next_start;
  logic job_poison;
  logic burst_poison;
  logic beat_poison;
  logic clean_last;
  logic counted;
  logic [NSYM_W-1:0] clean_jobs;
  logic [NSYM_W-1:0] clean_next;

  // the entry that owns the next loaded beat; a job's last beat hands over in its own cycle
  assign closing = accepted && job.last && !job.bubble && !job.marker;
  assign entry_pop = closing || (accepted && job.marker);
  assign next_valid = entry_pop ? entry_valid[1] : entry_valid[0];
  assign next_marker = entry_pop ? entry_marker[1] : entry_marker[0];
  assign next_header = entry_pop ? entry_header[1] : entry_header[0];
  assign next_start = entry_pop ? entry_start[1] : entry_start[0];

  assign load = !job.valid || job.ready;
  assign in_job = (open || (job.valid && job.first && !job.bubble && !job.marker)) && !closing;
  assign buffer_pop = load && buffer_out_valid && next_valid && !next_marker;
  assign send_marker = load && !buffer_pop && next_valid && next_marker && !in_job;
  assign send_bubble = load && !buffer_pop && !send_marker && !in_job;
  assign output_idle = !open && !buffer_out_valid && !entry_valid[1];
  assign beat_poison = buffer_out.bad || (job_poison && !buffer_out.first) || burst_poison;

  // A clean data job is counted when its last beat leaves, from a flag registered with that beat,
  // and the count keeps its successor ready, so neither the buffer output nor a carry chain lies
  // in front of it.
  assign counted = closing && clean_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (closing) begin
      open <= 1'b0;
    end else if (first_accepted) begin
      open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.valid  <= 1'b0;
      job.bubble <= 1'b0;
      job.marker <= 1'b0;
    end else if (load) begin
      job.valid  <= buffer_pop || send_marker || send_bubble;
      job.bubble <= send_bubble;
      job.marker <= send_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      job.header <= next_header;
      job.header.poison <= buffer_pop && beat_poison;
      job.first <= buffer_pop && buffer_out.first;
      job.last <= buffer_pop && buffer_out.last;
      clean_last <= buffer_pop && buffer_out.last && !beat_poison
          && next_header.job_type == JOB_DATA;
      if (buffer_pop) begin
        job.antenna <= buffer_out.antenna;
        job.index <= buffer_out.first || buffer_out.antenna != job.antenna ? next_start
            : job.index + 1'b1;
        job.sample <= buffer_out.sample;
      end
      // a poisoned burst ends as an abort, with the number of clean data jobs
      if (send_marker) begin
        job.header.symbol <= counted ? clean_next : clean_jobs;
        if (burst_poison && next_header.end_kind == END_DONE) begin
          job.header.end_kind <= END_ABORT;
        end
      end
    end
  end

  // poison runs from the first poisoned beat to the end marker of its burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_poison   <= 1'b0;
      burst_poison <= 1'b0;
    end else if (send_marker) begin
      job_poison   <= 1'b0;
      burst_poison <= 1'b0;
    end else if (buffer_pop) begin
      job_poison   <= beat_poison && !buffer_out.last;
      burst_poison <= burst_poison || beat_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || send_marker) begin
      clean_jobs <= '0;
      clean_next <= NSYM_W'(1);
    end else if (counted) begin
      clean_jobs <= clean_next;
      clean_next <= clean_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= (read_state == R_REST && request && !two_ant) ||
          (read_state == R_SECOND && request) ||
          (read_state == R_GEN_REST && generate_beat && generate_final) ||
          (accepted && job.marker);
    end
  end

endmodule
