module ok_ram_sp_checker #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 16,
    parameter int LANES = 1
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [        LANES-1:0] lane_we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata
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

  address_in_range :
  assert property (@(posedge clk) disable iff (age != 2'd3)
      en |-> {1'b0, addr} < (ADDR_W + 1)'(DEPTH))
  else $error("ram address %0d outside depth %0d", addr, DEPTH);

  lanes_known_on_write :
  assert property (@(posedge clk) disable iff (age != 2'd3) en && we |-> !$isunknown(lane_we))
  else $error("ram lane write enables unknown in a write");

  logic unused_data;
  assign unused_data = ^{we, wdata, rdata};

endmodule
