module tb_fp16_to_fixed_case #(
    parameter int OUT_W = 16,
    parameter int FRAC = 8,
    parameter int LATENCY = 3,
    parameter int ENABLE_PERCENT = 75
) (
    input  logic clk,
    output logic done
);

  logic                    en;
  logic        [     15:0] a;
  logic signed [OUT_W-1:0] y;

  ok_fp16_to_fixed_pipe #(
      .OUT_W(OUT_W),
      .FRAC (FRAC)
  ) dut (
      .clk(clk),
      .en (en),
      .a  (a),
      .y  (y)
  );

  initial begin
    int file;
    logic [15:0] a_list[$];
    logic [OUT_W-1:0] expected_list[$];
    int in_flight[$];
    logic [15:0] x;
    logic [OUT_W-1:0] w;
    logic [OUT_W-1:0] held;
    int index;
    int next;
    int checked;
    bit enabled;
    done = 1'b0;
    en   = 1'b0;
    file = $fopen($sformatf("to_fixed_%0d_%0d.hex", OUT_W, FRAC), "r");
    if (file == 0) $fatal(1, "FAIL fp16: no to_fixed_%0d_%0d.hex", OUT_W, FRAC);
    while ($fscanf(
        file, "%h %h\n", x, w
    ) == 2) begin
      a_list.push_back(x);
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
          if (y !== expected_list[index])
            $fatal(
                1,
                "FAIL fp16 to_fixed %0d/%0d: %h gave %h, expected %h",
                OUT_W,
                FRAC,
                a_list[index],
                y,
                expected_list[index]
            );
          checked++;
        end
      end else if (in_flight.size() == LATENCY && y !== held) begin
        $fatal(1, "FAIL fp16 to_fixed %0d/%0d: result changed with the enable low", OUT_W, FRAC);
      end
      held = y;
      enabled = $urandom_range(99) < ENABLE_PERCENT;
      en = enabled;
      if (enabled) in_flight.push_back(next);
      if (enabled && next < a_list.size()) begin
        a = a_list[next];
        next++;
      end else begin
        a = 16'($urandom);
      end
      @(negedge clk);
    end
    if (a_list.size() != 65536)
      $fatal(1, "FAIL fp16 to_fixed %0d/%0d: %0d vectors", OUT_W, FRAC, a_list.size());
    $display("to_fixed %0d/%0d: %0d vectors, latency %0d", OUT_W, FRAC, checked, LATENCY);
    done = 1'b1;
  end

endmodule
