module ok_framer_distance
  import ok_pkg::*;
#(
    parameter int OFFSET = 0
) (
    input  index_t minuend,
    input  index_t subtrahend,
    input  index_t addend,
    output index_t distance
);

  localparam int SEGMENT_W = 8;

  // the +1 of the negated subtrahend rides on the constant
  localparam index_t CONSTANT = index_t'(OFFSET + 1);

  index_t negated;
  index_t first_sum;
  index_t first_carry;
  index_t second_sum;
  index_t second_carry;

  // minuend - subtrahend + addend + OFFSET in two carry-save rows and one carry-select sum
  assign negated = ~subtrahend;
  assign first_sum = minuend ^ negated ^ addend;
  assign first_carry = ((minuend & negated) | (minuend & addend) | (negated & addend)) << 1;
  assign second_sum = first_sum ^ first_carry ^ CONSTANT;
  assign second_carry = ((first_sum & first_carry) | (first_sum & CONSTANT) |
                         (first_carry & CONSTANT)) << 1;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_sum (
      .a(second_sum),
      .b(second_carry),
      .carry_in(1'b0),
      .sum(distance)
  );

endmodule
