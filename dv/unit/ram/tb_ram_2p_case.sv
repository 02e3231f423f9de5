module tb_ram_2p_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    parameter int OPERATIONS = 20000
) (
    input  logic clk,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  ok_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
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
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expected_valid = 0;
    reads_checked = 0;
    pipe_read = 0;
    foreach (written[i]) written[i] = 0;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      if (expected_valid && expected_known && rd_data !== expected) begin
        $fatal(1, "FAIL ram_2p %0dx%0d: rd_data %h expected %h", DEPTH, WIDTH, rd_data, expected);
      end
      if (expected_valid && expected_known) reads_checked++;
      wr_en   = ($urandom % 3) != 0;
      wr_addr = ADDR_W'($urandom % DEPTH);
      wr_data = random_word();
      rd_en   = ($urandom % 3) != 0;
      rd_addr = ADDR_W'($urandom % DEPTH);
      // the same address is never read and written in one cycle
      if (wr_en && rd_en && rd_addr == wr_addr) begin
        rd_addr = ADDR_W'((int'(rd_addr) + 1) % DEPTH);
      end
      if (operation < DEPTH) begin
        wr_en   = 1;
        wr_addr = ADDR_W'(operation);
        rd_en   = operation > 0 && ($urandom % 2 == 0);
        rd_addr = ADDR_W'(operation - 1);
      end
      @(posedge clk);
      #1;
      // a read sampled at one edge reaches rdata at the next
      if (pipe_read) begin
        expected = pipe_data;
        expected_known = pipe_known;
        expected_valid = 1;
      end
      pipe_read  = rd_en;
      pipe_data  = model[rd_addr];
      pipe_known = written[rd_addr];
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1;
      end
    end
    if (reads_checked < OPERATIONS / 4) begin
      $fatal(1, "FAIL ram_2p %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
    end
    $display("ram_2p %0dx%0d: %0d cycles checked", DEPTH, WIDTH, reads_checked);
    done = 1;
  end

endmodule
