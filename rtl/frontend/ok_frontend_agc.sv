module ok_frontend_agc
  import ok_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       tick,
    input  logic    [  NANT-1:0][ 1:0][2*SAMPLE_W-2:0] square,
    input  logic                                       clipped,
    input  logic                                       frozen,
    // only some fields of each settings copy are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_t                                    settings,
    input  global_t                                    sample_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [GAIN_W-1:0]                       gain,
    output logic    [  NANT-1:0][15:0]                 power,
    output logic                                       clip_event,
    output logic                                       settling
);

  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int BLOCK_LOG2_MIN = 2;
  localparam int BLOCK_LOG2_MAX = 15;
  localparam int SUM_W = SQUARE_W + 1 + BLOCK_LOG2_MAX;
  localparam int COUNT_W = BLOCK_LOG2_MAX;
  localparam int CLIPS_W = 4;
  localparam int LEVEL_W = 16;
  localparam int DIFF_W = LEVEL_W + 1;
  localparam int LEVEL_FRAC = 9;
  localparam int STEP_W = DIFF_W - LEVEL_FRAC + 1;
  localparam int GAIN_SUM_W = GAIN_W + 3;
  localparam logic signed [DIFF_W:0] HALF_DB = (DIFF_W + 1)'(1 << (LEVEL_FRAC - 1));

  logic [3:0] block_log2;
  logic [COUNT_W-1:0] block_last;
  logic [COUNT_W-1:0] count;
  logic block_end;
  logic [NANT-1:0][SUM_W-1:0] sum;
  logic [NANT-1:0][SUM_W-1:0] sum_next;
  logic [CLIPS_W-1:0] clips;
  logic [CLIPS_W-1:0] clips_next;
  logic [11:0] settle;
  logic clean;
  logic dirty;

  logic [NANT-1:0][SUM_W-1:0] block_sum;
  logic [3:0] block_shift;
  logic block_valid;
  logic block_clean;
  logic block_clip;
  logic [NANT-1:0][LEVEL_W-1:0] level;

  logic decide_valid;
  logic decide_clean;
  logic decide_clip;
  logic [LEVEL_W-1:0] loudest;
  logic signed [DIFF_W:0] rounded_diff;
  logic signed [STEP_W-1:0] step_db;
  logic [STEP_W-1:0] step_magnitude;
  logic [STEP_W-1:0] deadband;
  logic signed [GAIN_SUM_W-1:0] step;
  logic signed [GAIN_SUM_W-1:0] wanted;
  logic signed [GAIN_SUM_W-1:0] gain_max;
  logic signed [GAIN_SUM_W-1:0] gain_min;
  logic [GAIN_W-1:0] proposal;
  logic apply;
  logic unsettled;

  // block bookkeeping
  assign block_log2 = sample_settings.power_log2 < 4'(BLOCK_LOG2_MIN) ? 4'(BLOCK_LOG2_MIN)
                                                              : sample_settings.power_log2;
  assign block_last = COUNT_W'((17'(1) << block_log2) - 17'(1));
  assign block_end = count >= block_last;
  assign dirty = settle != '0;
  assign clips_next = clipped && clips != '1 ? clips + 1'b1 : clips;

  always_comb begin
    for (int antenna = 0; antenna < NANT; antenna++) begin
      sum_next[antenna] = sum[antenna] + SUM_W'(square[antenna][0]) + SUM_W'(square[antenna][1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      sum <= '0;
      clips <= '0;
      clean <= 1'b1;
      block_valid <= 1'b0;
    end else if (tick) begin
      block_valid <= block_end;
      if (block_end) begin
        count <= '0;
        sum   <= '0;
        clips <= '0;
        clean <= 1'b1;
      end else begin
        count <= count + 1'b1;
        sum   <= sum_next;
        clips <= clips_next;
        clean <= clean && !dirty;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tick && block_end) begin
      block_sum   <= sum_next;
      block_shift <= block_log2;
      block_clean <= clean && !dirty;
      block_clip  <= sample_settings.clip_count != '0 && clips_next >= sample_settings.clip_count;
    end
  end

  // power in dB, settles three cycles after the block sum
  for (genvar antenna = 0; antenna < NANT; antenna++) begin : g_level
    ok_frontend_power #(
        .SUM_W(SUM_W)
    ) u_power (
        .clk(clk),
        .block_sum(block_sum[antenna]),
        .block_shift(block_shift),
        .level(level[antenna])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
      power <= '0;
    end else if (tick) begin
      decide_valid <= block_valid;
      if (block_valid) begin
        power <= level;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tick && block_valid) begin
      decide_clean <= block_clean;
      decide_clip  <= block_clip;
    end
  end

  // gain decision, settles two cycles after the power update
  assign loudest = power[0] > power[NANT-1] ? power[0] : power[NANT-1];
  assign rounded_diff = (DIFF_W + 1)'(sample_settings.agc_target) - (DIFF_W + 1)'(loudest) + HALF_DB;

  always_ff @(posedge clk) begin
    step_db <= STEP_W'(rounded_diff >>> LEVEL_FRAC);
  end

  assign step_magnitude = step_db < 0 ? -step_db : step_db;

  // A settled loop holds its gain over a wider band, so a level near the inner edge that moves with
  // the noise does not step again and restart the detector's rise count.
  assign deadband = unsettled ? STEP_W'(sample_settings.agc_deadband)
                              : STEP_W'(sample_settings.agc_deadband) + STEP_W'(sample_settings.agc_hysteresis);

  // limits widened as signed numbers, to keep a sum below zero under GAIN_MIN
  assign gain_max = $signed(GAIN_SUM_W'(sample_settings.gain_max));
  assign gain_min = $signed(GAIN_SUM_W'(sample_settings.gain_min));

  always_comb begin
    if (decide_clip) begin
      step = -GAIN_SUM_W'(sample_settings.clip_step);
    end else if (!decide_clean || step_magnitude <= deadband) begin
      step = '0;
    end else if (step_magnitude > STEP_W'(sample_settings.agc_step_max)) begin
      step = step_db < 0 ? -GAIN_SUM_W'(sample_settings.agc_step_max) : GAIN_SUM_W'(sample_settings.agc_step_max);
    end else begin
      step = GAIN_SUM_W'(step_db);
    end
    wanted = GAIN_SUM_W'(gain) + step;
    if (wanted > gain_max) begin
      wanted = gain_max;
    end
    if (wanted < gain_min) begin
      wanted = gain_min;
    end
  end

  always_ff @(posedge clk) begin
    proposal <= wanted[GAIN_W-1:0];
  end

  // gain and settling
  assign apply = tick && decide_valid && !frozen && sample_settings.agc_enable;

  // while the loop is off the gain follows GAIN_INIT as written, also between samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain   <= settings.gain_init;
      settle <= settings.agc_settle;
    end else begin
      if (!settings.agc_enable) begin
        gain <= settings.gain_init;
      end else if (apply) begin
        gain <= proposal;
      end
      if (apply && proposal != gain) begin
        settle <= sample_settings.agc_settle;
      end else if (tick && dirty) begin
        settle <= settle - 1'b1;
      end
    end
  end

  // Settling clears only on a decision of a clean block that keeps the gain. It is held set while
  // the loop is off, so enabling the loop has to earn it again.
  always_ff @(posedge clk) begin
    if (!rst_n || !sample_settings.agc_enable) begin
      unsettled <= 1'b1;
    end else if (apply) begin
      unsettled <= proposal != gain || !decide_clean;
    end
  end

  assign settling = sample_settings.agc_enable && unsettled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_event <= 1'b0;
    end else begin
      clip_event <= tick && clipped;
    end
  end

endmodule
