module ok_ram_2p_checker #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 16
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic [        WIDTH-1:0] rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);

  // the wrapper has no reset, so checking starts a few clocks in to skip
  // the random control values that the user's own registers hold before reset.
  // the checker is never synthesized, so its counter may start from an initial value.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] age = '0;

  always @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  write_address_in_range :
  assert property (@(posedge clk) disable iff (age != 2'd3)
      wr_en |-> {1'b0, wr_addr} < (ADDR_W + 1)'(DEPTH))
  else $error("ram write address %0d outside depth %0d", wr_addr, DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) disable iff (age != 2'd3)
      rd_en |-> {1'b0, rd_addr} < (ADDR_W + 1)'(DEPTH))
  else $error("ram read address %0d outside depth %0d", rd_addr, DEPTH);

  no_read_of_address_being_written :
  assert property (@(posedge clk) disable iff (age != 2'd3) wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("ram read and write of address %0d in one cycle", rd_addr);

  logic unused_data;
  assign unused_data = ^{wr_data, rd_data};

endmodule
