module ok_framer_correction
  import ok_pkg::*;
#(
    parameter int REFERENCE_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic time_loop,

    input logic place,
    input logic [REFERENCE_W-1:0] place_slot,

    input logic word_valid,
    input logic [REFERENCE_W-1:0] word_slot,
    input logic word_found,
    input logic signed [7:0] word_shift,
    input logic word_final,

    input logic apply,
    input logic signed [1:0] loop_slip,
    output index_t step,
    output index_t expected,

    output logic signed [1:0] slip_applied,
    output logic report_valid,
    output logic report_found,
    output logic signed [7:0] report_shift
);

  // a word that lands within one sample of the loop's plan leaves the window to the loop
  localparam int HYSTERESIS = 2;

  index_t correction;
  index_t reference[2**REFERENCE_W];
  logic pending;
  logic pending_found;
  logic pending_moves;
  index_t target;
  index_t planned;
  index_t departure;
  logic take;

  always_ff @(posedge clk) begin
    if (place) begin
      reference[place_slot] <= correction;
    end
    if (word_valid) begin
      pending_found <= word_found;
      pending_moves <= word_found && word_shift != '0;
      target <= reference[word_slot] + index_t'(word_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending <= 1'b0;
    end else if (word_valid && !word_final) begin
      pending <= 1'b1;
    end else if (apply) begin
      pending <= 1'b0;
    end
  end

  // the word sets the correction it measured, replacing the loop slip of the same window
  // a found word with no shift is left out of the timing, like a word not found
  assign planned = correction + index_t'(loop_slip);
  assign departure = target - planned;
  assign take = pending && pending_moves && (!time_loop || $signed(
      departure
  ) >= HYSTERESIS || $signed(
      departure
  ) <= -HYSTERESIS);
  assign step = (take ? target : planned) - correction;

  // the plan end follows a found word from the moment its result is taken
  assign expected = pending && pending_moves ? target : correction;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      correction <= '0;
    end else if (apply) begin
      correction <= correction + step;
    end
  end

  // what was applied to the windows, for the status
  assign slip_applied = apply && !take ? loop_slip : '0;
  assign report_valid = (apply && pending) || (word_valid && word_final);
  assign report_found = (apply && pending && pending_found) || (word_valid && word_final && word_found);
  assign report_shift = apply && take ? 8'(step) : '0;

endmodule
