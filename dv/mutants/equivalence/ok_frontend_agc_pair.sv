module ok_frontend_agc_pair
  import ok_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    tick,
    input logic    [NANT-1:0][1:0][2*SAMPLE_W-2:0] square,
    input logic                                    clipped,
    input logic                                    frozen,
    input global_t                                 settings,
    input global_t                                 sample_settings
);

  logic [GAIN_W-1:0] gold_gain;
  logic [GAIN_W-1:0] gate_gain;
  logic [NANT-1:0][15:0] gold_power;
  logic [NANT-1:0][15:0] gate_power;
  logic gold_clip_event;
  logic gate_clip_event;
  logic gold_settling;
  logic gate_settling;
  logic started = 1'b0;
  logic [1:0] age = 2'd0;
  logic [1:0] gap = 2'd0;

  ok_frontend_agc u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .square(square),
      .clipped(clipped),
      .frozen(frozen),
      .settings(settings),
      .sample_settings(sample_settings),
      .gain(gold_gain),
      .power(gold_power),
      .clip_event(gold_clip_event),
      .settling(gold_settling)
  );

  ok_frontend_agc_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .square(square),
      .clipped(clipped),
      .frozen(frozen),
      .settings(settings),
      .sample_settings(sample_settings),
      .gain(gate_gain),
      .power(gate_power),
      .clip_event(gate_clip_event),
      .settling(gate_settling)
  );

  // reset first, then ticks at least CYCLES_PER_SAMPLE apart as accepted pairs are
  always_ff @(posedge clk) begin
    started <= 1'b1;
    age <= age == 2'd3 ? age : age + 2'd1;
    gap <= tick ? 2'd0 : (gap == 2'd3 ? gap : gap + 2'd1);
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (tick) assume (gap == 2'(CYCLES_PER_SAMPLE - 1));
  end

  // outputs
  always_comb begin
    if (started) begin
      assert (gold_gain == gate_gain);
      assert (gold_power == gate_power);
      assert (gold_clip_event == gate_clip_event);
      assert (gold_settling == gate_settling);
    end
  end

  // Induction needs the state that the two copies share. The block registers are compared only
  // while a block waits to be read, because the mutant loads them earlier.
  always_comb begin
    if (started) begin
      assert (u_gold.count == u_gate.count);
      assert (u_gold.sum == u_gate.sum);
      assert (u_gold.clips == u_gate.clips);
      assert (u_gold.clean == u_gate.clean);
      assert (u_gold.block_valid == u_gate.block_valid);
      assert (u_gold.decide_valid == u_gate.decide_valid);
      assert (u_gold.settle == u_gate.settle);
      assert (u_gold.unsettled == u_gate.unsettled);
      assert (!u_gold.block_valid || u_gold.count == '0);
      if (u_gold.block_valid) begin
        assert (u_gold.block_sum == u_gate.block_sum);
        assert (u_gold.block_shift == u_gate.block_shift);
        assert (u_gold.block_clean == u_gate.block_clean);
        assert (u_gold.block_clip == u_gate.block_clip);
      end
      if (u_gold.decide_valid) begin
        assert (u_gold.decide_clean == u_gate.decide_clean);
        assert (u_gold.decide_clip == u_gate.decide_clip);
      end
    end
    if (age >= 2'd2) assert (u_gold.step_db == u_gate.step_db);
    if (age == 2'd3 && u_gold.decide_valid && gap >= 2'd2) begin
      assert (u_gold.proposal == u_gate.proposal);
    end
  end

endmodule
