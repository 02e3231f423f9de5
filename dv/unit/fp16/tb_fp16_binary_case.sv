module tb_fp16_binary_case #(
    parameter string NAME = "add",
    parameter int LATENCY = 5,
    parameter int ENABLE_PERCENT = 75
) (
    input  logic clk,
    output logic done
);

  logic        en;
  logic [15:0] a;
  logic [15:0] b;
  logic [15:0] y;
  logic [ 3:0] flags;

  if (NAME == "add") begin : g_add
    ok_fp16_add_pipe dut (
        .clk(clk),
        .en (en),
        .a  (a),
        .b  (b),
        .y  (y)
    );
    assign flags = '0;
  end else if (NAME == "mul") begin : g_mul
    ok_fp16_mul_pipe dut (
        .clk(clk),
        .en (en),
        .a  (a),
        .b  (b),
        .y  (y)
    );
    assign flags = '0;
  end else begin : g_compare
    ok_fp16_compare_pipe dut (
        .clk(clk),
        .en(en),
        .a(a),
        .b(b),
        .less(flags[3]),
        .equal(flags[2]),
        .greater(flags[1]),
        .unordered(flags[0])
    );
    assign y = '0;
  end

  function automatic logic [15:0] result();
    return NAME == "compare" ? 16'(flags) : y;
  endfunction

  // every result is checked exactly LATENCY enabled cycles after its operands, and held while
  // the enable is low
  initial begin
    int file;
    logic [15:0] a_list[$];
    logic [15:0] b_list[$];
    logic [15:0] expected_list[$];
    int in_flight[$];
    logic [15:0] x;
    logic [15:0] z;
    logic [15:0] w;
    logic [15:0] held;
    int index;
    int next;
    int checked;
    bit enabled;
    done = 1'b0;
    en   = 1'b0;
    file = $fopen({NAME, ".hex"}, "r");
    if (file == 0) $fatal(1, "FAIL fp16: no %s.hex", NAME);
    while ($fscanf(
        file, "%h %h %h\n", x, z, w
    ) == 3) begin
      a_list.push_back(x);
      b_list.push_back(z);
      expected_list.push_back(w);
    end
    $fclose(file);
    next = 0;
    checked = 0;
    enabled = 1'b0;
    @(negedge clk);
    while (checked < a_list.size()) begin
      if (enabled) begin
        if (in_flight.size() == LATENCY) begin
          index = in_flight.pop_front();
          if (result() !== expected_list[index])
            $fatal(
                1,
                "FAIL fp16 %s: %h, %h gave %h, expected %h",
                NAME,
                a_list[index],
                b_list[index],
                result(),
                expected_list[index]
            );
          checked++;
        end
      end else if (in_flight.size() == LATENCY && result() !== held) begin
        $fatal(1, "FAIL fp16 %s: result changed with the enable low", NAME);
      end
      held = result();
      enabled = $urandom_range(99) < ENABLE_PERCENT;
      en = enabled;
      if (enabled) begin
        if (next < a_list.size()) begin
          in_flight.push_back(next);
          a = a_list[next];
          b = b_list[next];
          next++;
        end else begin
          in_flight.push_back(next);
          a = 16'($urandom);
          b = 16'($urandom);
        end
      end else begin
        a = 16'($urandom);
        b = 16'($urandom);
      end
      @(negedge clk);
    end
    if (a_list.size() < 100000) $fatal(1, "FAIL fp16 %s: %0d vectors", NAME, a_list.size());
    $display("%s: %0d vectors, latency %0d", NAME, checked, LATENCY);
    done = 1'b1;
  end

endmodule
