module ok_frontend_ring
  import ok_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sample_valid,
    // a sample's position in the RAM comes from the low index bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  index_t                       sample_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sample_t           [NANT-1:0] sample,
    input  index_t                       lag_one_index,
    input  index_t                       lag_two_index,
    output sample_t           [NANT-1:0] lag_one,
    output sample_t           [NANT-1:0] lag_two,
           ok_ring_rd_if.ring            fft_ring,
           ok_ring_rd_if.ring            corr_ring
);

  localparam int SAMPLE_BITS = 2 * SAMPLE_W;
  localparam int WORD_W = RING_PACK * SAMPLE_BITS;
  localparam int WORDS = RING_DEPTH / RING_PACK;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int WORD_INDEX_W = INDEX_W - 2;
  localparam int SLOT_W = 4;

  // slot schedule, one RAM access a cycle, repeating every 16 cycles
  localparam logic [SLOT_W-1:0] WRITE_SLOT = 4'd0;
  localparam logic [1:0] FFT_PHASE = 2'd1;
  localparam logic [1:0] CORR_PHASE = 2'd3;
  localparam logic [2:0] LAG_ONE_PHASE = 3'd2;
  localparam logic [2:0] LAG_TWO_PHASE = 3'd6;

  logic [SLOT_W-1:0] slot;
  sample_t [NANT-1:0][RING_PACK-2:0] gather;
  logic hold_valid;
  logic [ADDR_W-1:0] hold_addr;
  logic [NANT-1:0][WORD_W-1:0] hold;
  logic write;
  index_t wr_index;
  index_t wr_index_next;

  logic lag_one_fetch;
  logic lag_two_fetch;
  logic fft_fetch;
  logic corr_fetch;
  // word indices wrap onto the RAM, whose address is their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_INDEX_W-1:0] lag_one_word;
  logic [WORD_INDEX_W-1:0] lag_two_word;
  logic [WORD_INDEX_W-1:0] fft_word;
  logic [WORD_INDEX_W-1:0] corr_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NANT-1:0] fft_antennas;
  logic [NANT-1:0] corr_antennas;

  logic [NANT-1:0] ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [NANT-1:0][WORD_W-1:0] ram_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  // pack four samples a word
  always_ff @(posedge clk) begin
    if (sample_valid) begin
      for (int antenna = 0; antenna < NANT; antenna++) begin
        for (int position = 0; position < RING_PACK - 1; position++) begin
          if (sample_index[1:0] == 2'(position)) begin
            gather[antenna][position] <= sample[antenna];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (sample_valid && sample_index[1:0] == 2'd3) begin
      hold_valid <= 1'b1;
    end else if (write) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid && sample_index[1:0] == 2'd3) begin
      hold_addr <= sample_index[ADDR_W+1:2];
      for (int antenna = 0; antenna < NANT; antenna++) begin
        hold[antenna] <= {sample[antenna], gather[antenna]};
      end
    end
  end

  assign write = slot == WRITE_SLOT && hold_valid;
  assign wr_index_next = write ? wr_index + index_t'(RING_PACK) : wr_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_index <= '0;
    end else begin
      wr_index <= wr_index_next;
    end
  end

  // RAM access for the slot owner
  always_comb begin
    ram_en   = '0;
    ram_we   = 1'b0;
    ram_addr = hold_addr;
    if (write) begin
      ram_en = '1;
      ram_we = 1'b1;
    end else if (lag_one_fetch) begin
      ram_en   = '1;
      ram_addr = lag_one_word[ADDR_W-1:0];
    end else if (lag_two_fetch) begin
      ram_en   = '1;
      ram_addr = lag_two_word[ADDR_W-1:0];
    end else if (fft_fetch) begin
      ram_en   = fft_antennas;
      ram_addr = fft_word[ADDR_W-1:0];
    end else if (corr_fetch) begin
      ram_en   = corr_antennas;
      ram_addr = corr_word[ADDR_W-1:0];
    end
  end

  for (genvar antenna = 0; antenna < NANT; antenna++) begin : g_ram
    ok_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk(clk),
        .en(ram_en[antenna]),
        .we(ram_we),
        .addr(ram_addr),
        .wdata(hold[antenna]),
        .rdata(ram_rdata[antenna])
    );
  end

  // detector taps
  ok_frontend_tap u_lag_one (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(sample_valid),
      .tap_index(lag_one_index),
      .tap(lag_one),
      .slot(slot[2:0] == LAG_ONE_PHASE),
      .fetch(lag_one_fetch),
      .fetch_word(lag_one_word),
      .read_data(ram_rdata)
  );

  ok_frontend_tap u_lag_two (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(sample_valid),
      .tap_index(lag_two_index),
      .tap(lag_two),
      .slot(slot[2:0] == LAG_TWO_PHASE),
      .fetch(lag_two_fetch),
      .fetch_word(lag_two_word),
      .read_data(ram_rdata)
  );

  // burst read ports
  ok_frontend_port u_fft_port (
      .clk(clk),
      .rst_n(rst_n),
      .port(fft_ring),
      .wr_index(wr_index),
      .wr_index_next(wr_index_next),
      .slot(slot[1:0] == FFT_PHASE),
      .fetch(fft_fetch),
      .fetch_antennas(fft_antennas),
      .fetch_word(fft_word),
      .read_data(ram_rdata)
  );

  ok_frontend_port u_corr_port (
      .clk(clk),
      .rst_n(rst_n),
      .port(corr_ring),
      .wr_index(wr_index),
      .wr_index_next(wr_index_next),
      .slot(slot[1:0] == CORR_PHASE),
      .fetch(corr_fetch),
      .fetch_antennas(corr_antennas),
      .fetch_word(corr_word),
      .read_data(ram_rdata)
  );

endmodule
