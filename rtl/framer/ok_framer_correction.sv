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
    input index_t position,
    output index_t corrected,
    output index_t expected,

    output logic signed [1:0] slip_applied,
    output logic report_valid,
    output logic report_found,
    output logic signed [7:0] report_shift
);

  localparam int SUM_SEGMENT_W = 8;

  index_t correction;
  index_t reference[2**REFERENCE_W];
  logic pending;
  logic pending_found;
  logic pending_moves;
  index_t target;
  index_t offset;
  logic take;
  logic far;
  logic taken_late;
  logic taken_early;
  logic dropped;
  logic signed [1:0] slip;

  // word target and its offset from the correction
  index_t word_reference;
  index_t shift_wide;
  index_t target_next;
  index_t offset_sum;
  index_t offset_carry;
  index_t offset_next;

  assign word_reference = reference[word_slot];
  assign shift_wide = index_t'(word_shift);

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_target (
      .a(word_reference),
      .b(shift_wide),
      .carry_in(1'b0),
      .sum(target_next)
  );

  // reference + shift - correction as one carry-save row and one carry-select sum
  assign offset_sum = word_reference ^ shift_wide ^ ~correction;
  assign offset_carry = {
    (word_reference[INDEX_W-2:0] & shift_wide[INDEX_W-2:0]) |
        (word_reference[INDEX_W-2:0] & ~correction[INDEX_W-2:0]) |
        (shift_wide[INDEX_W-2:0] & ~correction[INDEX_W-2:0]),
    1'b0
  };

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_offset (
      .a(offset_sum),
      .b(offset_carry),
      .carry_in(1'b1),
      .sum(offset_next)
  );

  always_ff @(posedge clk) begin
    if (place) begin
      reference[place_slot] <= correction;
    end
    if (word_valid) begin
      pending_found <= word_found;
      pending_moves <= word_found && word_shift != '0;
      target <= target_next;
      offset <= offset_next;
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

  // a slip that follows a taken word in its direction answers the move the word has already
  // corrected, so it is dropped
  assign dropped = taken_late && loop_slip == 2'sd1 || taken_early && loop_slip == -2'sd1;
  assign slip = dropped ? 2'sd0 : loop_slip;

  // the word sets the correction it measured, replacing the loop slip of the same window
  // a found word with no shift is left out of the timing, like a word not found
  // The word departs from the loop's plan by offset - slip, and a departure of one sample or less
  // is left to the loop. Only slips of -1, 0 and +1 are decoded, as the tracker never sends -2.
  always_comb begin
    case (slip)
      2'sd1:   far = !(offset == index_t'(0) || offset == index_t'(1) || offset == index_t'(2));
      -2'sd1:  far = !(offset == index_t'(-2) || offset == index_t'(-1) || offset == index_t'(0));
      default: far = !(offset == index_t'(-1) || offset == index_t'(0) || offset == index_t'(1));
    endcase
  end

  assign take = pending && pending_moves && (!time_loop || far);

  // the plan end follows a found word from the moment its result is taken
  assign expected = pending && pending_moves ? target : correction;

  // moved and slipped values, summed ahead of the decision
  index_t correction_up;
  index_t correction_down;
  index_t position_moved;
  index_t position_up;
  index_t position_down;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_correction_up (
      .a(correction),
      .b('0),
      .carry_in(1'b1),
      .sum(correction_up)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_correction_down (
      .a(correction),
      .b('1),
      .carry_in(1'b0),
      .sum(correction_down)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_position_moved (
      .a(position),
      .b(offset),
      .carry_in(1'b0),
      .sum(position_moved)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_position_up (
      .a(position),
      .b('0),
      .carry_in(1'b1),
      .sum(position_up)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_position_down (
      .a(position),
      .b('1),
      .carry_in(1'b0),
      .sum(position_down)
  );

  always_comb begin
    if (take) begin
      corrected = position_moved;
    end else if (slip == 2'sd1) begin
      corrected = position_up;
    end else if (slip == -2'sd1) begin
      corrected = position_down;
    end else begin
      corrected = position;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      correction  <= '0;
      taken_late  <= 1'b0;
      taken_early <= 1'b0;
    end else if (apply) begin
      if (take) begin
        correction <= target;
      end else if (slip == 2'sd1) begin
        correction <= correction_up;
      end else if (slip == -2'sd1) begin
        correction <= correction_down;
      end
      taken_late  <= take && !offset[INDEX_W-1] && offset != '0;
      taken_early <= take && offset[INDEX_W-1];
    end
  end

  // what was applied to the windows, for the status
  assign slip_applied = apply && !take ? slip : '0;
  assign report_valid = (apply && pending) || (word_valid && word_final);
  assign report_found = (apply && pending && pending_found) || (word_valid && word_final && word_found);
  assign report_shift = apply && take ? 8'(offset) : '0;

endmodule
