module tb_ram_sp_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    parameter int OPERATIONS = 20000
) (
    input  logic clk,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  ok_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit expected_valid;
  logic [WIDTH-1:0] pipe_data;
  bit pipe_known;
  bit pipe_read;
  int reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    done = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    expected_valid = 0;
    reads_checked = 0;
    pipe_read = 0;
    foreach (written[i]) written[i] = 0;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      // check the output register against the model pipeline
      if (expected_valid && expected_known && rdata !== expected) begin
        $fatal(1, "FAIL ram_sp %0dx%0d: rdata %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
      if (expected_valid && expected_known) reads_checked++;
      en = ($urandom % 4) != 0;
      we = $urandom % 2;
      addr = ADDR_W'($urandom % DEPTH);
      wdata = random_word();
      // a fill phase first so that most reads hit written words
      if (operation < DEPTH) begin
        en   = 1;
        we   = 1;
        addr = ADDR_W'(operation);
      end
      @(posedge clk);
      #1;
      // a read sampled at one edge reaches rdata at the next
      if (pipe_read) begin
        expected = pipe_data;
        expected_known = pipe_known;
        expected_valid = 1;
      end
      pipe_read  = en && !we;
      pipe_data  = model[addr];
      pipe_known = written[addr];
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end
    end
    if (reads_checked < OPERATIONS / 4) begin
      $fatal(1, "FAIL ram_sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
    end
    $display("ram_sp %0dx%0d: %0d cycles checked", DEPTH, WIDTH, reads_checked);
    done = 1;
  end

endmodule
