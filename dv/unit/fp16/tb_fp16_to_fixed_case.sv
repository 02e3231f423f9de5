module tb_fp16_to_fixed_case #(
    parameter int OUT_W = 16,
    parameter int FRAC  = 8
) (
    input  logic start,
    output logic done
);

  logic        [     15:0] a;
  logic signed [OUT_W-1:0] y;

  ok_fp16_to_fixed #(
      .OUT_W(OUT_W),
      .FRAC (FRAC)
  ) dut (
      .a(a),
      .y(y)
  );

  initial begin
    int file;
    int count;
    logic [OUT_W-1:0] expected;
    done = 0;
    wait (start);
    file = $fopen($sformatf("to_fixed_%0d_%0d.hex", OUT_W, FRAC), "r");
    if (file == 0) $fatal(1, "FAIL fp16: no to_fixed_%0d_%0d.hex", OUT_W, FRAC);
    count = 0;
    while ($fscanf(
        file, "%h %h\n", a, expected
    ) == 2) begin
      #1;
      if (y !== expected) begin
        $fatal(1, "FAIL fp16 to_fixed %0d/%0d: %h gave %h, expected %h", OUT_W, FRAC, a, y,
               expected);
      end
      count++;
    end
    $fclose(file);
    if (count != 65536) $fatal(1, "FAIL fp16 to_fixed %0d/%0d: %0d vectors", OUT_W, FRAC, count);
    $display("to_fixed %0d/%0d: %0d vectors", OUT_W, FRAC, count);
    done = 1;
  end

endmodule
