module tb_sincos_case #(
    parameter int PHASE_BITS = 10,
    parameter int OUT_W = 16,
    parameter int FRAC = 14
) (
    input  logic clk,
    output logic done
);

  localparam int PHASES = 1 << PHASE_BITS;
  localparam int RANDOM_PHASES = 4 * PHASES;

  logic [PHASE_BITS-1:0] phase;
  logic signed [OUT_W-1:0] cosine;
  logic signed [OUT_W-1:0] sine;
  int expected_cosine[PHASES];
  int expected_sine[PHASES];

  ok_sincos #(
      .PHASE_BITS(PHASE_BITS),
      .OUT_W(OUT_W),
      .FRAC(FRAC)
  ) dut (
      .clk(clk),
      .phase(phase),
      .cosine(cosine),
      .sine(sine)
  );

  task automatic read_expected();
    string name;
    int file;
    name = $sformatf("sincos_%0d_%0d_%0d.txt", PHASE_BITS, OUT_W, FRAC);
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "FAIL sincos: no file %s", name);
    for (int i = 0; i < PHASES; i++) begin
      if ($fscanf(file, "%d %d", expected_cosine[i], expected_sine[i]) != 2) begin
        $fatal(1, "FAIL sincos: %s ends at line %0d", name, i);
      end
    end
    $fclose(file);
  endtask

  // every phase in order, then random phases
  initial begin
    int checked;
    logic [PHASE_BITS-1:0] value;
    done = 1'b0;
    read_expected();
    checked = 0;
    for (int i = 0; i < PHASES + RANDOM_PHASES; i++) begin
      value = i < PHASES ? PHASE_BITS'(i) : PHASE_BITS'($urandom);
      phase <= value;
      @(posedge clk);
      #1;
      if (int'(cosine) != expected_cosine[value] || int'(sine) != expected_sine[value]) begin
        $fatal(1, "FAIL sincos: %0d/%0d/%0d phase %0d gives %0d %0d, want %0d %0d", PHASE_BITS,
               OUT_W, FRAC, value, cosine, sine, expected_cosine[value], expected_sine[value]);
      end
      checked++;
    end
    if (checked != PHASES + RANDOM_PHASES) $fatal(1, "FAIL sincos: %0d checks", checked);
    done = 1'b1;
  end

endmodule
