module ok_pilot_loop
  import ok_pkg::*;
#(
    parameter int ANGLE_W = 16,
    parameter int SLOPE_W = 20
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic freq_enable,
    input logic time_enable,
    input logic [3:0] freq_kp_shift,
    input logic [3:0] freq_ki_shift,
    input logic [3:0] time_kp_shift,
    input logic [3:0] time_ki_shift,
    input logic [LOG2N_W-1:0] log2n,
    input logic start,
    input logic reliable,
    input logic signed [ANGLE_W-1:0] cpe,
    input logic signed [SLOPE_W-1:0] slope,
    output logic update_valid,
    output logic signed [PHASE_W-1:0] update_step,
    output logic signed [1:0] update_slip,
    output logic signed [PHASE_W-1:0] freq
);

  localparam int PHASE_ACC_W = 32;
  localparam int INTEGRAL_W = 56;
  localparam int INTEGRAL_FRAC = 8;
  localparam int DELAY_W = 48;
  localparam int SAMPLE_FRAC = 24;
  localparam int ISSUED_W = 16;
  localparam int STEPS = 6;

  localparam logic signed [DELAY_W-1:0] HALF_SAMPLE = DELAY_W'(1) <<< (SAMPLE_FRAC - 1);

  logic [STEPS-1:0] step;
  logic use_freq;
  logic use_time;

  logic started;
  logic signed [ANGLE_W-1:0] reference;
  logic signed [ANGLE_W-1:0] phase_error;
  logic signed [PHASE_ACC_W-1:0] phase;
  logic signed [INTEGRAL_W-1:0] integral;
  logic signed [INTEGRAL_W-1:0] scaled;
  logic signed [PHASE_W-1:0] next_freq;

  logic signed [ISSUED_W-1:0] issued;
  logic signed [1:0] last_slip;
  logic signed [ISSUED_W-1:0] applied;
  logic signed [DELAY_W-1:0] measured;
  logic signed [DELAY_W-1:0] delay;
  logic signed [DELAY_W-1:0] rate;
  logic signed [DELAY_W-1:0] time_error;
  logic signed [DELAY_W-1:0] ahead;

  // one step per cycle after the post
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[STEPS-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      use_freq <= freq_enable && reliable;
      use_time <= time_enable && reliable;
    end
  end

  // frequency loop
  assign scaled = INTEGRAL_W'(phase) <<< (INTEGRAL_FRAC + 16 - int'(log2n));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reference <= '0;
      phase_error <= '0;
      phase <= '0;
      integral <= '0;
      next_freq <= '0;
      freq <= '0;
      update_step <= '0;
    end else begin
      if (step[0]) begin
        phase_error <= started ? cpe - reference : '0;
      end
      if (step[1] && use_freq) begin
        phase <= phase + PHASE_ACC_W'(phase_error);
        reference <= cpe;
      end
      if (step[2] && use_freq) begin
        integral <= integral + (scaled >>> freq_ki_shift);
      end
      if (step[3] && use_freq) begin
        next_freq <= PHASE_W'(integral >>> INTEGRAL_FRAC)
            + PHASE_W'((scaled >>> INTEGRAL_FRAC) >>> freq_kp_shift);
      end
      if (step[4]) begin
        update_step <= use_freq ? next_freq - freq : '0;
        if (use_freq) begin
          freq <= next_freq;
        end
      end
    end
  end

  // timing loop, against the window without slips
  assign applied = issued - ISSUED_W'(last_slip);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      measured <= '0;
      time_error <= '0;
      delay <= '0;
      rate <= '0;
      ahead <= '0;
      issued <= '0;
      last_slip <= '0;
      update_slip <= '0;
      started <= 1'b0;
    end else begin
      if (step[0]) begin
        measured <= -(DELAY_W'(slope) <<< log2n) + (DELAY_W'(applied) <<< SAMPLE_FRAC);
      end
      if (step[1] && use_time) begin
        time_error <= started ? measured - delay : '0;
        if (!started) begin
          delay <= measured;
        end
      end
      if (step[2] && use_time) begin
        rate <= rate + (time_error >>> time_ki_shift);
      end
      if (step[3] && use_time) begin
        delay <= delay + rate + (time_error >>> time_kp_shift);
      end
      if (step[4]) begin
        ahead <= delay + rate - (DELAY_W'(issued) <<< SAMPLE_FRAC);
      end
      if (step[5]) begin
        if (use_time && ahead > HALF_SAMPLE) begin
          update_slip <= 2'sd1;
          last_slip <= 2'sd1;
          issued <= issued + 1'b1;
        end else if (use_time && ahead < -HALF_SAMPLE) begin
          update_slip <= -2'sd1;
          last_slip <= -2'sd1;
          issued <= issued - 1'b1;
        end else begin
          update_slip <= '0;
          last_slip   <= '0;
        end
        if (use_freq || use_time) begin
          started <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= step[STEPS-1];
    end
  end

endmodule
