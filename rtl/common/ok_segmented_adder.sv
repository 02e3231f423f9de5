module ok_segmented_adder
  import ok_fp16_pkg::*;
#(
    parameter int WIDTH = 16,
    parameter int SEGMENT_W = 8
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int SEGMENTS = (WIDTH + SEGMENT_W - 1) / SEGMENT_W;

  logic [SEGMENTS:0] carry;

  assign carry[0] = carry_in;

  // each segment is summed for both carries, and its carry in only selects
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int LOW = segment * SEGMENT_W;
    localparam int BITS = WIDTH - LOW < SEGMENT_W ? WIDTH - LOW : SEGMENT_W;

    logic [BITS:0] without_carry;
    logic [BITS-1:0] with_carry;
    // kept as its own net, so that synthesis does not fold the carry into the AND tree
    (* keep *) logic propagate;

    assign without_carry = {1'b0, a[LOW+:BITS]} + {1'b0, b[LOW+:BITS]};
    assign with_carry = without_carry[BITS-1:0] ^ BITS'(below_all(
        PREFIX_W'(without_carry[BITS-1:0])
    ));
    assign propagate = &(a[LOW+:BITS] ^ b[LOW+:BITS]);
    assign sum[LOW+:BITS] = carry[segment] ? with_carry : without_carry[BITS-1:0];
    assign carry[segment+1] = without_carry[BITS] || (propagate && carry[segment]);
  end

  // the carry out is not needed by any user
  logic unused_carry;
  assign unused_carry = carry[SEGMENTS];

endmodule
