module ok_framer_corr_feeder
  import ok_pkg::*;
  import ok_framer_pkg::*;
#(
    parameter int SUM_W = 40
) (
    input logic clk,
    input logic rst_n,

    input logic cmd_valid,
    output logic cmd_ready,
    input job_header_t cmd_header,
    input index_t cmd_start,
    input logic signed [PHASE_W-1:0] cmd_freq,

    input  logic   decide,
    input  logic   decide_go,
    input  index_t window_first,
    input  index_t window_last,
    output logic   pass_decided,

    output logic search_done,
    output logic search_poison,
    output logic done,
    output logic done_poison,
    output logic signed [SUM_W-1:0] lag_re,
    output logic signed [SUM_W-1:0] lag_im,

    input logic sync_valid,
    output logic sync_ready,
    input job_header_t sync_header,
    input index_t sync_start,
    input logic [RING_COUNT_W-1:0] sync_count,
    input logic [PHASE_W-1:0] sync_phase,
    input logic signed [PHASE_W-1:0] sync_freq,
    output logic sync_done,

    ok_ring_rd_if.reader ring,
    ok_corr_if.source corr
);

  localparam int START_SLACK = 64;
  localparam int WORD = 4;
  localparam int PRODUCT_W = 2 * SAMPLE_W + 1;
  localparam int CMUL_LATENCY = 3;
  localparam int HISTORY_DEPTH = 128;
  localparam int HISTORY_AW = $clog2(HISTORY_DEPTH);
  localparam int TAG_DEPTH = 4;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int SUM_SEGMENT_W = 8;

  typedef enum logic [1:0] {
    IDLE,
    PREPARE,
    PASS
  } state_e;

  typedef enum logic [2:0] {
    R_WAIT,
    R_FIRST,
    R_FIRST_DATA,
    R_LAST,
    R_LAST_DATA,
    R_LIVE,
    R_DONE
  } resolve_e;

  typedef struct packed {
    index_t index;
    logic   first;
    logic   last;
    logic   overwritten;
    logic   search;
  } tag_t;

  typedef struct packed {
    logic sync;
    logic lag;
  } read_t;

  state_e state;
  job_header_t header;
  index_t start;
  logic signed [PHASE_W-1:0] freq;
  index_t length;
  logic [NANT-1:0] antennas;
  logic request;
  logic pass_request;
  logic poison;
  logic start_unsafe;

  assign length = length_of(header.log2n);
  assign antennas = header.two_ant ? 2'b11 : 2'b01;
  assign cmd_ready = state == IDLE;

  // pass positions, registered from the command
  resolve_e resolve;
  index_t word;
  index_t search_last;
  index_t lag_start;
  index_t history_start;
  index_t history_end;
  index_t hold_word;
  index_t stop_word;
  logic lag_due;
  logic lag_needed;
  logic word_ready;
  logic held;
  logic stopped;
  logic decided;
  logic go;
  index_t first_position;
  index_t last_position;
  logic [TAG_COUNT_W-1:0] tag_count;

  // N and the tap count hold for the job, so each position is one sum from the start
  index_t start_ahead;
  index_t search_end;
  index_t hold_end;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_start_ahead (
      .a(start),
      .b(length),
      .carry_in(1'b0),
      .sum(start_ahead)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_search_end (
      .a(start),
      .b(length + index_t'(LTS_REF_TAPS - 2)),
      .carry_in(1'b0),
      .sum(search_end)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_hold_end (
      .a(start),
      .b(length + index_t'(LTS_REF_TAPS - 1)),
      .carry_in(1'b0),
      .sum(hold_end)
  );

  always_ff @(posedge clk) begin
    if (state == PREPARE) begin
      search_last <= search_end;
      lag_start <= start_ahead;
      history_start <= start_ahead;
      hold_word <= hold_end & ~index_t'(WORD - 1);
    end
    history_end <= hold_word + index_t'(WORD - 1);
    stop_word   <= last_position & ~index_t'(WORD - 1);
  end

  // each word read by the pass is checked on its own, against its read start plus the span
  localparam int WORD_SPAN = RING_SPAN - (WORD + START_SLACK) / 4;

  index_t read_start;
  index_t lag_word;
  index_t word_margin;

  ok_framer_distance u_lag_word (
      .minuend(word),
      .subtrahend(length),
      .addend('0),
      .distance(lag_word)
  );

  ok_framer_distance #(
      .OFFSET(-WORD_SPAN)
  ) u_word_margin (
      .minuend(ring.wr_index),
      .subtrahend(word),
      .addend(lag_due ? length : '0),
      .distance(word_margin)
  );

  assign read_start   = lag_due ? lag_word : word;
  assign start_unsafe = !word_margin[INDEX_W-1] && word_margin != '0;

  // word requests of the pass
  index_t lag_distance;
  index_t ready_distance;
  index_t hold_distance;
  index_t stop_distance;
  logic   past_hold;

  ok_framer_distance #(
      .OFFSET(WORD - 1)
  ) u_lag_distance (
      .minuend(word),
      .subtrahend(lag_start),
      .addend('0),
      .distance(lag_distance)
  );

  ok_framer_distance #(
      .OFFSET(-WORD)
  ) u_ready_distance (
      .minuend(ring.wr_index),
      .subtrahend(word),
      .addend('0),
      .distance(ready_distance)
  );

  ok_framer_distance u_hold_distance (
      .minuend(word),
      .subtrahend(hold_word),
      .addend('0),
      .distance(hold_distance)
  );

  ok_framer_distance u_stop_distance (
      .minuend(word),
      .subtrahend(stop_word),
      .addend('0),
      .distance(stop_distance)
  );

  assign lag_needed = !lag_distance[INDEX_W-1];
  assign word_ready = !ready_distance[INDEX_W-1];
  assign past_hold = !hold_distance[INDEX_W-1] && word != hold_word;
  assign held = resolve == R_WAIT && past_hold;
  assign stopped = decided && (!go || (!stop_distance[INDEX_W-1] && word != stop_word));

  // A sync read goes in between the pass's word reads, never between a word and its lag word. A
  // word request already offered is taken first, because a request must hold until it is taken.
  logic pass_valid;
  logic pass_offered;
  logic sync_held;
  logic sync_turn;
  logic sync_room;
  logic sync_req_valid;
  logic sync_req_ready;
  index_t sync_req_start;
  logic [RING_COUNT_W-1:0] sync_req_count;
  logic [NANT-1:0] sync_req_antennas;

  assign sync_room = tag_count < TAG_COUNT_W'(TAG_DEPTH - 1);
  assign pass_valid = state == PASS && sync_room && (lag_due || (word_ready && !held && !stopped));
  assign sync_held = pass_offered || (state == PASS && lag_due);
  assign sync_turn = sync_req_valid && !sync_held;
  assign sync_req_ready = ring.req_ready && !sync_held;

  always_comb begin
    ring.req_valid = sync_turn || pass_valid;
    ring.req_start = read_start;
    ring.req_count = RING_COUNT_W'(WORD);
    ring.req_antennas = antennas;
    if (sync_turn) begin
      ring.req_start = sync_req_start;
      ring.req_count = sync_req_count;
      ring.req_antennas = sync_req_antennas;
    end
  end

  assign request = ring.req_valid && ring.req_ready;
  assign pass_request = request && !sync_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_offered <= 1'b0;
    end else begin
      pass_offered <= pass_valid && !sync_turn && !ring.req_ready;
    end
  end

  index_t next_word;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_next_word (
      .a(word),
      .b(index_t'(WORD)),
      .carry_in(1'b0),
      .sum(next_word)
  );

  always_ff @(posedge clk) begin
    if (state == IDLE && cmd_valid) begin
      word <= cmd_start & ~index_t'(WORD - 1);
      lag_due <= 1'b0;
    end else if (state == PASS && pass_request) begin
      if (lag_due || !lag_needed) begin
        word <= next_word;
      end
      lag_due <= !lag_due && lag_needed;
    end
  end

  // response tags in request order, so a sync read's samples leave the pass alone
  logic  tag_pop;
  read_t tag_in;
  read_t tag_head;
  logic  tag_sync;
  logic  tag_lag;
  // the head flags are all the responses need
  /* verilator lint_off UNUSEDSIGNAL */
  logic  tag_in_ready;
  logic  tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag_in   = '{sync: sync_turn, lag: lag_due && !sync_turn};
  assign tag_pop  = ring.rsp_valid && ring.rsp_last;
  assign tag_sync = tag_head.sync;
  assign tag_lag  = tag_head.lag;

  ok_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(request),
      .in_ready(tag_in_ready),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data(tag_head),
      .count(tag_count)
  );

  // decision of the acquisition half
  always_ff @(posedge clk) begin
    if (state == IDLE) begin
      decided <= 1'b0;
    end else if (decide && state == PASS) begin
      decided <= 1'b1;
      go <= decide_go;
      first_position <= window_first;
      last_position <= window_last;
    end
  end

  assign pass_decided = state == PASS && decided;

  // sequence
  logic pass_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
    end else begin
      case (state)
        IDLE: begin
          if (cmd_valid) begin
            state <= PREPARE;
          end
        end
        PREPARE: begin
          state <= PASS;
        end
        PASS: begin
          if (pass_finished) begin
            state <= IDLE;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == IDLE && cmd_valid) begin
      header <= cmd_header;
      start  <= cmd_start;
      freq   <= cmd_freq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison <= 1'b0;
    end else if (state == IDLE) begin
      poison <= 1'b0;
    end else if ((pass_request && start_unsafe) ||
                 (ring.rsp_valid && !tag_sync && ring.rsp_overwritten)) begin
      poison <= 1'b1;
    end
  end

  // sync job, alone or between the pass's reads once the pass has decided
  logic sync_beat;
  logic sync_reading;
  logic sync_first;
  logic sync_poison;
  job_header_t sync_job_header;
  logic [PHASE_W-1:0] sync_job_phase;
  logic signed [PHASE_W-1:0] sync_job_freq;

  assign sync_beat = ring.rsp_valid && tag_sync;

  ok_framer_sync_read u_sync_read (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(sync_valid),
      .cmd_ready(sync_ready),
      .cmd_header(sync_header),
      .cmd_start(sync_start),
      .cmd_count(sync_count),
      .cmd_phase(sync_phase),
      .cmd_freq(sync_freq),
      .written(ring.wr_index),
      .room(sync_room),
      .req_valid(sync_req_valid),
      .req_ready(sync_req_ready),
      .req_start(sync_req_start),
      .req_count(sync_req_count),
      .req_antennas(sync_req_antennas),
      .reading(sync_reading),
      .beat(sync_beat),
      .beat_last(ring.rsp_last),
      .beat_overwritten(ring.rsp_overwritten),
      .first(sync_first),
      .poison(sync_poison),
      .header(sync_job_header),
      .phase(sync_job_phase),
      .freq(sync_job_freq),
      .done(sync_done)
  );

  // derotated samples to the correlator
  logic rsp_lag;
  logic rsp_search;
  logic rotate_valid;
  tag_t rotate_tag;
  logic rotated_valid;
  dero_t [NANT-1:0] rotated_sample;
  tag_t rotated_tag;
  index_t search_offset;
  index_t search_remaining;
  logic search_begun;
  logic search_open;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_search_offset (
      .a(ring.rsp_index),
      .b(~start),
      .carry_in(1'b1),
      .sum(search_offset)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_search_remaining (
      .a(search_last),
      .b(~ring.rsp_index),
      .carry_in(1'b1),
      .sum(search_remaining)
  );

  assign search_begun = !search_offset[INDEX_W-1];
  assign search_open = !search_remaining[INDEX_W-1];
  assign rsp_lag = state == PASS && !tag_sync && tag_lag;
  assign rsp_search = state == PASS && !tag_sync && !tag_lag && search_begun && search_open;
  assign rotate_valid = ring.rsp_valid && (tag_sync || rsp_search);
  assign rotate_tag = '{
          index: ring.rsp_index,
          first: tag_sync ? sync_first : ring.rsp_index == start,
          last: tag_sync ? ring.rsp_last : ring.rsp_index == search_last,
          overwritten: ring.rsp_overwritten || (tag_sync ? sync_poison : poison),
          search: !tag_sync
      };

  ok_framer_derotator #(
      .LANES(NANT),
      .TAG_W($bits(tag_t))
  ) u_derotator (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rotate_valid),
      .in_restart(rotate_tag.first),
      .in_phase(tag_sync ? sync_job_phase : '0),
      .in_freq(tag_sync ? sync_job_freq : freq),
      .in_sample(ring.rsp_sample),
      .in_tag(rotate_tag),
      .out_valid(rotated_valid),
      .out_sample(rotated_sample),
      .out_tag(rotated_tag)
  );

  logic beat_poison;
  logic job_poison;
  job_header_t beat_header;

  assign beat_poison = (job_poison && !rotated_tag.first) || rotated_tag.overwritten;
  assign beat_header = rotated_tag.search ? header : sync_job_header;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_poison <= 1'b0;
    end else if (rotated_valid) begin
      job_poison <= beat_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr.valid  <= 1'b0;
      search_done <= 1'b0;
    end else begin
      corr.valid  <= rotated_valid;
      search_done <= rotated_valid && rotated_tag.search && rotated_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      corr.header <= beat_header;
      corr.header.poison <= beat_poison;
      corr.index <= rotated_tag.index;
      corr.sample <= beat_header.two_ant ? rotated_sample :
          {DERO_W'(0), DERO_W'(0), rotated_sample[0]};
      corr.first <= rotated_tag.first;
      corr.last <= rotated_tag.last;
      corr.poison <= beat_poison;
    end
    if (rotated_valid && rotated_tag.search) begin
      search_poison <= beat_poison;
    end
  end

  // lag-N products of the pass on raw samples
  sample_t [NANT-1:0] late[WORD];
  logic [CMUL_LATENCY-1:0] product_valid;
  index_t product_index[CMUL_LATENCY];
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_re;
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_im;
  logic product_start;
  index_t sum_index;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_sum_index (
      .a(ring.rsp_index),
      .b(length),
      .carry_in(1'b0),
      .sum(sum_index)
  );

  // the lag start is the job start plus N, so a lag product counts once its search offset is
  // not negative
  assign product_start = ring.rsp_valid && rsp_lag && search_begun;

  always_ff @(posedge clk) begin
    if (ring.rsp_valid && state == PASS && !tag_sync && !tag_lag) begin
      late[ring.rsp_index[1:0]] <= ring.rsp_sample;
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_lag
    ok_cmul #(
        .A_W(SAMPLE_W),
        .B_W(SAMPLE_W),
        .OUT_W(PRODUCT_W),
        .SHIFT(0),
        .CONJ_B(1'b1)
    ) u_product (
        .clk (clk),
        .en  (1'b1),
        .a_re(late[ring.rsp_index[1:0]][a].re),
        .a_im(late[ring.rsp_index[1:0]][a].im),
        .b_re(ring.rsp_sample[a].re),
        .b_im(ring.rsp_sample[a].im),
        .p_re(product_re[a]),
        .p_im(product_im[a])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= '0;
    end else begin
      product_valid <= {product_valid[CMUL_LATENCY-2:0], product_start};
    end
    product_index[0] <= sum_index;
    for (int stage = 1; stage < CMUL_LATENCY; stage++) begin
      product_index[stage] <= product_index[stage-1];
    end
  end

  // running sum Q, modulo 2^SUM_W
  logic sum_valid;
  index_t sum_at;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic [HISTORY_AW-1:0] history_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= product_valid[CMUL_LATENCY-1];
    end
  end

  // both antennas added in one carry-save row ahead of a carry-select sum
  logic [SUM_W-1:0] term_re[2];
  logic [SUM_W-1:0] term_im[2];
  logic [SUM_W-1:0] save_sum_re;
  logic [SUM_W-1:0] save_carry_re;
  logic [SUM_W-1:0] save_sum_im;
  logic [SUM_W-1:0] save_carry_im;
  logic [SUM_W-1:0] next_re;
  logic [SUM_W-1:0] next_im;

  assign term_re[0] = SUM_W'($signed(product_re[0]));
  assign term_im[0] = SUM_W'($signed(product_im[0]));
  assign term_re[1] = header.two_ant ? SUM_W'($signed(product_re[1])) : '0;
  assign term_im[1] = header.two_ant ? SUM_W'($signed(product_im[1])) : '0;
  assign save_sum_re = sum_re ^ term_re[0] ^ term_re[1];
  assign save_sum_im = sum_im ^ term_im[0] ^ term_im[1];
  assign save_carry_re = ((sum_re & term_re[0]) | (sum_re & term_re[1]) |
                          (term_re[0] & term_re[1])) << 1;
  assign save_carry_im = ((sum_im & term_im[0]) | (sum_im & term_im[1]) |
                          (term_im[0] & term_im[1])) << 1;

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_next_re (
      .a(save_sum_re),
      .b(save_carry_re),
      .carry_in(1'b0),
      .sum(next_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_next_im (
      .a(save_sum_im),
      .b(save_carry_im),
      .carry_in(1'b0),
      .sum(next_im)
  );

  always_ff @(posedge clk) begin
    if (state == IDLE) begin
      sum_re <= '0;
      sum_im <= '0;
    end else if (product_valid[CMUL_LATENCY-1]) begin
      sum_re <= $signed(next_re);
      sum_im <= $signed(next_im);
      sum_at <= product_index[CMUL_LATENCY-1];
    end
  end

  // history of the sums up to the end of the word that holds c0 + N + 63
  logic history_write;
  logic history_read;
  logic [HISTORY_AW-1:0] history_address;
  logic [2*SUM_W-1:0] history_data;

  assign history_offset = HISTORY_AW'(sum_at - history_start);
  assign history_write  = sum_valid && $signed(sum_at - history_end) <= 0;

  ok_ram_2p #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(2 * SUM_W)
  ) u_history (
      .clk(clk),
      .wr_en(history_write),
      .wr_addr(history_offset),
      .wr_data({sum_re, sum_im}),
      .rd_en(history_read),
      .rd_addr(history_address),
      .rd_data(history_data)
  );

  // window sums from the history or from the running sum
  logic drained;
  logic first_live;
  logic last_live;
  logic signed [SUM_W-1:0] first_re;
  logic signed [SUM_W-1:0] first_im;
  logic signed [SUM_W-1:0] last_re;
  logic signed [SUM_W-1:0] last_im;
  logic [1:0] read_wait;

  // a sync read in flight is not the pass's to wait for
  assign drained = tag_count == TAG_COUNT_W'(sync_reading) && product_valid == '0 && !sum_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolve <= R_WAIT;
    end else if (state != PASS) begin
      resolve <= R_WAIT;
    end else begin
      case (resolve)
        // A rejected or poisoned search needs no history, and it must not wait for the word that
        // holds c0 + N + 63, which its stop leaves unread when that word starts after the search.
        R_WAIT: begin
          if (decided && (!go || past_hold) && !lag_due && drained) begin
            resolve <= go ? R_FIRST : R_DONE;
          end
        end
        R_FIRST: begin
          resolve <= first_live || first_position == history_start - 1'b1 ? R_LAST : R_FIRST_DATA;
        end
        R_FIRST_DATA: begin
          if (read_wait == 2'd2) begin
            resolve <= R_LAST;
          end
        end
        R_LAST: begin
          resolve <= last_live ? R_LIVE : R_LAST_DATA;
        end
        R_LAST_DATA: begin
          if (read_wait == 2'd2) begin
            resolve <= R_LIVE;
          end
        end
        R_LIVE: begin
          if (!first_live && !last_live) begin
            resolve <= R_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign history_read = (resolve == R_FIRST && !first_live && first_position != history_start -
                         1'b1) || (resolve == R_LAST && !last_live);
  assign history_address = HISTORY_AW'(resolve == R_FIRST ? first_position - history_start :
                                       last_position - history_start);

  always_ff @(posedge clk) begin
    if (resolve == R_FIRST || resolve == R_LAST) begin
      read_wait <= '0;
    end else if (read_wait != 2'd3) begin
      read_wait <= read_wait + 1'b1;
    end
  end

  index_t first_distance;
  index_t last_distance;

  ok_framer_distance u_first_distance (
      .minuend(first_position),
      .subtrahend(history_end),
      .addend('0),
      .distance(first_distance)
  );

  ok_framer_distance u_last_distance (
      .minuend(last_position),
      .subtrahend(history_end),
      .addend('0),
      .distance(last_distance)
  );

  always_ff @(posedge clk) begin
    if (resolve == R_WAIT) begin
      first_live <= !first_distance[INDEX_W-1] && first_position != history_end;
      last_live  <= !last_distance[INDEX_W-1] && last_position != history_end;
    end else begin
      if (sum_valid && first_live && sum_at == first_position) begin
        first_live <= 1'b0;
      end
      if (sum_valid && last_live && sum_at == last_position) begin
        last_live <= 1'b0;
      end
    end
    if (resolve == R_FIRST && !first_live && first_position == history_start - 1'b1) begin
      first_re <= '0;
      first_im <= '0;
    end else if (resolve == R_FIRST_DATA && read_wait == 2'd2) begin
      {first_re, first_im} <= history_data;
    end else if (sum_valid && first_live && sum_at == first_position) begin
      first_re <= sum_re;
      first_im <= sum_im;
    end
    if (resolve == R_LAST_DATA && read_wait == 2'd2) begin
      {last_re, last_im} <= history_data;
    end else if (sum_valid && last_live && sum_at == last_position) begin
      last_re <= sum_re;
      last_im <= sum_im;
    end
  end

  // the pass ends once its reads have drained and the window is summed or not wanted, and after a
  // sync job inside it, so that its done belongs to the pass alone
  assign pass_finished = resolve == R_DONE && stopped && !lag_due && drained && sync_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      done_poison <= 1'b0;
    end else begin
      done <= state == PASS && pass_finished;
      done_poison <= poison;
    end
  end

  logic [SUM_W-1:0] difference_re;
  logic [SUM_W-1:0] difference_im;

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_difference_re (
      .a(last_re),
      .b(~first_re),
      .carry_in(1'b1),
      .sum(difference_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_difference_im (
      .a(last_im),
      .b(~first_im),
      .carry_in(1'b1),
      .sum(difference_im)
  );

  always_ff @(posedge clk) begin
    if (state == PASS && pass_finished) begin
      lag_re <= $signed(difference_re);
      lag_im <= $signed(difference_im);
    end
  end

endmodule
