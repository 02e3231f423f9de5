module tb_fp16_from_fixed_case #(
    parameter int IN_W = 16
) (
    input  logic start,
    output logic done
);

  logic signed [IN_W-1:0] value;
  logic signed [     7:0] exponent;
  logic        [    15:0] y;

  ok_fp16_from_fixed #(
      .IN_W(IN_W)
  ) dut (
      .value   (value),
      .exponent(exponent),
      .y       (y)
  );

  initial begin
    int file;
    int count;
    logic [15:0] expected;
    done = 0;
    wait (start);
    file = $fopen($sformatf("from_fixed_%0d.hex", IN_W), "r");
    if (file == 0) $fatal(1, "FAIL fp16: no from_fixed_%0d.hex", IN_W);
    count = 0;
    while ($fscanf(
        file, "%h %h %h\n", value, exponent, expected
    ) == 3) begin
      #1;
      if (y !== expected) begin
        $fatal(1, "FAIL fp16 from_fixed %0d: %0d * 2^%0d gave %h, expected %h", IN_W, value,
               exponent, y, expected);
      end
      count++;
    end
    $fclose(file);
    if (count < 1000) $fatal(1, "FAIL fp16 from_fixed %0d: only %0d vectors", IN_W, count);
    $display("from_fixed %0d: %0d vectors", IN_W, count);
    done = 1;
  end

endmodule
