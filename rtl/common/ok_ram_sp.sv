module ok_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 16,
    parameter int LANES = 1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    // a user that writes whole words leaves this port open
    input  logic [        LANES-1:0] lane_we = '1,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;
  localparam int LANE_W = WIDTH / LANES;

  // one-port macros, area in units of 100 um2
  localparam int MACRO_COUNT = 18;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{
      64,
      256,
      256,
      256,
      256,
      256,
      512,
      512,
      512,
      512,
      1024,
      1024,
      1024,
      1024,
      2048,
      4096,
      4096,
      8192
  };
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{
      64,
      8,
      16,
      32,
      48,
      64,
      8,
      16,
      32,
      64,
      8,
      16,
      32,
      64,
      64,
      8,
      16,
      32
  };
  localparam int MACRO_AREAS[MACRO_COUNT] = '{
      505,
      175,
      281,
      495,
      708,
      932,
      261,
      453,
      797,
      1501,
      494,
      797,
      1402,
      2639,
      4916,
      1464,
      2576,
      9399
  };

  // the 8192x32 macro has no bit mask, so it cannot take lane writes
  localparam bit MACRO_MASKED[MACRO_COUNT] = '{
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b0
  };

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
      if ((LANES == 1 || MACRO_MASKED[index]) && tiled_area(index) < tiled_area(best)) begin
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

  if (WIDTH % LANES != 0) begin : g_bad_lanes
    $error("WIDTH must be a multiple of LANES");
  end

  // output register
  always_ff @(posedge clk) begin
    read_pending <= en && !we;
    if (read_pending) begin
      rdata <= read_word;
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

    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [      WIDE_W-1:0] wide_wdata;
    logic [       WIDTH-1:0] write_mask;
    logic [      WIDE_W-1:0] wide_mask;
    // padding columns above WIDTH are never written or read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      WIDE_W-1:0] row_rdata  [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    for (genvar l = 0; l < LANES; l++) begin : g_lane_mask
      assign write_mask[l*LANE_W+:LANE_W] = {LANE_W{lane_we[l]}};
    end

    assign wide_wdata = WIDE_W'(wdata);
    assign wide_mask  = WIDE_W'(write_mask);

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign read_word = row_rdata[read_row][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        ok_ram_sp_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_tile (
            .clk   (clk),
            .enable(en && row == ROW_W'(r)),
            .write (we),
            .addr  (macro_addr),
            .mask  (wide_mask[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wdata (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_register;

    always_ff @(posedge clk) begin
      for (int l = 0; l < LANES; l++) begin
        if (en && we && lane_we[l]) begin
          memory[addr][l*LANE_W+:LANE_W] <= wdata[l*LANE_W+:LANE_W];
        end
      end
      if (en && !we) begin
        read_register <= memory[addr];
      end
    end

    assign read_word = read_register;
  end

endmodule
