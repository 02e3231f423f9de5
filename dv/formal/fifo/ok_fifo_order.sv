module ok_fifo_order #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       pick
);

  logic choose_word;

`ifdef FORMAL
  assign choose_word = pick;
`else
  // a bound checker has no free input, so the choice is drawn at random
  always_ff @(posedge clk) begin
    choose_word <= 1'($urandom);
  end
`endif

  localparam int HELD_W = $clog2(DEPTH + 1) + 1;

  logic              push;
  logic              pop;
  logic [HELD_W-1:0] held;
  logic              tracking;
  logic [ WIDTH-1:0] chosen;
  logic [HELD_W-1:0] ahead;
  logic              chosen_leaves;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign chosen_leaves = tracking && ahead == '0 && pop;

  // reference occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(push) - HELD_W'(pop);
    end
  end

  // chosen word and the number of words in front of it
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking <= 1'b0;
      ahead <= '0;
    end else if (!tracking) begin
      if (push && choose_word) begin
        tracking <= 1'b1;
        ahead <= held - HELD_W'(pop);
      end
    end else if (pop) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && push && choose_word) begin
      chosen <= in_data;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (HELD_W'(count) == held);
      assert (held <= HELD_W'(DEPTH));
      assert (!push || held < HELD_W'(DEPTH));
      assert (!pop || held != '0);
      assert (in_ready == (held < HELD_W'(DEPTH)));
      assert (out_valid == (held != '0));
      assert (!tracking || ahead < held);
      assert (!(tracking && ahead == '0) || (out_valid && out_data == chosen));
      cover (chosen_leaves && held == HELD_W'(DEPTH));
      cover (flush && tracking && held == HELD_W'(DEPTH));
    end
  end
`else
  count_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n) HELD_W'(count) == held);

  never_above_depth :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HELD_W'(DEPTH));

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> held < HELD_W'(DEPTH));

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> held != '0);

  ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held < HELD_W'(DEPTH)));

  valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0));

  chosen_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < held);

  chosen_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && ahead == '0 |-> out_valid && out_data == chosen);

  chosen_leaves_once :
  cover property (@(posedge clk) disable iff (!rst_n) chosen_leaves && ahead == '0);

  flushed_while_full :
  cover property (@(posedge clk) disable iff (!rst_n) flush && held == HELD_W'(DEPTH));
`endif

endmodule
