module ok_frontend
  import ok_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  sample_t              [  NANT-1:0] adc_sample,
    input  logic                 [  NANT-1:0] adc_valid,
    output logic                 [GAIN_W-1:0] gain_index,
    output logic                              gain_freeze,
           ok_cfg_if.reader                   cfg,
           ok_acq_if.frontend                 acq,
           ok_sample_if.source                live,
           ok_ring_rd_if.ring                 fft_ring,
           ok_ring_rd_if.ring                 corr_ring,
           ok_status_if.frontend              status
);

  localparam int SPACING_W = $clog2(CYCLES_PER_SAMPLE);
  localparam logic [SPACING_W-1:0] SPACING_DONE = SPACING_W'(CYCLES_PER_SAMPLE - 1);
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;

  logic [REPEAT_W-1:0] repeat_len;
  global_t settings;
  global_t raw_settings;
  global_t sample_settings;

  logic [NANT-1:0] strobe;
  sample_t [NANT-1:0] raw;
  logic strobe_busy;
  logic two_antennas;
  logic any_strobe;
  logic pair;
  logic [SPACING_W-1:0] spacing;
  logic accept;
  index_t next_index;

  logic input_valid;
  index_t input_index;
  sample_t [NANT-1:0] input_sample;
  logic input_frozen;
  index_t input_lag_one;
  index_t input_lag_two;

  logic error_valid;
  index_t error_index;
  logic error_frozen;
  logic error_clipped;
  index_t error_lag_one;
  index_t error_lag_two;

  logic clean_valid;
  index_t clean_index;
  sample_t [NANT-1:0] clean_sample;
  logic clean_frozen;
  logic clean_clipped;
  index_t clean_lag_one;
  index_t clean_lag_two;
  sample_t [NANT-1:0] lag_one;
  sample_t [NANT-1:0] lag_two;

  logic power_valid;
  logic power_frozen;
  logic power_clipped;
  logic [NANT-1:0][1:0][SQUARE_W-1:0] square;

  assign repeat_len = cfg.mode[cfg.active_bank].repeat_len;
  assign two_antennas = cfg.mode[cfg.active_bank].two_ant;
  assign settings = cfg.global_cfg;

  // input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe <= '0;
    end else begin
      strobe <= adc_valid;
    end
  end

  always_ff @(posedge clk) begin
    raw <= adc_sample;
    raw_settings <= settings;
    strobe_busy <= acq.busy;
  end

  // A sample is processed with the DC, AGC and clip settings of its strobe cycle. The next sample is
  // accepted no earlier than the cycle of this one's AGC step, so one copy covers the whole pipeline.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_settings <= settings;
    end else if (accept) begin
      sample_settings <= raw_settings;
    end
  end

  // pair check and spacing
  assign any_strobe = strobe[0] || (two_antennas && strobe[1]);
  assign pair = strobe[0] && (strobe[1] || !two_antennas);
  assign accept = pair && spacing == SPACING_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing <= SPACING_DONE;
      next_index <= '0;
      input_valid <= 1'b0;
      status.input_error <= 1'b0;
    end else begin
      if (accept) begin
        spacing <= '0;
        next_index <= next_index + 1'b1;
      end else if (spacing != SPACING_DONE) begin
        spacing <= spacing + 1'b1;
      end
      input_valid <= accept;
      status.input_error <= any_strobe && !accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      input_index <= next_index;
      input_sample[0] <= raw[0];
      input_sample[1] <= two_antennas ? raw[1] : '0;
      input_frozen <= strobe_busy;
      input_lag_one <= next_index - index_t'(repeat_len);
      input_lag_two <= next_index - (index_t'(repeat_len) << 1);
    end
  end

  // DC removal
  for (genvar antenna = 0; antenna < NANT; antenna++) begin : g_dc
    ok_frontend_dc u_dc_re (
        .clk(clk),
        .rst_n(rst_n),
        .sample_valid(input_valid),
        .sample(input_sample[antenna].re),
        .freeze(input_frozen),
        .enable(sample_settings.dc_enable),
        .shift(sample_settings.dc_shift),
        .result(clean_sample[antenna].re)
    );

    ok_frontend_dc u_dc_im (
        .clk(clk),
        .rst_n(rst_n),
        .sample_valid(input_valid),
        .sample(input_sample[antenna].im),
        .freeze(input_frozen),
        .enable(sample_settings.dc_enable),
        .shift(sample_settings.dc_shift),
        .result(clean_sample[antenna].im)
    );
  end

  // sideband through the DC stages
  function automatic logic clipped(sample_t value, logic [SAMPLE_W-2:0] level);
    logic signed [SAMPLE_W:0] limit;
    limit = (SAMPLE_W + 1)'(level);
    return (SAMPLE_W + 1)'(value.re) >= limit || (SAMPLE_W + 1)'(value.re) <= -limit
        || (SAMPLE_W + 1)'(value.im) >= limit || (SAMPLE_W + 1)'(value.im) <= -limit;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
      clean_valid <= 1'b0;
    end else begin
      error_valid <= input_valid;
      clean_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (input_valid) begin
      error_index <= input_index;
      error_frozen <= input_frozen;
      error_clipped <= clipped(
          input_sample[0], sample_settings.clip_level
      ) || clipped(
          input_sample[1], sample_settings.clip_level
      );
      error_lag_one <= input_lag_one;
      error_lag_two <= input_lag_two;
    end
    if (error_valid) begin
      clean_index   <= error_index;
      clean_frozen  <= error_frozen;
      clean_clipped <= error_clipped;
      clean_lag_one <= error_lag_one;
      clean_lag_two <= error_lag_two;
    end
  end

  // ring buffers and detector taps
  ok_frontend_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(clean_valid),
      .sample_index(clean_index),
      .sample(clean_sample),
      .lag_one_index(clean_lag_one),
      .lag_two_index(clean_lag_two),
      .lag_one(lag_one),
      .lag_two(lag_two),
      .fft_ring(fft_ring),
      .corr_ring(corr_ring)
  );

  // live stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live.valid <= 1'b0;
    end else begin
      live.valid <= clean_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (clean_valid) begin
      live.index   <= clean_index;
      live.current <= clean_sample;
      live.lag_one <= lag_one;
      live.lag_two <= lag_two;
    end
  end

  // power and gain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= clean_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (clean_valid) begin
      power_frozen  <= clean_frozen;
      power_clipped <= clean_clipped;
      for (int antenna = 0; antenna < NANT; antenna++) begin
        square[antenna][0] <= SQUARE_W'(clean_sample[antenna].re * clean_sample[antenna].re);
        square[antenna][1] <= SQUARE_W'(clean_sample[antenna].im * clean_sample[antenna].im);
      end
    end
  end

  ok_frontend_agc u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .tick(power_valid),
      .square(square),
      .clipped(power_clipped),
      .frozen(power_frozen),
      .settings(settings),
      .sample_settings(sample_settings),
      .gain(gain_index),
      .power(status.power),
      .clip_event(status.clip),
      .settling(acq.settling)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_freeze <= 1'b0;
    end else begin
      gain_freeze <= acq.busy;
    end
  end

  assign status.gain_index  = gain_index;
  assign status.gain_freeze = gain_freeze;

endmodule
