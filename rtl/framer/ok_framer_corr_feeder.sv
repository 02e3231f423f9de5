module ok_framer_corr_feeder
  import ok_pkg::*;
#(
    parameter int SUM_W = 40
) (
    input logic clk,
    input logic rst_n,

    input logic cmd_valid,
    output logic cmd_ready,
    input logic cmd_fine,
    input job_header_t cmd_header,
    input index_t cmd_start,
    input logic [RING_COUNT_W-1:0] cmd_count,
    input logic [PHASE_W-1:0] cmd_phase,
    input logic signed [PHASE_W-1:0] cmd_freq,

    output logic done,
    output logic done_poison,
    output logic signed [SUM_W-1:0] lag_re,
    output logic signed [SUM_W-1:0] lag_im,

    ok_ring_rd_if.reader ring,
    ok_corr_if.source corr
);

  localparam int CHUNK = 32;
  localparam int CHUNK_W = $clog2(CHUNK);
  localparam int START_SLACK = 64;
  localparam int LENGTH_W = LOG2N_MAX + 2;
  localparam int PRODUCT_W = 2 * SAMPLE_W + 1;
  localparam int CMUL_LATENCY = 3;

  typedef enum logic [3:0] {
    IDLE,
    PREPARE,
    SEARCH_REQUEST,
    SEARCH_WAIT,
    CHUNK_WAIT,
    EARLY_REQUEST,
    EARLY_WAIT,
    LATE_REQUEST,
    LATE_WAIT,
    FINISH
  } state_e;

  typedef struct packed {
    index_t index;
    logic   first;
    logic   last;
    logic   overwritten;
  } tag_t;

  state_e state;
  job_header_t header;
  index_t start;
  logic [RING_COUNT_W-1:0] count;
  logic [PHASE_W-1:0] phase;
  logic signed [PHASE_W-1:0] freq;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] offset;
  index_t reads;
  index_t limit;
  index_t chunk_start;
  index_t chunk_end;
  index_t chunk_limit;
  index_t late_start;
  logic fine;
  logic [NANT-1:0] antennas;
  logic request;
  logic poison;
  logic restart;
  logic start_unsafe;
  logic [CMUL_LATENCY+2:0] finish_delay;

  assign length = LENGTH_W'(1) << header.log2n;
  assign antennas = header.two_ant ? 2'b11 : 2'b01;
  assign request = ring.req_valid && ring.req_ready;
  assign cmd_ready = state == IDLE;

  // a search or sync word is checked over its whole read time, the fine pass chunk by chunk
  assign reads = index_t'(count);

  always_ff @(posedge clk) begin
    if (state == PREPARE) begin
      limit <= start + index_t'(RING_SPAN) - ((reads + index_t'(START_SLACK)) >> 2);
    end
    chunk_limit <= chunk_start + index_t'(RING_SPAN) - index_t'((2 * CHUNK + START_SLACK) / 4);
    late_start  <= chunk_start + index_t'(length);
  end

  assign start_unsafe = $signed(ring.wr_index - (state == EARLY_REQUEST ? chunk_limit : limit)) > 0;

  always_comb begin
    ring.req_valid = 1'b0;
    ring.req_start = start;
    ring.req_count = RING_COUNT_W'(CHUNK);
    ring.req_antennas = antennas;
    case (state)
      SEARCH_REQUEST: begin
        ring.req_valid = 1'b1;
        ring.req_count = count;
      end
      EARLY_REQUEST: begin
        ring.req_valid = 1'b1;
        ring.req_start = chunk_start;
      end
      LATE_REQUEST: begin
        ring.req_valid = 1'b1;
        ring.req_start = late_start;
      end
      default: begin
      end
    endcase
  end

  // pass sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= IDLE;
      offset <= '0;
    end else begin
      case (state)
        IDLE: begin
          offset <= '0;
          if (cmd_valid) begin
            state <= PREPARE;
          end
        end
        PREPARE: begin
          state <= fine ? CHUNK_WAIT : SEARCH_REQUEST;
        end
        SEARCH_REQUEST: begin
          if (request) begin
            state <= SEARCH_WAIT;
          end
        end
        SEARCH_WAIT: begin
          if (ring.rsp_valid && ring.rsp_last) begin
            state <= FINISH;
          end
        end
        CHUNK_WAIT: begin
          if ($signed(ring.wr_index - chunk_end) >= 0) begin
            state <= EARLY_REQUEST;
          end
        end
        EARLY_REQUEST: begin
          if (request) begin
            state <= EARLY_WAIT;
          end
        end
        EARLY_WAIT: begin
          if (ring.rsp_valid && ring.rsp_last) begin
            state <= LATE_REQUEST;
          end
        end
        LATE_REQUEST: begin
          if (request) begin
            state <= LATE_WAIT;
          end
        end
        LATE_WAIT: begin
          if (ring.rsp_valid && ring.rsp_last) begin
            offset <= offset + LENGTH_W'(CHUNK);
            state  <= offset + LENGTH_W'(CHUNK) == length ? FINISH : CHUNK_WAIT;
          end
        end
        FINISH: begin
          if (finish_delay[CMUL_LATENCY+2]) begin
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
      chunk_start <= cmd_start;
      chunk_end   <= cmd_start + (index_t'(1) << cmd_header.log2n) + index_t'(CHUNK);
    end else if (state == LATE_WAIT && ring.rsp_valid && ring.rsp_last) begin
      chunk_start <= chunk_start + index_t'(CHUNK);
      chunk_end   <= chunk_end + index_t'(CHUNK);
    end
    if (state == IDLE && cmd_valid) begin
      fine   <= cmd_fine;
      header <= cmd_header;
      start  <= cmd_start;
      count  <= cmd_count;
      phase  <= cmd_phase;
      freq   <= cmd_freq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_delay <= '0;
    end else begin
      finish_delay <= {finish_delay[CMUL_LATENCY+1:0], state == FINISH && finish_delay == '0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison  <= 1'b0;
      restart <= 1'b0;
    end else begin
      if (state == IDLE) begin
        poison <= 1'b0;
      end else if ((request && state == SEARCH_REQUEST && start_unsafe) ||
                   (request && state == EARLY_REQUEST && start_unsafe) ||
                   (ring.rsp_valid && ring.rsp_overwritten)) begin
        poison <= 1'b1;
      end
      if (request) begin
        restart <= 1'b1;
      end else if (ring.rsp_valid) begin
        restart <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      done_poison <= 1'b0;
    end else begin
      done <= state == FINISH && finish_delay[CMUL_LATENCY+2];
      done_poison <= poison;
    end
  end

  // search: derotated samples to the correlator
  logic search_valid;
  tag_t search_tag;
  logic rotated_valid;
  dero_t [NANT-1:0] rotated_sample;
  tag_t rotated_tag;

  assign search_valid = ring.rsp_valid && state == SEARCH_WAIT;
  assign search_tag = '{
          index: ring.rsp_index,
          first: restart,
          last: ring.rsp_last,
          overwritten: ring.rsp_overwritten || poison
      };

  ok_framer_derotator #(
      .LANES(NANT),
      .TAG_W($bits(tag_t))
  ) u_derotator (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(search_valid),
      .in_restart(restart),
      .in_phase(phase),
      .in_freq(freq),
      .in_sample(ring.rsp_sample),
      .in_tag(search_tag),
      .out_valid(rotated_valid),
      .out_sample(rotated_sample),
      .out_tag(rotated_tag)
  );

  logic search_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_poison <= 1'b0;
    end else if (rotated_valid) begin
      search_poison <= (search_poison && !rotated_tag.first) || rotated_tag.overwritten;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr.valid <= 1'b0;
    end else begin
      corr.valid <= rotated_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      corr.header <= header;
      corr.header.poison <= (search_poison && !rotated_tag.first) || rotated_tag.overwritten;
      corr.index <= rotated_tag.index;
      corr.sample <= header.two_ant ? rotated_sample : {DERO_W'(0), DERO_W'(0), rotated_sample[0]};
      corr.first <= rotated_tag.first;
      corr.last <= rotated_tag.last;
      corr.poison <= (search_poison && !rotated_tag.first) || rotated_tag.overwritten;
    end
  end

  // fine pass: copy 1 chunk held raw, copy 2 multiplied against it
  sample_t [NANT-1:0] early[CHUNK];
  logic [CHUNK_W-1:0] slot;
  logic late_valid;
  logic [CMUL_LATENCY-1:0] product_valid;
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_re;
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_im;

  assign late_valid = ring.rsp_valid && state == LATE_WAIT;

  always_ff @(posedge clk) begin
    if (request) begin
      slot <= '0;
    end else if (ring.rsp_valid) begin
      slot <= slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ring.rsp_valid && state == EARLY_WAIT) begin
      early[slot] <= ring.rsp_sample;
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
        .a_re(ring.rsp_sample[a].re),
        .a_im(ring.rsp_sample[a].im),
        .b_re(early[slot][a].re),
        .b_im(early[slot][a].im),
        .p_re(product_re[a]),
        .p_im(product_im[a])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= '0;
    end else begin
      product_valid <= {product_valid[CMUL_LATENCY-2:0], late_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (state == IDLE) begin
      lag_re <= '0;
      lag_im <= '0;
    end else if (product_valid[CMUL_LATENCY-1]) begin
      lag_re <= lag_re + SUM_W'($signed(
          product_re[0]
      )) + (header.two_ant ? SUM_W'($signed(
          product_re[1]
      )) : '0);
      lag_im <= lag_im + SUM_W'($signed(
          product_im[0]
      )) + (header.two_ant ? SUM_W'($signed(
          product_im[1]
      )) : '0);
    end
  end

endmodule
