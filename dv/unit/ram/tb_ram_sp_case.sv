module tb_ram_sp_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    parameter int LANES = 1,
    parameter int OPERATIONS = 20000
) (
    input  logic clk,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LANE_W = WIDTH / LANES;

  logic              en;
  logic              we;
  logic [ LANES-1:0] lane_we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  // one lane leaves lane_we open, so its default is tested too
  if (LANES == 1) begin : g_whole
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
  end else begin : g_lanes
    ok_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .LANES(LANES)
    ) dut (
        .clk    (clk),
        .en     (en),
        .we     (we),
        .lane_we(lane_we),
        .addr   (addr),
        .wdata  (wdata),
        .rdata  (rdata)
    );
  end

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] written[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] expected_known;
  bit expected_valid;
  logic [WIDTH-1:0] pipe_data;
  logic [WIDTH-1:0] pipe_known;
  bit pipe_read;
  int reads_checked;
  int partial_writes;
  logic [WIDTH-1:0] lane_mask;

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
    lane_we = '1;
    partial_writes = 0;
    addr = '0;
    wdata = '0;
    expected_valid = 0;
    reads_checked = 0;
    pipe_read = 0;
    foreach (written[i]) written[i] = '0;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      // check the output register against the model pipeline
      if (expected_valid && expected_known != '0
          && (rdata & expected_known) !== (expected & expected_known)) begin
        $fatal(1, "FAIL ram_sp %0dx%0d/%0d: rdata %h expected %h (known bits %h)", DEPTH, WIDTH,
               LANES, rdata, expected, expected_known);
      end
      if (expected_valid && expected_known != '0) reads_checked++;
      en = ($urandom % 4) != 0;
      we = $urandom % 2;
      addr = ADDR_W'($urandom % DEPTH);
      wdata = random_word();
      lane_we = (LANES == 1 || ($urandom % 4) == 0) ? '1 : LANES'($urandom);
      // a fill phase first so that most reads hit written words
      if (operation < DEPTH) begin
        en = 1;
        we = 1;
        addr = ADDR_W'(operation);
        lane_we = '1;
      end
      @(posedge clk);
      for (int l = 0; l < LANES; l++) begin
        lane_mask[l*LANE_W+:LANE_W] = {LANE_W{lane_we[l]}};
      end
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
        model[addr]   = model[addr] & ~lane_mask | wdata & lane_mask;
        written[addr] = written[addr] | lane_mask;
        if (lane_mask != '1) partial_writes++;
      end
    end
    if (reads_checked < OPERATIONS / 4) begin
      $fatal(1, "FAIL ram_sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
    end
    if (LANES > 1 && partial_writes < (OPERATIONS - DEPTH) / 8) begin
      $fatal(1, "FAIL ram_sp %0dx%0d/%0d: only %0d lane writes", DEPTH, WIDTH, LANES,
             partial_writes);
    end
    $display("ram_sp %0dx%0d/%0d: %0d cycles checked, %0d lane writes", DEPTH, WIDTH, LANES,
             reads_checked, partial_writes);
    done = 1;
  end

endmodule
