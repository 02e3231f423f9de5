module ok_framer_plan_end
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic handoff,
    input outcome_e outcome,
    // only the size, the symbol count and the sync fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_mode_t acq_mode,
    input burst_mode_t mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input index_t first_path,
    input index_t symbol_step,
    input index_t sync_step,
    input index_t expected_correction,

    input  logic   idle,
    output index_t plan_end,
    output logic   plan_end_known
);

  localparam int SUM_SEGMENT_W = 8;

  // plan end, walked one data symbol per cycle after the hand-over
  logic plan_go;
  logic [1:0] walk_hold;
  logic [NSYM_W-1:0] walk_left;
  logic [SYNC_PERIOD_W-1:0] walk_group;
  logic walk_sync;
  index_t walk_end;

  assign walk_sync = mode.sync_len != '0 && mode.sync_period != '0 &&
      walk_group == mode.sync_period - 1'b1 && walk_left != NSYM_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_go   <= 1'b0;
      walk_hold <= '0;
      walk_left <= '0;
    end else if (handoff) begin
      plan_go   <= outcome == OUTCOME_GO;
      walk_hold <= 2'd3;
      walk_left <= acq_mode.nsym;
    end else if (walk_hold != '0) begin
      walk_hold <= walk_hold - 1'b1;
    end else if (walk_left != '0) begin
      walk_left <= walk_left - 1'b1;
    end
  end

  index_t walk_first;
  index_t walk_symbol;
  index_t walk_word;
  index_t corrected_end;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_walk_first (
      .a(first_path),
      .b(length_of(acq_mode.log2n) << 1),
      .carry_in(1'b0),
      .sum(walk_first)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_walk_symbol (
      .a(walk_end),
      .b(symbol_step),
      .carry_in(1'b0),
      .sum(walk_symbol)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_walk_word (
      .a(walk_end),
      .b(sync_step),
      .carry_in(1'b0),
      .sum(walk_word)
  );

  // the hold covers the two register stages of the symbol steps
  always_ff @(posedge clk) begin
    if (handoff) begin
      walk_group <= '0;
      walk_end   <= walk_first;
    end else if (walk_hold == '0 && walk_left != '0) begin
      walk_group <= walk_sync ? '0 : walk_group + 1'b1;
      walk_end   <= walk_sync ? walk_word : walk_symbol;
    end
  end

  // corrections move the end once they are decided
  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_corrected_end (
      .a(walk_end),
      .b(expected_correction),
      .carry_in(1'b0),
      .sum(corrected_end)
  );

  always_ff @(posedge clk) begin
    plan_end <= corrected_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_end_known <= 1'b0;
    end else if (idle) begin
      plan_end_known <= 1'b0;
    end else begin
      plan_end_known <= plan_go && walk_hold == '0 && walk_left == '0;
    end
  end

endmodule
