module ok_chest_sync
  import ok_pkg::*;
  import ok_chest_pkg::*;
#(
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                                                     tap_valid,
    output logic                                                     tap_ready,
    input  job_header_t                                              tap_header,
    input  logic        [$clog2(CIR_TAPS)-1:0]                       tap_index,
    input  logic signed [            NANT-1:0][1:0][SYNC_CORR_W-1:0] tap_value,
    input  logic                                                     tap_last,

    input logic [REFRESH_W-1:0] refresh_period[2],
    input logic [AVG_WEIGHT_W-1:0] avg_weight[2],
    input logic [SYNC_CHANGE_W-1:0] sync_change_shift[2],

    input  logic      closing,
    input  burst_id_t closing_burst,
    input  logic      closed_held,
    input  burst_id_t closed_burst,
    output logic      product_busy,

    output logic                                                  matrix_rd_en,
    output logic                                                  matrix_rd_bank,
    output logic [$clog2(SYNC_MATRIX_SIZE/LANES)-1:0]             matrix_rd_addr,
    input  logic [                         LANES-1:0][FP16_W-1:0] matrix_rd_data,

    output logic                                                cir_valid,
    input  logic                                                cir_ready,
    output job_header_t                                         cir_header,
    output logic        [$clog2(CIR_TAPS)-1:0]                  cir_tap,
    output logic signed [            NANT-1:0][1:0][DERO_W-1:0] cir_value,
    output logic                                                cir_last
);

  localparam int TAP_W = $clog2(CIR_TAPS);
  localparam int ADDR_W = $clog2(SYNC_MATRIX_SIZE / LANES);
  localparam int LANE_W = $clog2(LANES);
  localparam int CHUNK_W = TAP_W - LANE_W;
  localparam int PARTS = 2 * NANT;
  localparam int MANT_BITS = 11;
  localparam int PRODUCT_W = SYNC_CORR_W + MANT_BITS + 1;
  localparam int TERM_W = PRODUCT_W + 14;
  localparam int LANE_SUM_W = TERM_W + LANE_W;
  localparam int SUM_BITS = TERM_W + TAP_W;
  localparam int MAC_STAGES = 7;
  localparam int EXP_BIAS = 17;
  localparam logic signed [SUM_BITS-1:0] TAP_MAX = SUM_BITS'((64'(1) << (CIR_W - 1)) - 1);
  localparam logic signed [SUM_BITS-1:0] TAP_MIN = -TAP_MAX - 1;
  localparam logic signed [CIR_W+1:0] DELTA_MAX = (CIR_W + 2)'((1 << (DERO_W + CIR_FRAC - 1)) - 1);
  localparam logic signed [CIR_W+1:0] DELTA_MIN = -DELTA_MAX - 1;

  localparam int STRENGTH_W = CIR_W + 2;
  localparam int TRACK_SHIFT = 3;
  localparam int CHANGE_W = CIR_W + 3;
  localparam int COUNT_W = AVG_WEIGHT_MAX + 2;
  localparam int WARM_UP_MAX = 1 << AVG_WEIGHT_MAX;
  localparam int DECIDE_CYCLES = 5;
  localparam int DECIDE_W = $clog2(DECIDE_CYCLES);
  localparam int READ_LATENCY = 2;
  localparam int FETCH_FIRST = 2;
  localparam int FETCH_DEPTH = 4;
  localparam int QUEUE_W = $clog2(FETCH_DEPTH + 1);

  typedef enum logic [2:0] {
    SYNC_COLLECT,
    SYNC_MULTIPLY,
    SYNC_PHASE,
    SYNC_DECIDE,
    SYNC_SEND
  } sync_e;

  typedef logic signed [CIR_W-1:0] tap_t;
  typedef logic signed [PARTS-1:0][CIR_W-1:0] level_t;

  typedef struct packed {
    level_t row;
    level_t average;
    level_t sent;
  } tap_word_t;

  sync_e state;

  // word bookkeeping
  logic signed [SYNC_CORR_W-1:0] corr[CIR_TAPS][PARTS];
  job_header_t word_header;
  logic burst_open;
  burst_id_t burst;
  logic [REFRESH_W-1:0] countdown;
  logic [AVG_WEIGHT_W-1:0] weight;
  logic [SYNC_CHANGE_W-1:0] change_shift;
  logic [COUNT_W-1:0] channel_count;
  logic first_word;
  logic warm_up;
  logic [AVG_WEIGHT_W-1:0] step_shift;
  logic tap_accept;
  logic word_done;
  logic new_burst;
  logic channel_word;
  logic stale;
  logic pending;
  logic pending_stale;
  logic word_free;
  logic start;

  // the word past its product, kept while the next one is counted
  logic [AVG_WEIGHT_W-1:0] job_weight;
  logic [SYNC_CHANGE_W-1:0] job_change_shift;
  logic [COUNT_W-1:0] job_count;
  // only the fields that the refresh header carries are read
  /* verilator lint_off UNUSEDSIGNAL */
  job_header_t job_header;
  /* verilator lint_on UNUSEDSIGNAL */

  // matrix product
  logic [ADDR_W-1:0] address;
  logic issued;
  logic [MAC_STAGES:1] mac_valid;
  logic [ADDR_W-1:0] mac_address[MAC_STAGES:1];
  logic [FP16_W-1:0] element[LANES];
  logic signed [SYNC_CORR_W-1:0] operand[LANES][PARTS];
  logic signed [MANT_BITS:0] mantissa[LANES];
  logic [4:0] exponent[LANES];
  logic signed [PRODUCT_W-1:0] product[LANES][PARTS];
  logic [4:0] exponent_s3[LANES];
  logic signed [TERM_W-1:0] term[LANES][PARTS];
  logic signed [LANE_SUM_W-1:0] lane_sum[PARTS];
  logic signed [SUM_BITS-1:0] sum[PARTS];

  // rows, averaged taps and what has been sent, one word a tap
  logic store_rd_en;
  logic [TAP_W-1:0] store_rd_addr;
  tap_word_t store_rd_data;
  logic store_wr_en;
  logic [TAP_W-1:0] store_wr_addr;
  tap_word_t store_wr_data;
  logic level_rd_en;
  logic phase_rd_en;
  logic [TAP_W-1:0] phase_rd_row;
  tap_t average_held[PARTS];
  tap_t sent_held[PARTS];
  tap_t average_turn[PARTS];
  tap_t sent_turn[PARTS];
  tap_t sent_written[PARTS];
  tap_t row_sent[PARTS];
  logic [TAP_W-1:0] send_tap;
  logic product_row_ready;
  logic product_last_row;
  logic [TAP_W-1:0] product_row;
  tap_t product_value[PARTS];
  logic row_ready;
  logic last_row;
  logic [TAP_W-1:0] row;
  tap_t row_value[PARTS];
  level_t product_packed;
  level_t turned_packed;

  // changes, fetched ahead of the beats that send them
  logic fetch_en;
  logic fetch_room;
  logic fetch_done;
  logic [TAP_W-1:0] fetch_tap;
  logic [READ_LATENCY:1] fetch_valid;
  logic [TAP_W-1:0] fetch_row[READ_LATENCY:1];
  logic arrival;
  logic [TAP_W-1:0] arrival_tap;
  logic signed [PARTS-1:0][DERO_W-1:0] change;
  logic signed [PARTS-1:0][DERO_W-1:0] change_head;
  level_t sent_changed;
  logic [QUEUE_W-1:0] queued;
  logic queue_ready;
  logic queue_valid;

  // strengths, change sizes and the tracked set of the burst
  tap_t row_average[PARTS];
  tap_t average_q[PARTS];
  logic [TAP_W-1:0] row_q;
  logic [TAP_W-1:0] row_q2;
  logic row_done_q;
  logic row_done_q2;
  logic [STRENGTH_W-1:0] row_strength;
  logic [CHANGE_W-1:0] row_size;
  logic [STRENGTH_W-1:0] tap_strength[CIR_TAPS];
  logic [CHANGE_W-1:0] tap_size[CIR_TAPS];
  logic [STRENGTH_W-1:0] strongest;
  logic [STRENGTH_W-1:0] change_threshold;
  logic [CIR_TAPS-1:0] tracked;
  logic [CIR_TAPS-1:0] moved;
  logic [CIR_TAPS-1:0] significant;
  logic [DECIDE_W-1:0] decide_count;
  logic decide_done;

  function automatic tap_t clamp_tap(logic signed [SUM_BITS-1:0] value);
    if (value > TAP_MAX) begin
      return TAP_MAX[CIR_W-1:0];
    end else if (value < TAP_MIN) begin
      return TAP_MIN[CIR_W-1:0];
    end
    return value[CIR_W-1:0];
  endfunction

  // the result lies between the two taps, so the sum is exact in CIR_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tap_t blend(tap_t previous, tap_t fresh, logic [AVG_WEIGHT_W-1:0] shift);
    logic signed [CIR_W:0] step;
    step = ((CIR_W + 1)'(fresh) - (CIR_W + 1)'(previous)) >>> shift;
    return previous + CIR_W'(step);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the difference of two full-scale taps plus the rounding offset needs CIR_W + 2 bits
  function automatic logic signed [DERO_W-1:0] round_delta(tap_t level, tap_t base);
    logic signed [CIR_W+1:0] difference;
    difference = (CIR_W + 2)'(level) - (CIR_W + 2)'(base) + (CIR_W + 2)'(1 << (CIR_FRAC - 1));
    if (difference > DELTA_MAX) begin
      difference = DELTA_MAX;
    end else if (difference < DELTA_MIN) begin
      difference = DELTA_MIN;
    end
    return DERO_W'(difference >>> CIR_FRAC);
  endfunction

  function automatic logic [STRENGTH_W-1:0] strength(tap_t value[PARTS]);
    logic [STRENGTH_W-1:0] total;
    total = '0;
    for (int p = 0; p < PARTS; p++) begin
      total = total + STRENGTH_W'(value[p] < 0 ? -(CIR_W + 1)'(value[p]) : (CIR_W + 1)'(value[p]));
    end
    return total;
  endfunction

  function automatic logic [CHANGE_W-1:0] distance(tap_t level[PARTS], tap_t base[PARTS]);
    logic [CHANGE_W-1:0] total;
    logic signed [CIR_W:0] difference;
    logic [CIR_W:0] magnitude;
    total = '0;
    for (int p = 0; p < PARTS; p++) begin
      difference = (CIR_W + 1)'(level[p]) - (CIR_W + 1)'(base[p]);
      magnitude = difference < 0 ? -difference : difference;
      total = total + CHANGE_W'(magnitude);
    end
    return total;
  endfunction

  // smallest size u with 2^shift u >= total, or zero when every change is sent
  function automatic logic [STRENGTH_W-1:0] threshold(logic [STRENGTH_W-1:0] total,
                                                      logic [SYNC_CHANGE_W-1:0] shift);
    logic [STRENGTH_W:0] rounded;
    if (shift == '0) begin
      return '0;
    end
    rounded = (STRENGTH_W + 1)'(total) + (((STRENGTH_W + 1)'(1) << shift) - 1'b1);
    return STRENGTH_W'(rounded >> shift);
  endfunction

  function automatic logic [TAP_W-1:0] column(logic [CHUNK_W-1:0] read_chunk, int lane);
    return TAP_W'(int'(read_chunk) * LANES + lane);
  endfunction

  // word capture
  // the taps are needed only by the product, so the next word is taken from the word phase on
  // and waits, complete, until the changes of the word before it are sent
  assign tap_ready = rst_n && state != SYNC_MULTIPLY && !pending;
  assign tap_accept = tap_valid && tap_ready;
  assign word_done = tap_accept && tap_last;
  // a word whose end marker has passed gets no product, because its bank may be free by now, and
  // is not counted
  assign stale = closing && closing_burst == tap_header.burst_id
      || closed_held && closed_burst == tap_header.burst_id;

  // ids wrap at 256, so the end marker of the last counted word's burst also ends its count
  assign new_burst = !burst_open || burst != tap_header.burst_id;
  assign pending_stale = closing && closing_burst == burst || closed_held && closed_burst == burst;
  assign channel_word = !stale && (new_burst || countdown == REFRESH_W'(1));
  assign product_busy = state == SYNC_MULTIPLY;

  // the last store of a word, after which the next product may read the averages and sent levels
  assign word_free = state == SYNC_COLLECT
      || state == SYNC_DECIDE && decide_done && first_word
      || cir_valid && cir_ready && cir_last;
  assign start = word_free && (pending ? !pending_stale : word_done && channel_word);

  always_ff @(posedge clk) begin
    if (tap_accept) begin
      for (int a = 0; a < NANT; a++) begin
        corr[tap_index][2*a]   <= tap_value[a][0];
        corr[tap_index][2*a+1] <= tap_value[a][1];
      end
    end
  end

  // channel words are the first of a burst and every refresh_period-th after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SYNC_COLLECT;
      burst_open <= 1'b0;
      pending <= 1'b0;
    end else begin
      if (word_done && !stale) begin
        burst_open <= 1'b1;
      end else if (closing && closing_burst == burst) begin
        burst_open <= 1'b0;
      end
      if (word_free) begin
        state   <= start ? SYNC_MULTIPLY : SYNC_COLLECT;
        pending <= 1'b0;
      end else begin
        if (word_done && channel_word) begin
          pending <= 1'b1;
        end
        case (state)
          SYNC_MULTIPLY: begin
            if (product_last_row) begin
              state <= SYNC_PHASE;
            end
          end
          SYNC_PHASE: begin
            if (last_row) begin
              state <= SYNC_DECIDE;
            end
          end
          SYNC_DECIDE: begin
            if (decide_done) begin
              state <= SYNC_SEND;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_done && !stale) begin
      burst <= tap_header.burst_id;
      word_header <= tap_header;
      if (new_burst) begin
        countdown <= refresh_period[tap_header.bank];
        weight <= avg_weight[tap_header.bank];
        change_shift <= sync_change_shift[tap_header.bank];
        channel_count <= COUNT_W'(1);
      end else if (channel_word) begin
        countdown <= refresh_period[word_header.bank];
        if (channel_count <= COUNT_W'(WARM_UP_MAX)) begin
          channel_count <= channel_count + 1'b1;
        end
      end else begin
        countdown <= countdown - 1'b1;
      end
    end
  end

  // no word is taken during the product, so the counts above hold the word being multiplied
  always_ff @(posedge clk) begin
    if (state == SYNC_MULTIPLY) begin
      job_header <= word_header;
      job_weight <= weight;
      job_change_shift <= change_shift;
      job_count <= channel_count;
    end
  end

  // matrix rows, one read a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address <= '0;
      issued  <= 1'b0;
    end else if (word_done) begin
      issued <= 1'b0;
    end else if (matrix_rd_en) begin
      address <= address + 1'b1;
      issued  <= address == '1;
    end
  end

  assign matrix_rd_en   = state == SYNC_MULTIPLY && !issued;
  assign matrix_rd_bank = word_header.bank;
  assign matrix_rd_addr = address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid <= '0;
    end else begin
      mac_valid <= {mac_valid[MAC_STAGES-1:1], matrix_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    mac_address[1] <= address;
    for (int s = 2; s <= MAC_STAGES; s++) begin
      mac_address[s] <= mac_address[s-1];
    end
  end

  // elements and operands, matrix data arrives two cycles after the request
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      element[l] <= matrix_rd_data[l];
      for (int p = 0; p < PARTS; p++) begin
        operand[l][p] <= corr[column(mac_address[2][CHUNK_W-1:0], l)][p];
      end
    end
  end

  always_comb begin
    logic [MANT_BITS-1:0] magnitude;
    for (int l = 0; l < LANES; l++) begin
      exponent[l] = element[l][14:10] == 5'h1f ? 5'd0 : element[l][14:10];
      if (element[l][14:10] == 5'h1f) begin
        magnitude = '0;
      end else if (element[l][14:10] == 5'd0) begin
        magnitude = {1'b0, element[l][9:0]};
      end else begin
        magnitude = {1'b1, element[l][9:0]};
      end
      mantissa[l] = element[l][15] ? -(MANT_BITS + 1)'(magnitude) : (MANT_BITS + 1)'(magnitude);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < PARTS; p++) begin
        product[l][p] <= PRODUCT_W'(operand[l][p]) * PRODUCT_W'(mantissa[l]);
      end
      exponent_s3[l] <= exponent[l] == 5'd0 ? 5'd1 : exponent[l];
    end
  end

  // scale to CIR_FRAC fraction bits, truncating
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < PARTS; p++) begin
        if (exponent_s3[l] >= 5'(EXP_BIAS)) begin
          term[l][p] <= TERM_W'(product[l][p]) <<< (exponent_s3[l] - 5'(EXP_BIAS));
        end else begin
          term[l][p] <= TERM_W'(product[l][p]) >>> (5'(EXP_BIAS) - exponent_s3[l]);
        end
      end
    end
  end

  // lanes of one read, then the row
  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      logic signed [LANE_SUM_W-1:0] total;
      total = '0;
      for (int l = 0; l < LANES; l++) begin
        total = total + LANE_SUM_W'(term[l][p]);
      end
      lane_sum[p] <= total;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_valid[6]) begin
      for (int p = 0; p < PARTS; p++) begin
        sum[p] <= (mac_address[6][CHUNK_W-1:0] == '0 ? '0 : sum[p]) + SUM_BITS'(lane_sum[p]);
      end
    end
  end

  // row done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_row_ready <= 1'b0;
    end else begin
      product_row_ready <= mac_valid[MAC_STAGES] && mac_address[MAC_STAGES][CHUNK_W-1:0] == '1;
    end
  end

  always_ff @(posedge clk) begin
    product_row <= mac_address[MAC_STAGES][ADDR_W-1:CHUNK_W];
    for (int p = 0; p < PARTS; p++) begin
      product_value[p] <= clamp_tap(sum[p]);
    end
  end

  // tap store, with one read and one write a cycle and no step overlapping the next
  ok_ram_2p #(
      .DEPTH(CIR_TAPS),
      .WIDTH($bits(tap_word_t))
  ) u_taps (
      .clk(clk),
      .wr_en(store_wr_en),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data),
      .rd_en(store_rd_en),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data)
  );

  // a product row reads its tap in time for its sums, and writes A and P back as read
  assign level_rd_en = mac_valid[MAC_STAGES-READ_LATENCY+1]
      && mac_address[MAC_STAGES-READ_LATENCY+1][CHUNK_W-1:0] == '1;
  assign store_rd_en = level_rd_en || phase_rd_en || fetch_en;

  always_comb begin
    if (phase_rd_en) begin
      store_rd_addr = phase_rd_row;
    end else if (fetch_en) begin
      store_rd_addr = fetch_tap;
    end else begin
      store_rd_addr = mac_address[MAC_STAGES-READ_LATENCY+1][ADDR_W-1:CHUNK_W];
    end
  end

  always_comb begin
    store_wr_en = product_row_ready || row_ready || arrival;
    if (row_ready) begin
      store_wr_addr = row;
      store_wr_data.row = turned_packed;
      for (int p = 0; p < PARTS; p++) begin
        store_wr_data.average[p] = row_average[p];
        store_wr_data.sent[p] = row_sent[p];
      end
    end else if (arrival) begin
      store_wr_addr = arrival_tap;
      store_wr_data = store_rd_data;
      store_wr_data.sent = sent_changed;
    end else begin
      store_wr_addr = product_row;
      store_wr_data = store_rd_data;
      store_wr_data.row = product_packed;
    end
  end

  // each word is turned onto the phase of the level sent before it is averaged
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      product_packed[p] = product_value[p];
      row_value[p] = turned_packed[p];
    end
  end

  ok_chest_sync_phase #(
      .LANES(LANES)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .first_word(first_word),
      .row_valid(product_row_ready),
      .row(product_row),
      .row_value(product_packed),
      .sent_value(store_rd_data.sent),
      .stored_rd_en(phase_rd_en),
      .stored_rd_row(phase_rd_row),
      .stored_value(store_rd_data.row),
      .turned_valid(row_ready),
      .turned_row(row),
      .turned_value(turned_packed)
  );

  // the weight steps from 1 down to 2^-w over the warm-up, and the baseline follows the average
  // until the warm-up ends
  assign first_word = job_count == COUNT_W'(1);
  assign warm_up = job_count <= (COUNT_W'(1) << job_weight);

  always_comb begin
    step_shift = '0;
    for (int b = 1; b < COUNT_W; b++) begin
      if (job_count >= (COUNT_W'(1) << b)) begin
        step_shift = AVG_WEIGHT_W'(b);
      end
    end
    if (step_shift > job_weight) begin
      step_shift = job_weight;
    end
  end

  // A and P of a turned row, read with its h and held for the two turning stages
  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      average_held[p] <= store_rd_data.average[p];
      sent_held[p] <= store_rd_data.sent[p];
      average_turn[p] <= average_held[p];
      sent_turn[p] <= sent_held[p];
    end
  end

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      row_average[p] = first_word ? row_value[p] : blend(average_turn[p], row_value[p], step_shift);
      row_sent[p] = warm_up ? row_average[p] : sent_turn[p];
    end
  end

  // strength and change size of each averaged row, and the strongest of the word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_done_q  <= 1'b0;
      row_done_q2 <= 1'b0;
    end else begin
      row_done_q  <= row_ready;
      row_done_q2 <= row_done_q;
    end
  end

  always_ff @(posedge clk) begin
    row_q <= row;
    row_q2 <= row_q;
    average_q <= row_average;
    sent_written <= row_sent;
    row_strength <= strength(average_q);
    row_size <= distance(average_q, sent_written);
  end

  always_ff @(posedge clk) begin
    if (row_done_q2) begin
      tap_strength[row_q2] <= row_strength;
      tap_size[row_q2] <= row_size;
      if (row_q2 == '0 || row_strength > strongest) begin
        strongest <= row_strength;
      end
    end
  end

  // five fixed cycles after the last row: tracked set and threshold, then the tests, then tap 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_count <= '0;
    end else if (state == SYNC_DECIDE) begin
      decide_count <= decide_done ? '0 : decide_count + 1'b1;
    end
  end

  assign decide_done = state == SYNC_DECIDE && decide_count == DECIDE_W'(DECIDE_CYCLES - 1);

  // a tap is tracked from the first word in which it reaches an eighth of the strongest
  always_ff @(posedge clk) begin
    if (state == SYNC_DECIDE && decide_count == DECIDE_W'(2)) begin
      change_threshold <= threshold(strongest, job_change_shift);
      for (int r = 0; r < CIR_TAPS; r++) begin
        tracked[r] <= (!first_word && tracked[r]) ||
            ((STRENGTH_W + TRACK_SHIFT)'(tap_strength[r]) << TRACK_SHIFT) >=
            (STRENGTH_W + TRACK_SHIFT)'(strongest);
      end
    end
  end

  // the tracked taps are refreshed together once one of them has changed by 2^-c of the
  // strongest, because smaller changes on a static channel are the words' own estimation error,
  // and a channel that turns as a whole must keep its shape in the store
  always_comb begin
    for (int r = 0; r < CIR_TAPS; r++) begin
      moved[r] = tracked[r] && tap_size[r] >= CHANGE_W'(change_threshold);
    end
  end

  always_ff @(posedge clk) begin
    if (state == SYNC_DECIDE && decide_count == DECIDE_W'(3)) begin
      significant <= !warm_up && moved != '0 ? tracked : '0;
    end
  end

  assign product_last_row = product_row_ready && product_row == '1;
  assign last_row = row_ready && row == '1;

  // changes are fetched from decide cycle 2 on, tap 0 arrives as the set is known, and the level sent
  // is updated as the change arrives, because no later read of the word needs the old level
  assign fetch_room = (QUEUE_W + 1)'(queued) + (QUEUE_W + 1)'(fetch_valid[1])
      + (QUEUE_W + 1)'(fetch_valid[2]) < (QUEUE_W + 1)'(FETCH_DEPTH);
  assign fetch_en = !fetch_done && fetch_room && (state == SYNC_SEND ||
      state == SYNC_DECIDE && !first_word && decide_count >= DECIDE_W'(FETCH_FIRST));

  // cleared by the product, because the next word can be taken while this one is sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_tap  <= '0;
      fetch_done <= 1'b0;
    end else if (state == SYNC_MULTIPLY) begin
      fetch_tap  <= '0;
      fetch_done <= 1'b0;
    end else if (fetch_en) begin
      fetch_tap  <= fetch_tap + 1'b1;
      fetch_done <= fetch_tap == '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= '0;
    end else begin
      fetch_valid <= {fetch_valid[READ_LATENCY-1:1], fetch_en};
    end
  end

  always_ff @(posedge clk) begin
    fetch_row[1] <= fetch_tap;
    for (int s = 2; s <= READ_LATENCY; s++) begin
      fetch_row[s] <= fetch_row[s-1];
    end
  end

  assign arrival = fetch_valid[READ_LATENCY];
  assign arrival_tap = fetch_row[READ_LATENCY];

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      change[p] = significant[arrival_tap] ?
          round_delta(store_rd_data.average[p], store_rd_data.sent[p]) : '0;
      sent_changed[p] = tap_t'(store_rd_data.sent[p]) + (tap_t'($signed(change[p])) <<< CIR_FRAC);
    end
  end

  ok_fifo #(
      .WIDTH(PARTS * DERO_W),
      .DEPTH(FETCH_DEPTH)
  ) u_changes (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(arrival),
      .in_ready(queue_ready),
      .in_data(change),
      .out_valid(queue_valid),
      .out_ready(cir_valid && cir_ready),
      .out_data(change_head),
      .count(queued)
  );

  // the fetch keeps room for every change in flight, and a set is offered only after tap 0 arrived
  logic unused_queue;
  assign unused_queue = ^{queue_ready, queue_valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_tap <= '0;
    end else if (cir_valid && cir_ready) begin
      send_tap <= send_tap + 1'b1;
    end
  end

  assign cir_valid = state == SYNC_SEND;
  assign cir_header = '{
          burst_id: job_header.burst_id,
          bank: job_header.bank,
          job_type: JOB_SYNC_REFRESH,
          symbol: job_header.symbol,
          log2n: job_header.log2n,
          two_ant: job_header.two_ant,
          last: 1'b0,
          poison: job_header.poison,
          end_kind: END_DONE
      };
  assign cir_tap = send_tap;
  assign cir_last = send_tap == '1;

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      cir_value[a][0] = change_head[2*a];
      cir_value[a][1] = change_head[2*a+1];
    end
  end

endmodule
