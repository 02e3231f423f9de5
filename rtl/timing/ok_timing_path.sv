module ok_timing_path
  import ok_pkg::*;
#(
    parameter int unsigned MAG_W = 31
) (
    input logic clk,
    input logic rst_n,
    input logic write,
    input logic [LOG2N_MAX-1:0] candidate,
    input logic [MAG_W-1:0] magnitude,
    input logic start,
    input logic [MAG_W-1:0] threshold,
    input logic [LOG2N_MAX-1:0] peak_candidate,
    input logic [GUARD_W-1:0] span,
    output logic done,
    output logic hit,
    output logic [LOG2N_MAX-1:0] first_candidate
);

  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BLOCK = 32;
  localparam int unsigned BLOCK_W = $clog2(BLOCK);
  localparam int unsigned BLOCKS = NMAX / BLOCK;
  localparam int unsigned BLOCK_INDEX_W = $clog2(BLOCKS);
  localparam int unsigned WORDS = NMAX / LANES;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned BEAT_W = BLOCK_W - LANE_W;
  localparam int unsigned READS = 2 * BLOCK / LANES;
  localparam int unsigned RAM_LATENCY = 2;
  localparam int unsigned STEP_W = $clog2(READS + RAM_LATENCY + 2);
  localparam int unsigned LAST_STEP = READS + RAM_LATENCY;

  typedef logic [LOG2N_MAX-1:0] candidate_t;
  typedef logic [BLOCK_INDEX_W-1:0] block_t;

  // write side: eight magnitudes per word, one maximum per block after block 0
  logic [LANES-2:0][MAG_W-1:0] staging;
  logic [MAG_W-1:0] running_max;
  logic [MAG_W-1:0] block_max_next;
  logic [BLOCKS-1:1][MAG_W-1:0] block_max;
  logic [LANE_W-1:0] lane;
  logic [BLOCK_W-1:0] position;
  logic word_write;

  assign lane = candidate[LANE_W-1:0];
  assign position = candidate[BLOCK_W-1:0];
  assign word_write = write && lane == LANE_W'(LANES - 1);
  assign block_max_next = position == '0 || magnitude > running_max ? magnitude : running_max;

  always_ff @(posedge clk) begin
    if (write) begin
      running_max <= block_max_next;
      if (lane != LANE_W'(LANES - 1)) begin
        staging[lane] <= magnitude;
      end
      if (position == BLOCK_W'(BLOCK - 1) && candidate[LOG2N_MAX-1:BLOCK_W] != '0) begin
        block_max[candidate[LOG2N_MAX-1:BLOCK_W]] <= block_max_next;
      end
    end
  end

  // search settings
  logic running;
  logic [STEP_W-1:0] step;
  logic [MAG_W-1:0] limit;
  candidate_t span_start;
  candidate_t peak;
  block_t first_block;
  block_t peak_block;
  block_t hit_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
      done <= 1'b0;
    end else begin
      done <= running && step == STEP_W'(LAST_STEP);
      if (start) begin
        running <= 1'b1;
        step <= '0;
      end else if (running) begin
        step <= step + 1'b1;
        if (step == STEP_W'(LAST_STEP)) begin
          running <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      limit <= threshold;
      peak <= peak_candidate;
      span_start <= {1'b0, peak_candidate} > (LOG2N_MAX + 1)'(span) ?
          peak_candidate - candidate_t'(span) : '0;
    end
  end

  assign first_block = span_start[LOG2N_MAX-1:BLOCK_W];
  assign peak_block  = peak[LOG2N_MAX-1:BLOCK_W];

  // first block after the span's own block that holds a candidate at the limit
  logic [BLOCKS-1:0] block_hits;
  block_t block_choice;

  // block 0 never lies after the span's own block
  assign block_hits[0] = 1'b0;

  for (genvar b = 1; b < BLOCKS; b++) begin : g_block
    assign block_hits[b] = block_t'(b) > first_block && block_t'(b) <= peak_block &&
        block_max[b] >= limit;
  end

  // the hits are registered before the encoder, which is a tree of groups of eight
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = BLOCKS / GROUP;

  logic [BLOCKS-1:0] block_hits_held;
  logic [GROUPS-1:0] group_hits;
  logic [GROUPS-1:0][GROUP_W-1:0] group_choice;

  always_ff @(posedge clk) begin
    if (running && step == '0) begin
      block_hits_held <= block_hits;
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_hits[g] = block_hits_held[g*GROUP+:GROUP] != '0;

    always_comb begin
      group_choice[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (block_hits_held[g*GROUP+i]) begin
          group_choice[g] = GROUP_W'(i);
        end
      end
    end
  end

  always_comb begin
    block_choice = first_block;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_hits[g]) begin
        block_choice = {(BLOCK_INDEX_W - GROUP_W)'(g), group_choice[g]};
      end
    end
  end

  // the chosen block is first read at step READS / 2
  always_ff @(posedge clk) begin
    if (running && step == STEP_W'(1)) begin
      hit_block <= block_choice;
    end
  end

  // four reads of the span's first block, then four of the chosen block
  logic read;
  logic [WORD_W-1:0] read_word;
  logic [RAM_LATENCY-1:0][WORD_W-1:0] pending_word;
  logic [RAM_LATENCY-1:0] pending;
  logic [LANES-1:0][MAG_W-1:0] words;

  assign read = running && step < STEP_W'(READS);
  assign read_word = step < STEP_W'(READS / 2) ?
      {first_block, step[BEAT_W-1:0]} : {hit_block, step[BEAT_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= {pending[RAM_LATENCY-2:0], read};
    end
  end

  always_ff @(posedge clk) begin
    pending_word <= {pending_word[RAM_LATENCY-2:0], read_word};
  end

  ok_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(LANES * MAG_W)
  ) u_magnitudes (
      .clk  (clk),
      .en   (word_write || read),
      .we   (word_write),
      .addr (word_write ? candidate[LOG2N_MAX-1:LANE_W] : read_word),
      .wdata({magnitude, staging}),
      .rdata(words)
  );

  // lane compare and priority encoder on each word read
  logic [LANES-1:0] lane_hits;
  logic [LANE_W-1:0] lane_choice;
  candidate_t word_base;

  assign word_base = {pending_word[RAM_LATENCY-1], LANE_W'(0)};

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    candidate_t lane_candidate;
    assign lane_candidate = word_base | candidate_t'(l);
    assign lane_hits[l] = words[l] >= limit && lane_candidate >= span_start &&
        lane_candidate <= peak;
  end

  // lane hits are registered before the encoder
  logic compared;
  logic [LANES-1:0] lane_hits_held;
  candidate_t word_base_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compared <= 1'b0;
    end else begin
      compared <= pending[RAM_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    lane_hits_held <= lane_hits;
    word_base_held <= word_base;
  end

  always_comb begin
    lane_choice = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_hits_held[l]) begin
        lane_choice = LANE_W'(l);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      hit <= 1'b0;
      first_candidate <= peak_candidate;
    end else if (compared && !hit && lane_hits_held != '0) begin
      hit <= 1'b1;
      first_candidate <= word_base_held | candidate_t'(lane_choice);
    end
  end

endmodule
