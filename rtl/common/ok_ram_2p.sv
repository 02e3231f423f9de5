module ok_ram_2p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  // two-port macros, area in units of 100 um2
  localparam int MACRO_COUNT = 9;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{64, 256, 256, 256, 512, 512, 512, 1024, 1024};
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{32, 8, 16, 32, 8, 16, 32, 16, 32};
  localparam int MACRO_AREAS[MACRO_COUNT] = '{526, 381, 575, 963, 574, 885, 1507, 1552, 2642};

  // the table index never needs all 32 bits of int
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int tiled_area(int index);
    int rows;
    int columns;
    rows = (DEPTH + MACRO_DEPTHS[index] - 1) / MACRO_DEPTHS[index];
    columns = (WIDTH + MACRO_WIDTHS[index] - 1) / MACRO_WIDTHS[index];
    return rows * columns * MACRO_AREAS[index];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int smallest_tiling();
    int best;
    best = 0;
    for (int index = 1; index < MACRO_COUNT; index++) begin
      if (tiled_area(index) < tiled_area(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

`ifdef SYNTHESIS
  localparam bit MacroBuild = 1'b1;
`elsif OK_RAM_TILE_SIM
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacros = MacroBuild && DEPTH * WIDTH > FLOP_MAX_BITS;

  logic             read_pending;
  logic [WIDTH-1:0] read_word;

  // output register
  always_ff @(posedge clk) begin
    read_pending <= rd_en;
    if (read_pending) begin
      rd_data <= read_word;
    end
  end

  if (UseMacros) begin : g_macro
    localparam int MacroIndex = smallest_tiling();
    localparam int MACRO_DEPTH = MACRO_DEPTHS[MacroIndex];
    localparam int MACRO_WIDTH = MACRO_WIDTHS[MacroIndex];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] read_row_q;
    logic [MACRO_ADDR_W-1:0] write_addr;
    logic [MACRO_ADDR_W-1:0] read_addr;
    logic [      WIDE_W-1:0] wide_data;
    // padding columns above WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      WIDE_W-1:0] row_rdata  [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    if (ROWS > 1) begin : g_rows
      assign write_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row   = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign write_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign read_addr  = rd_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign write_row  = '0;
      assign read_row   = '0;
      assign write_addr = MACRO_ADDR_W'(wr_addr);
      assign read_addr  = MACRO_ADDR_W'(rd_addr);
    end

    assign wide_data = WIDE_W'(wr_data);

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row_q <= read_row;
      end
    end

    assign read_word = row_rdata[read_row_q][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        ok_ram_2p_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_tile (
            .clk    (clk),
            .wr_en  (wr_en && write_row == ROW_W'(r)),
            .wr_addr(write_addr),
            .wr_data(wide_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_en  (rd_en && read_row == ROW_W'(r)),
            .rd_addr(read_addr),
            .rd_data(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_register;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        read_register <= memory[rd_addr];
      end
    end

    assign read_word = read_register;
  end

endmodule
