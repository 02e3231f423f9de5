module ok_fft_delay_ram #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 34
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             adv,
    input  logic             full_length,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data,
    output logic             ready
);

  localparam int ADDR_W = $clog2(DEPTH);
  import ok_fft_pkg::*;

  localparam int AHEAD = READ_AHEAD;
  localparam int SLOT_W = $clog2(AHEAD);
  localparam int COUNT_W = READ_AHEAD_W;

  logic [ ADDR_W-1:0] last_addr;
  logic [ ADDR_W-1:0] write_addr;
  logic [ ADDR_W-1:0] read_addr;
  logic               first_pass;
  logic               issue;
  logic               masked;
  logic               ram_read;
  logic [        1:0] flight;
  logic [        1:0] flight_masked;
  logic [  WIDTH-1:0] ram_data;
  logic [  WIDTH-1:0] ahead_data    [AHEAD];
  logic [ SLOT_W-1:0] ahead_write;
  logic [ SLOT_W-1:0] ahead_read;
  logic [COUNT_W-1:0] ahead_count;
  logic               arrive;

  assign last_addr = full_length ? ADDR_W'(DEPTH - 1) : ADDR_W'(DEPTH / 2 - 1);

  // read-ahead credit covers the two-cycle RAM latency plus capture
  assign issue = COUNT_W'(ahead_count) + COUNT_W'(flight[0]) + COUNT_W'(flight[1]) < COUNT_W'(AHEAD);
  assign masked = first_pass;
  assign ram_read = issue && !masked;
  assign arrive = flight[1];
  assign ready = ahead_count != '0;
  assign rd_data = ahead_data[ahead_read];

  ok_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (adv),
      .wr_addr(write_addr),
      .wr_data(wr_data),
      .rd_en  (ram_read),
      .rd_addr(read_addr),
      .rd_data(ram_data)
  );

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_addr <= '0;
      read_addr <= '0;
      first_pass <= 1'b1;
      flight <= '0;
      flight_masked <= '0;
    end else begin
      if (adv) begin
        write_addr <= write_addr == last_addr ? '0 : write_addr + 1'b1;
      end
      if (issue) begin
        read_addr <= read_addr == last_addr ? '0 : read_addr + 1'b1;
        if (read_addr == last_addr) begin
          first_pass <= 1'b0;
        end
      end
      flight <= {flight[0], issue};
      flight_masked <= {flight_masked[0], masked};
    end
  end

  // read-ahead buffer, first pass reads as zero because nothing was written yet
  always_ff @(posedge clk) begin
    if (arrive) begin
      ahead_data[ahead_write] <= flight_masked[1] ? '0 : ram_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ahead_write <= '0;
      ahead_read  <= '0;
      ahead_count <= '0;
    end else begin
      if (arrive) begin
        ahead_write <= ahead_write + 1'b1;
      end
      if (adv) begin
        ahead_read <= ahead_read + 1'b1;
      end
      if (arrive && !adv) begin
        ahead_count <= ahead_count + 1'b1;
      end else if (adv && !arrive) begin
        ahead_count <= ahead_count - 1'b1;
      end
    end
  end

endmodule
