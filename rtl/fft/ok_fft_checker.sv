module ok_fft_checker
  import ok_pkg::*;
  import ok_fft_pkg::*;
#(
    parameter  int SLOTS  = 2,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic job_ready,
    input job_header_t job_header,
    input logic job_bubble,
    input logic job_marker,
    input dero_t job_sample,
    input logic job_first,
    input logic job_last,
    input logic bin_valid,
    input logic bin_ready,
    input job_header_t bin_header,
    input logic bin_marker,
    input bin_kind_e bin_kind,
    input logic [BIN_IDX_W-1:0] bin_number,
    input logic bin_pilot_negative,
    input bin_t [NANT-1:0] bin_data,
    input logic bin_first,
    input logic bin_last,
    input logic adv,
    input logic clear,
    input logic engine_ready,
    input logic [LOG2N_W-1:0] engine_log2n,
    input logic opened,
    input logic [LOG2N_W-1:0] opened_log2n,
    input logic held_first,
    input logic held_taken,
    input logic writing,
    input slot_state_e [SLOTS-1:0] slot_state,
    input logic [SLOTS-1:0][NANT-1:0] ram_en,
    input logic [SLOTS-1:0][NANT-1:0] ram_we,
    input logic queue_push,
    input logic queue_ready,
    input logic out_push,
    input logic out_ready,
    input logic [SLOT_W-1:0] reserve_slot,
    input logic [RAM_LINES-1:0][READ_AHEAD_W-1:0] line_count,
    input logic [RAM_LINES-1:0] line_arrive
);

  localparam int FLUSH_SLACK = 64;
  localparam int ADVANCE_W = 16;

  logic job_open;
  logic output_open;
  logic [LOG2N_W-1:0] open_log2n;
  logic [SLOT_W-1:0] open_slot;
  logic [SLOTS-1:0] pending;
  logic [SLOTS-1:0][LOG2N_W-1:0] pending_log2n;
  logic [SLOTS-1:0][ADVANCE_W-1:0] pending_advances;
  logic sample_beat;
  logic accepted;

  assign sample_beat = job_valid && !job_marker && !job_bubble;
  assign accepted = job_valid && job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      output_open <= 1'b0;
      open_log2n <= LOG2N_W'(LOG2N_MIN);
      open_slot <= '0;
    end else begin
      if (accepted && sample_beat) begin
        job_open <= !job_last;
        if (job_first) begin
          open_log2n <= job_header.log2n;
          open_slot  <= reserve_slot;
        end
      end
      if (bin_valid && bin_ready && !bin_marker) begin
        output_open <= !bin_last;
      end
    end
  end

  // advances from a job's last sample until its slot is full
  for (genvar s = 0; s < SLOTS; s++) begin : g_pending
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[s] <= 1'b0;
        pending_advances[s] <= '0;
        pending_log2n[s] <= '0;
      end else if (accepted && sample_beat && job_last
          && (job_first ? reserve_slot : open_slot) == SLOT_W'(s)) begin
        pending[s] <= 1'b1;
        pending_advances[s] <= '0;
        pending_log2n[s] <= job_first ? job_header.log2n : open_log2n;
      end else if (slot_state[s] != SLOT_WRITING) begin
        pending[s] <= 1'b0;
      end else if (pending[s] && adv) begin
        pending_advances[s] <= pending_advances[s] + 1'b1;
      end
    end

    a_flush_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      pending[s] |-> pending_advances[s] <= ADVANCE_W'((1 << pending_log2n[s]) + FLUSH_SLACK));
  end

  // job handshake
  a_job_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(job_ready));

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      {job_header, job_bubble, job_marker, job_sample, job_first, job_last}
  ));

  a_ready_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_open && job_valid |-> job_ready);

  a_no_marker_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_open |-> !(job_valid && job_marker));

  a_no_first_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_open && sample_beat |-> !job_first);

  a_size_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_beat && job_first && !job_open |->
      job_header.log2n >= LOG2N_W'(LOG2N_MIN) && job_header.log2n <= LOG2N_W'(LOG2N_MAX));

  // engine
  a_advance_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> engine_ready);

  // a first sample was checked when it entered the input register
  a_opened_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    opened |-> opened_log2n == engine_log2n && slot_state[reserve_slot] == SLOT_FREE);

  a_first_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_first |-> held_taken);

  a_clear_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !writing && !job_open);

  // reorder slots
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar a = 0; a < NANT; a++) begin : g_antenna
      a_write_reserved :
      assert property (@(posedge clk) disable iff (!rst_n)
        ram_we[s][a] |-> slot_state[s] == SLOT_WRITING);

      a_read_full :
      assert property (@(posedge clk) disable iff (!rst_n)
        ram_en[s][a] && !ram_we[s][a] |-> slot_state[s] == SLOT_FULL);
    end
  end

  // buffers
  for (genvar l = 0; l < RAM_LINES; l++) begin : g_line
    a_read_ahead_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_arrive[l] && line_count[l] == READ_AHEAD_W'(READ_AHEAD) |-> adv);

    a_read_ahead_bound :
    assert property (@(posedge clk) disable iff (!rst_n) line_count[l] <= READ_AHEAD_W'(READ_AHEAD));
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready);

  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  // bin handshake and framing
  a_bin_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(bin_valid));

  a_bin_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid && !bin_ready |=> bin_valid && $stable(
      {bin_header, bin_marker, bin_kind, bin_number, bin_pilot_negative, bin_data, bin_first,
       bin_last}
  ));

  a_bin_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid && !bin_marker |-> bin_first == !output_open);

  a_marker_outside_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid && bin_marker |-> !output_open && bin_first && bin_last);

  a_bin_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid && !bin_marker |-> (32'(bin_number) >> bin_header.log2n) == 0);

  a_one_antenna_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid && !bin_header.two_ant |-> bin_data[1] == '0);

endmodule
