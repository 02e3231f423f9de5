module tb_fp16_from_fixed_case #(
    parameter int IN_W = 16,
    parameter int LATENCY = 5,
    parameter int ENABLE_PERCENT = 75
) (
    input  logic clk,
    output logic done
);

  logic                   en;
  logic signed [IN_W-1:0] value;
  logic signed [     7:0] exponent;
  logic        [    15:0] y;

  ok_fp16_from_fixed_pipe #(
      .IN_W(IN_W)
  ) dut (
      .clk(clk),
      .en(en),
      .value(value),
      .exponent(exponent),
      .y(y)
  );

  initial begin
    int file;
    logic [IN_W-1:0] value_list[$];
    logic [7:0] exponent_list[$];
    logic [15:0] expected_list[$];
    int in_flight[$];
    logic [IN_W-1:0] v;
    logic [7:0] e;
    logic [15:0] w;
    logic [15:0] held;
    int index;
    int next;
    int checked;
    bit enabled;
    done = 1'b0;
    en   = 1'b0;
    file = $fopen($sformatf("from_fixed_%0d.hex", IN_W), "r");
    if (file == 0) $fatal(1, "FAIL fp16: no from_fixed_%0d.hex", IN_W);
    while ($fscanf(
        file, "%h %h %h\n", v, e, w
    ) == 3) begin
      value_list.push_back(v);
      exponent_list.push_back(e);
      expected_list.push_back(w);
    end
    $fclose(file);
    next = 0;
    checked = 0;
    enabled = 1'b0;
    @(negedge clk);
    while (checked < value_list.size()) begin
      if (enabled) begin
        if (in_flight.size() == LATENCY) begin
          index = in_flight.pop_front();
          if (y !== expected_list[index])
            $fatal(
                1,
                "FAIL fp16 from_fixed %0d: %0d * 2^%0d gave %h, expected %h",
                IN_W,
                $signed(
                    value_list[index]
                ),
                $signed(
                    exponent_list[index]
                ),
                y,
                expected_list[index]
            );
          checked++;
        end
      end else if (in_flight.size() == LATENCY && y !== held) begin
        $fatal(1, "FAIL fp16 from_fixed %0d: result changed with the enable low", IN_W);
      end
      held = y;
      enabled = $urandom_range(99) < ENABLE_PERCENT;
      en = enabled;
      if (enabled) in_flight.push_back(next);
      if (enabled && next < value_list.size()) begin
        value = value_list[next];
        exponent = exponent_list[next];
        next++;
      end else begin
        value = IN_W'({$urandom, $urandom});
        exponent = 8'($urandom);
      end
      @(negedge clk);
    end
    if (value_list.size() < 1000)
      $fatal(1, "FAIL fp16 from_fixed %0d: %0d vectors", IN_W, value_list.size());
    $display("from_fixed %0d: %0d vectors, latency %0d", IN_W, checked, LATENCY);
    done = 1'b1;
  end

endmodule
