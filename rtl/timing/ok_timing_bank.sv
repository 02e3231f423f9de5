module ok_timing_bank
  import ok_pkg::*;
#(
    parameter int unsigned TERM_W = DERO_W + 1,
    parameter int unsigned ACC_W  = SYNC_CORR_W
) (
    input logic clk,
    input logic rst_n,
    input logic beat_clear,
    input logic beat_valid,
    input logic beat_first,
    input logic beat_sync,
    input logic [LTS_REF_TAPS-1:0][1:0] lts_ref,
    input logic chip_enable,
    input logic chip_negative,
    input logic signed [NANT-1:0][TERM_W-1:0] part_a,
    input logic signed [NANT-1:0][TERM_W-1:0] part_b,
    input logic rotate_next,
    output logic signed [NANT-1:0][ACC_W-1:0] tail_re,
    output logic signed [NANT-1:0][ACC_W-1:0] tail_im
);

  localparam int unsigned CELLS = LTS_REF_TAPS;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // The cell adders are written as ripple chains, because the flow maps + to a Kogge-Stone tree
  // that is about a third larger here and the cells have time for the ripple.
  function automatic acc_t ripple_sum(acc_t a, acc_t b, logic carry_in);
    logic carry;
    carry = carry_in;
    for (int i = 0; i < ACC_W; i++) begin
      ripple_sum[i] = a[i] ^ b[i] ^ carry;
      carry = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
    end
  endfunction

  // per-cell codes: the LTS reference, or the chip window of a sync word
  logic [CELLS-1:0][1:0] code;

  // cell 63 - l holds lag l, so the window shifts toward cell 0
  always_ff @(posedge clk) begin
    if (beat_valid) begin
      if (!beat_sync) begin
        code <= lts_ref;
      end else if (beat_first) begin
        code <= '0;
        code[CELLS-1] <= {chip_enable, chip_negative};
      end else begin
        code <= {chip_enable, chip_negative, code[CELLS-1:1]};
      end
    end
  end

  // every cell has its own copy of the controls, to keep their fanout to one cell
  logic [CELLS-1:0] clear;
  logic [CELLS-1:0] valid;
  logic [CELLS-1:0] sync_mode;
  logic [CELLS-1:0] rotate;

  for (genvar k = 0; k < CELLS; k++) begin : g_copy
    // keep stops synthesis from merging the copies back into one register
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        clear[k] <= 1'b0;
        valid[k] <= 1'b0;
        sync_mode[k] <= 1'b0;
        rotate[k] <= 1'b0;
      end else begin
        clear[k]  <= beat_clear;
        valid[k]  <= beat_valid;
        rotate[k] <= rotate_next;
        if (beat_valid && beat_first) begin
          sync_mode[k] <= beat_sync;
        end
      end
    end
  end

  // LTS: re = +-(u or v), im = +-(v or u); sync: re = +-re, im = +-im, or zero
  // the parts are zero between beats and while rotating, so every cell loads in every cycle
  logic [CELLS-1:0] term_enable;
  logic [CELLS-1:0] hold;
  logic [CELLS-1:0] swap;
  logic [CELLS-1:0] negate_re;
  logic [CELLS-1:0] negate_im;

  for (genvar k = 0; k < CELLS; k++) begin : g_control
    assign swap[k] = !sync_mode[k] && (code[k][0] ^ code[k][1]);
    assign negate_re[k] = code[k][0];
    assign negate_im[k] = sync_mode[k] ? code[k][0] : !code[k][1];
    assign hold[k] = (sync_mode[k] || !valid[k]) && !rotate[k];
    assign term_enable[k] = !sync_mode[k] || code[k][1];
  end

  acc_t [NANT-1:0][CELLS-1:0] cell_re;
  acc_t [NANT-1:0][CELLS-1:0] cell_im;

  for (genvar a = 0; a < NANT; a++) begin : g_antenna
    for (genvar k = 0; k < CELLS; k++) begin : g_cell
      acc_t  previous_re;
      acc_t  previous_im;
      acc_t  base_re;
      acc_t  base_im;
      term_t pick_re;
      term_t pick_im;
      acc_t  addend_re;
      acc_t  addend_im;

      if (k == 0) begin : g_head
        assign previous_re = rotate[k] ? cell_re[a][CELLS-1] : '0;
        assign previous_im = rotate[k] ? cell_im[a][CELLS-1] : '0;
      end else begin : g_chain
        assign previous_re = cell_re[a][k-1];
        assign previous_im = cell_im[a][k-1];
      end

      assign base_re   = hold[k] ? cell_re[a][k] : previous_re;
      assign base_im   = hold[k] ? cell_im[a][k] : previous_im;
      assign pick_re   = (swap[k] ? part_b[a] : part_a[a]) & {TERM_W{term_enable[k]}};
      assign pick_im   = (swap[k] ? part_a[a] : part_b[a]) & {TERM_W{term_enable[k]}};
      assign addend_re = ACC_W'(pick_re) ^ {ACC_W{negate_re[k]}};
      assign addend_im = ACC_W'(pick_im) ^ {ACC_W{negate_im[k]}};

      // a negated term is the inverted term plus one, so the carry-in saves a negator
      always_ff @(posedge clk) begin
        if (clear[k]) begin
          cell_re[a][k] <= '0;
          cell_im[a][k] <= '0;
        end else begin
          cell_re[a][k] <= ripple_sum(base_re, addend_re, negate_re[k]);
          cell_im[a][k] <= ripple_sum(base_im, addend_im, negate_im[k]);
        end
      end
    end

    assign tail_re[a] = cell_re[a][CELLS-1];
    assign tail_im[a] = cell_im[a][CELLS-1];
  end

endmodule
